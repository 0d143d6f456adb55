// Output rounding and squared magnitude

module sfr_angle_power
  import sfr_pkg::*;
  import sfr_angle_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   in_valid,
  input  sfr_cplx_fft_t          in_data,
  output logic [EL_POWER_W-1:0]  out_power,
  output logic                   out_sat
);

  localparam int ROUND_W = FFT_DATA_W + 1;
  localparam int SQUARE_W = 2 * OUT_W;

  logic [POWER_LATENCY-2:0]      valid_q;
  logic signed [OUT_W-1:0]       re_s1;
  logic signed [OUT_W-1:0]       im_s1;
  logic                          sat_s1;
  logic signed [SQUARE_W-1:0]    square_re_s2;
  logic signed [SQUARE_W-1:0]    square_im_s2;
  logic signed [SQUARE_W-1:0]    square_re_s3;
  logic signed [SQUARE_W-1:0]    square_im_s3;
  logic                          sat_s2;
  logic                          sat_s3;

  // Round half up by four bits and saturate to 16 bits
  function automatic logic [OUT_W:0] round_out(input logic signed [FFT_DATA_W-1:0] value);
    logic signed [ROUND_W-1:0] shifted;
    shifted = (ROUND_W'(value) + ROUND_W'(1 << (OUT_ROUND_SHIFT - 1))) >>> OUT_ROUND_SHIFT;
    if (shifted > ROUND_W'((1 << (OUT_W - 1)) - 1)) begin
      return {1'b1, OUT_W'((1 << (OUT_W - 1)) - 1)};
    end
    if (shifted < -ROUND_W'(1 << (OUT_W - 1))) begin
      return {1'b1, OUT_W'(1 << (OUT_W - 1))};
    end
    return {1'b0, shifted[OUT_W-1:0]};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[POWER_LATENCY-3:0], in_valid};
    end
  end

  // Round
  always_ff @(posedge clk) begin
    logic [OUT_W:0] rounded_re;
    logic [OUT_W:0] rounded_im;
    rounded_re = round_out(in_data.re);
    rounded_im = round_out(in_data.im);
    if (in_valid) begin
      re_s1  <= rounded_re[OUT_W-1:0];
      im_s1  <= rounded_im[OUT_W-1:0];
      sat_s1 <= rounded_re[OUT_W] || rounded_im[OUT_W];
    end
  end

  // Squares, two register stages
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      square_re_s2 <= re_s1 * re_s1;
      square_im_s2 <= im_s1 * im_s1;
      sat_s2       <= sat_s1;
    end
    if (valid_q[1]) begin
      square_re_s3 <= square_re_s2;
      square_im_s3 <= square_im_s2;
      sat_s3       <= sat_s2;
    end
  end

  // Sum
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      out_power <= EL_POWER_W'(square_re_s3) + EL_POWER_W'(square_im_s3);
      out_sat   <= sat_s3;
    end
  end

endmodule
