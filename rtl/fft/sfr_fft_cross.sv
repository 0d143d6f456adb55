// FFT cross-lane radix-2^2 pair

module sfr_fft_cross
  import sfr_pkg::*;
  import sfr_fft_pkg::*;
#(
  parameter int MAX_LOG2 = 10,
  parameter int SIDE_W   = 1
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      in_valid,
  input  logic [1:0]                in_shift,
  input  logic [SIDE_W-1:0]         in_side,
  input  sfr_cplx_fft_t [LANES-1:0] in_data,
  input  logic [MAX_LOG2-1:0]       in_sat,
  output logic                      out_valid,
  output logic [SIDE_W-1:0]         out_side,
  output sfr_cplx_fft_t [LANES-1:0] out_data,
  output logic [MAX_LOG2-1:0]       out_sat
);

  localparam int STAGES = 4;
  localparam int PAIRS = LANES / 2;

  // Lane pairs: span 2 first, then span 1
  localparam int FIRST_UPPER[PAIRS] = '{0, 1};
  localparam int FIRST_LOWER[PAIRS] = '{2, 3};
  localparam int SECOND_UPPER[PAIRS] = '{0, 2};
  localparam int SECOND_LOWER[PAIRS] = '{1, 3};
  localparam int ROTATE_LANE = 3;

  logic                    valid_q [STAGES];
  logic [SIDE_W-1:0]       side_q [STAGES];
  logic [MAX_LOG2-1:0]     sat_q [STAGES];
  logic                    second_shift_q [2];

  logic signed [SUM_W-1:0] first_re_s1 [LANES];
  logic signed [SUM_W-1:0] first_im_s1 [LANES];
  sfr_cplx_fft_t [LANES-1:0] first_s2;
  logic                    first_sat;
  sfr_cplx_fft_t [LANES-1:0] first_rounded;
  logic signed [SUM_W-1:0] second_re_s3 [LANES];
  logic signed [SUM_W-1:0] second_im_s3 [LANES];
  sfr_cplx_fft_t [LANES-1:0] second_s4;
  logic                    second_sat;
  sfr_cplx_fft_t [LANES-1:0] second_rounded;
  logic                    shift_s1;
  logic                    shift_s3;

  // Beat position, valid and flags alongside the arithmetic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        valid_q[stage] <= 1'b0;
      end
    end else begin
      valid_q[0] <= in_valid;
      for (int stage = 1; stage < STAGES; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    side_q[0]         <= in_side;
    sat_q[0]          <= in_sat;
    second_shift_q[0] <= in_shift[0];
    second_shift_q[1] <= second_shift_q[0];
    for (int stage = 1; stage < STAGES; stage++) begin
      side_q[stage] <= side_q[stage-1];
    end
    sat_q[1] <= sat_q[0] | (first_sat ? MAX_LOG2'(2) : '0);
    sat_q[2] <= sat_q[1];
    sat_q[3] <= sat_q[2] | (second_sat ? MAX_LOG2'(1) : '0);
  end

  // First butterfly, span 2
  always_ff @(posedge clk) begin
    shift_s1 <= in_shift[1];
    for (int pair = 0; pair < PAIRS; pair++) begin
      first_re_s1[FIRST_UPPER[pair]] <= sfr_fft_add(in_data[FIRST_UPPER[pair]].re, in_data[FIRST_LOWER[pair]].re, in_shift[1]);
      first_im_s1[FIRST_UPPER[pair]] <= sfr_fft_add(in_data[FIRST_UPPER[pair]].im, in_data[FIRST_LOWER[pair]].im, in_shift[1]);
      first_re_s1[FIRST_LOWER[pair]] <= sfr_fft_sub(in_data[FIRST_UPPER[pair]].re, in_data[FIRST_LOWER[pair]].re, in_shift[1]);
      first_im_s1[FIRST_LOWER[pair]] <= sfr_fft_sub(in_data[FIRST_UPPER[pair]].im, in_data[FIRST_LOWER[pair]].im, in_shift[1]);
    end
  end

  // Round, saturate and rotate the last lane by -j
  always_comb begin
    first_sat = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      sfr_fft_sat_t re_round;
      sfr_fft_sat_t im_round;
      re_round = sfr_fft_round(first_re_s1[lane], shift_s1);
      im_round = sfr_fft_round(first_im_s1[lane], shift_s1);
      first_rounded[lane].re = re_round.value;
      first_rounded[lane].im = im_round.value;
      first_sat = first_sat | re_round.sat | im_round.sat;
    end
    first_sat = first_sat | sfr_fft_minus_j_sat(first_rounded[ROTATE_LANE].re);
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane == ROTATE_LANE) begin
        first_s2[lane] <= sfr_fft_minus_j(first_rounded[lane]);
      end else begin
        first_s2[lane] <= first_rounded[lane];
      end
    end
  end

  // Second butterfly, span 1
  always_ff @(posedge clk) begin
    shift_s3 <= second_shift_q[1];
    for (int pair = 0; pair < PAIRS; pair++) begin
      second_re_s3[SECOND_UPPER[pair]] <= sfr_fft_add(first_s2[SECOND_UPPER[pair]].re, first_s2[SECOND_LOWER[pair]].re, second_shift_q[1]);
      second_im_s3[SECOND_UPPER[pair]] <= sfr_fft_add(first_s2[SECOND_UPPER[pair]].im, first_s2[SECOND_LOWER[pair]].im, second_shift_q[1]);
      second_re_s3[SECOND_LOWER[pair]] <= sfr_fft_sub(first_s2[SECOND_UPPER[pair]].re, first_s2[SECOND_LOWER[pair]].re, second_shift_q[1]);
      second_im_s3[SECOND_LOWER[pair]] <= sfr_fft_sub(first_s2[SECOND_UPPER[pair]].im, first_s2[SECOND_LOWER[pair]].im, second_shift_q[1]);
    end
  end

  always_comb begin
    second_sat = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      sfr_fft_sat_t re_round;
      sfr_fft_sat_t im_round;
      re_round = sfr_fft_round(second_re_s3[lane], shift_s3);
      im_round = sfr_fft_round(second_im_s3[lane], shift_s3);
      second_rounded[lane].re = re_round.value;
      second_rounded[lane].im = im_round.value;
      second_sat = second_sat | re_round.sat | im_round.sat;
    end
  end

  always_ff @(posedge clk) begin
    second_s4 <= second_rounded;
  end

  assign out_valid = valid_q[STAGES-1];
  assign out_side  = side_q[STAGES-1];
  assign out_data  = second_s4;
  assign out_sat   = sat_q[STAGES-1];

endmodule
