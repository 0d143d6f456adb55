// FFT twiddle multiplier

module sfr_fft_twiddle
  import sfr_pkg::*;
  import sfr_fft_pkg::*;
#(
  parameter int SPAN_LOG2 = 2
) (
  input  logic                      clk,
  input  logic [SPAN_LOG2-1:0]      in_addr,
  input  sfr_cplx_fft_t [LANES-1:0] in_data,
  output sfr_cplx_fft_t [LANES-1:0] out_data,
  output logic                      out_sat
);

  localparam logic signed [ACCUM_W-1:0] ROUND_HALF = ACCUM_W'(1) <<< (TWIDDLE_FRAC_W - 1);

  sfr_cplx_fft_t [LANES-1:0] data_s0;
  sfr_twiddle_t  [LANES-1:0] twiddle_s0;
  logic          [LANES-1:0] lane_sat;

  // Operand register, the ROMs register their own output
  always_ff @(posedge clk) begin
    data_s0 <= in_data;
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane

    logic signed [PRODUCT_W-1:0] re_re_s1;
    logic signed [PRODUCT_W-1:0] im_im_s1;
    logic signed [PRODUCT_W-1:0] re_im_s1;
    logic signed [PRODUCT_W-1:0] im_re_s1;
    logic signed [PRODUCT_W-1:0] re_re_s2;
    logic signed [PRODUCT_W-1:0] im_im_s2;
    logic signed [PRODUCT_W-1:0] re_im_s2;
    logic signed [PRODUCT_W-1:0] im_re_s2;
    logic signed [ACCUM_W-1:0]   re_s3;
    logic signed [ACCUM_W-1:0]   im_s3;
    sfr_fft_sat_t                re_round;
    sfr_fft_sat_t                im_round;
    sfr_cplx_fft_t               result_s4;
    logic                        sat_s4;

    sfr_fft_twiddle_rom #(
      .SPAN_LOG2 (SPAN_LOG2),
      .LANE      (lane)
    ) u_rom (
      .clk       (clk),
      .addr      (in_addr),
      .twiddle_q (twiddle_s0[lane])
    );

    // Partial products, two pipeline stages
    always_ff @(posedge clk) begin
      re_re_s1 <= data_s0[lane].re * twiddle_s0[lane].re;
      im_im_s1 <= data_s0[lane].im * twiddle_s0[lane].im;
      re_im_s1 <= data_s0[lane].re * twiddle_s0[lane].im;
      im_re_s1 <= data_s0[lane].im * twiddle_s0[lane].re;
      re_re_s2 <= re_re_s1;
      im_im_s2 <= im_im_s1;
      re_im_s2 <= re_im_s1;
      im_re_s2 <= im_re_s1;
    end

    // Combine with the rounding half
    always_ff @(posedge clk) begin
      re_s3 <= ACCUM_W'(re_re_s2) - ACCUM_W'(im_im_s2) + ROUND_HALF;
      im_s3 <= ACCUM_W'(re_im_s2) + ACCUM_W'(im_re_s2) + ROUND_HALF;
    end

    // Shift and saturate
    always_comb begin
      re_round = sfr_fft_round_product(re_s3);
      im_round = sfr_fft_round_product(im_s3);
    end

    always_ff @(posedge clk) begin
      result_s4.re <= re_round.value;
      result_s4.im <= im_round.value;
      sat_s4       <= re_round.sat | im_round.sat;
    end

    assign out_data[lane] = result_s4;
    assign lane_sat[lane] = sat_s4;

  end

  assign out_sat = |lane_sat;

endmodule
