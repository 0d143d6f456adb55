// Single-path delay-feedback FFT stage

module sfr_fft_sdf
  import sfr_pkg::*;
  import sfr_fft_pkg::*;
#(
  parameter int  MAX_LOG2  = 10,
  parameter int  SPAN_LOG2 = 2,
  parameter int  PASS_W    = 1,
  localparam int BEAT_W    = MAX_LOG2 - 2
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      in_valid,
  input  logic [BEAT_W-1:0]         in_beat,
  input  logic [3:0]                in_log2,
  input  logic [MAX_LOG2-1:0]       in_shift,
  input  logic [PASS_W-1:0]         in_pass,
  input  sfr_cplx_fft_t [LANES-1:0] in_data,
  input  logic [MAX_LOG2-1:0]       in_sat,
  output logic                      out_valid,
  output logic [BEAT_W-1:0]         out_beat,
  output logic [3:0]                out_log2,
  output logic [MAX_LOG2-1:0]       out_shift,
  output logic [PASS_W-1:0]         out_pass,
  output sfr_cplx_fft_t [LANES-1:0] out_data,
  output logic [MAX_LOG2-1:0]       out_sat,
  input  sfr_ecc_ctl_t              ctrl_sdf_ecc,
  output sfr_ecc_evt_t              sdf_ctrl_ecc
);

  localparam int DELAY = 2 ** (SPAN_LOG2 - 2);
  localparam int HALF_BIT = SPAN_LOG2 - 2;
  localparam bit TWIDDLE = (SPAN_LOG2 % 2) == 0;
  localparam int TWIDDLE_LATENCY = 5;

  // Beat position and payload of one sample group
  typedef struct packed {
    logic [BEAT_W-1:0]         beat;
    logic [3:0]                log2;
    logic [MAX_LOG2-1:0]       shift;
    logic [PASS_W-1:0]         pass;
  } side_t;

  typedef struct packed {
    logic                      valid;
    side_t                     side;
    logic [MAX_LOG2-1:0]       sat;
    sfr_cplx_fft_t [LANES-1:0] data;
  } word_t;

  localparam int WORD_W = $bits(word_t);

  logic                       in_active;
  logic                       in_butterfly;
  side_t                      in_side;
  word_t                      feedback;
  logic                       feedback_primed;
  logic [WORD_W-1:0]          feedback_raw;

  logic                       butterfly_s1;
  logic                       shift_s1;
  logic                       input_valid_s1;
  side_t                      input_side_s1;
  logic [MAX_LOG2-1:0]        input_sat_s1;
  sfr_cplx_fft_t [LANES-1:0]  input_data_s1;
  logic                       feedback_valid_s1;
  side_t                      feedback_side_s1;
  logic [MAX_LOG2-1:0]        feedback_sat_s1;
  sfr_cplx_fft_t [LANES-1:0]  feedback_data_s1;
  logic signed [SUM_W-1:0]    sum_re_s1 [LANES];
  logic signed [SUM_W-1:0]    sum_im_s1 [LANES];
  logic signed [SUM_W-1:0]    diff_re_s1 [LANES];
  logic signed [SUM_W-1:0]    diff_im_s1 [LANES];

  sfr_cplx_fft_t [LANES-1:0]  sum_data;
  sfr_cplx_fft_t [LANES-1:0]  diff_data;
  logic          [LANES-1:0]  sum_lane_sat;
  logic          [LANES-1:0]  diff_lane_sat;
  logic [MAX_LOG2-1:0]        stage_bit;
  word_t                      push;
  word_t                      result;
  logic                       result_active;

  assign stage_bit = MAX_LOG2'(1) << SPAN_LOG2;

  // Decode the input beat
  assign in_side.beat  = in_beat;
  assign in_side.log2  = in_log2;
  assign in_side.shift = in_shift;
  assign in_side.pass  = in_pass;

  assign in_active    = in_valid && (in_log2 > 4'(SPAN_LOG2));
  assign in_butterfly = in_active && in_beat[HALF_BIT];

  // Sum and difference against the fed-back beat
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      sum_re_s1[lane]  <= sfr_fft_add(feedback.data[lane].re, in_data[lane].re, in_shift[SPAN_LOG2]);
      sum_im_s1[lane]  <= sfr_fft_add(feedback.data[lane].im, in_data[lane].im, in_shift[SPAN_LOG2]);
      diff_re_s1[lane] <= sfr_fft_sub(feedback.data[lane].re, in_data[lane].re, in_shift[SPAN_LOG2]);
      diff_im_s1[lane] <= sfr_fft_sub(feedback.data[lane].im, in_data[lane].im, in_shift[SPAN_LOG2]);
    end
    shift_s1         <= in_shift[SPAN_LOG2];
    input_side_s1    <= in_side;
    input_sat_s1     <= in_sat;
    input_data_s1    <= in_data;
    feedback_side_s1 <= feedback.side;
    feedback_sat_s1  <= feedback.sat;
    feedback_data_s1 <= feedback.data;
  end

  // Valid flags and mode
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      butterfly_s1      <= 1'b0;
      input_valid_s1    <= 1'b0;
      feedback_valid_s1 <= 1'b0;
    end else begin
      butterfly_s1      <= in_butterfly;
      input_valid_s1    <= in_valid;
      feedback_valid_s1 <= feedback.valid;
    end
  end

  // Round and saturate both outputs
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sfr_fft_sat_t sum_re;
      sfr_fft_sat_t sum_im;
      sfr_fft_sat_t diff_re;
      sfr_fft_sat_t diff_im;
      sum_re  = sfr_fft_round(sum_re_s1[lane], shift_s1);
      sum_im  = sfr_fft_round(sum_im_s1[lane], shift_s1);
      diff_re = sfr_fft_round(diff_re_s1[lane], shift_s1);
      diff_im = sfr_fft_round(diff_im_s1[lane], shift_s1);
      sum_data[lane].re   = sum_re.value;
      sum_data[lane].im   = sum_im.value;
      diff_data[lane].re  = diff_re.value;
      diff_data[lane].im  = diff_im.value;
      sum_lane_sat[lane]  = sum_re.sat | sum_im.sat;
      diff_lane_sat[lane] = diff_re.sat | diff_im.sat;
    end
  end

  // Select the word to store and the word to pass on
  always_comb begin
    push.valid   = input_valid_s1;
    push.side    = input_side_s1;
    result.valid = feedback_valid_s1;
    result.side  = feedback_side_s1;
    if (butterfly_s1) begin
      push.data   = diff_data;
      push.sat    = input_sat_s1 | feedback_sat_s1 | (|diff_lane_sat ? stage_bit : '0);
      result.data = sum_data;
      result.sat  = input_sat_s1 | feedback_sat_s1 | (|sum_lane_sat ? stage_bit : '0);
    end else begin
      push.data   = input_data_s1;
      push.sat    = input_sat_s1;
      result.data = feedback_data_s1;
      result.sat  = feedback_sat_s1;
    end
  end

  // Feedback delay, one beat shorter than the span to cover the sum register
  sfr_fft_delay #(
    .WIDTH (WORD_W),
    .DEPTH (DELAY - 1)
  ) u_delay (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_data        (push),
    .out_data       (feedback_raw),
    .out_primed     (feedback_primed),
    .ctrl_delay_ecc (ctrl_sdf_ecc),
    .delay_ctrl_ecc (sdf_ctrl_ecc)
  );

  // Mask stale valid flags until the delay has been filled once after reset
  always_comb begin
    feedback = word_t'(feedback_raw);
    feedback.valid = feedback.valid && feedback_primed;
  end

  assign result_active = result.valid && (result.side.log2 > 4'(SPAN_LOG2));

  if (TWIDDLE) begin : g_twiddle

    logic [SPAN_LOG2-1:0] twiddle_addr;
    logic [1:0]           twiddle_factor;
    logic                 twiddle_sat;
    side_t                side_pipe_q [TWIDDLE_LATENCY];
    logic [MAX_LOG2-1:0]  sat_pipe_q [TWIDDLE_LATENCY];
    logic                 valid_pipe_q [TWIDDLE_LATENCY];

    // Factor k1 + 2 k2 from the two beat bits above the span
    if (HALF_BIT + 1 < BEAT_W) begin : g_upper
      assign twiddle_factor = {result.side.beat[HALF_BIT], result.side.beat[HALF_BIT+1]};
    end else begin : g_top
      assign twiddle_factor = {result.side.beat[HALF_BIT], 1'b0};
    end

    if (SPAN_LOG2 > 2) begin : g_offset
      assign twiddle_addr = result_active ? {twiddle_factor, result.side.beat[HALF_BIT-1:0]} : '0;
    end else begin : g_no_offset
      assign twiddle_addr = result_active ? twiddle_factor : '0;
    end

    sfr_fft_twiddle #(
      .SPAN_LOG2(SPAN_LOG2)
    ) u_twiddle (
      .clk      (clk),
      .in_addr  (twiddle_addr),
      .in_data  (result.data),
      .out_data (out_data),
      .out_sat  (twiddle_sat)
    );

    // Carry the beat position alongside the multiplier
    always_ff @(posedge clk) begin
      side_pipe_q[0] <= result.side;
      sat_pipe_q[0]  <= result.sat;
      for (int stage = 1; stage < TWIDDLE_LATENCY; stage++) begin
        side_pipe_q[stage] <= side_pipe_q[stage-1];
        sat_pipe_q[stage]  <= sat_pipe_q[stage-1];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        for (int stage = 0; stage < TWIDDLE_LATENCY; stage++) begin
          valid_pipe_q[stage] <= 1'b0;
        end
      end else begin
        valid_pipe_q[0] <= result.valid;
        for (int stage = 1; stage < TWIDDLE_LATENCY; stage++) begin
          valid_pipe_q[stage] <= valid_pipe_q[stage-1];
        end
      end
    end

    assign out_valid = valid_pipe_q[TWIDDLE_LATENCY-1];
    assign out_beat  = side_pipe_q[TWIDDLE_LATENCY-1].beat;
    assign out_log2  = side_pipe_q[TWIDDLE_LATENCY-1].log2;
    assign out_shift = side_pipe_q[TWIDDLE_LATENCY-1].shift;
    assign out_pass  = side_pipe_q[TWIDDLE_LATENCY-1].pass;
    assign out_sat   = sat_pipe_q[TWIDDLE_LATENCY-1] | (twiddle_sat ? stage_bit : '0);

  end else begin : g_minus_j

    logic                      rotate;
    logic                      rotate_sat;
    logic                      valid_q;
    side_t                     side_q;
    sfr_cplx_fft_t [LANES-1:0] data_q;
    logic [MAX_LOG2-1:0]       sat_q;

    // Last quarter of each pair block takes -j
    assign rotate = result_active && result.side.beat[HALF_BIT] && result.side.beat[HALF_BIT-1];

    always_comb begin
      rotate_sat = 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        rotate_sat = rotate_sat | sfr_fft_minus_j_sat(result.data[lane].re);
      end
    end

    always_ff @(posedge clk) begin
      side_q <= result.side;
      for (int lane = 0; lane < LANES; lane++) begin
        data_q[lane] <= rotate ? sfr_fft_minus_j(result.data[lane]) : result.data[lane];
      end
      sat_q <= result.sat | ((rotate && rotate_sat) ? stage_bit : '0);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= result.valid;
      end
    end

    assign out_valid = valid_q;
    assign out_beat  = side_q.beat;
    assign out_log2  = side_q.log2;
    assign out_shift = side_q.shift;
    assign out_pass  = side_q.pass;
    assign out_data  = data_q;
    assign out_sat   = sat_q;

  end

endmodule
