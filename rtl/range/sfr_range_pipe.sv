// Range FFT pipeline

module sfr_range_pipe
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS      = NUM_HEADS_MAX,
  parameter int RANGE_FFT_SIZE = RANGE_FFT_MAX
) (
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic                                 ingest_pipe_valid,
  input  sfr_range_in_t                        ingest_pipe_beat,
  output logic                                 pipe_cube_valid,
  output sfr_range_out_t                       pipe_cube_beat,
  output logic                                 pipe_sched_done_valid,
  output logic [HEAD_W-1:0]                    pipe_sched_done_head,
  output logic                                 pipe_sat_valid,
  output sfr_sat_evt_t                         pipe_sat,
  output logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]  pipe_sched_busy,
  input  sfr_ecc_ctl_t                         ctrl_pipe_ecc,
  output sfr_ecc_evt_t [$clog2(RANGE_FFT_SIZE)-3:0] pipe_ctrl_ecc
);

  localparam int MAX_LOG2 = $clog2(RANGE_FFT_SIZE);
  localparam int HDR_W = $bits(sfr_range_hdr_t);
  localparam int PRODUCT_W = SAMPLE_W + WINDOW_W;
  localparam int WINDOW_SHIFT = 11;
  localparam int OUT_SHIFT = FFT_DATA_W - SAMPLE_W;
  localparam int STAGE_FLAGS = 10;

  // Jobs of one slot in flight, wide enough for one-beat jobs through the whole pipe
  localparam int JOB_COUNT_W = 9;

  localparam logic signed [PRODUCT_W-1:0] WINDOW_HALF = PRODUCT_W'(1) <<< (WINDOW_SHIFT - 1);
  localparam logic signed [PRODUCT_W-1:0] WINDOW_MAX = PRODUCT_W'((2 ** (FFT_DATA_W - 1)) - 1);
  localparam logic signed [PRODUCT_W-1:0] WINDOW_MIN = -PRODUCT_W'(2 ** (FFT_DATA_W - 1));
  localparam logic signed [FFT_DATA_W-1:0] OUT_HALF = FFT_DATA_W'(1) <<< (OUT_SHIFT - 1);
  localparam logic signed [FFT_DATA_W:0] OUT_MAX = (FFT_DATA_W + 1)'((2 ** (SAMPLE_W - 1)) - 1);
  localparam logic signed [FFT_DATA_W:0] OUT_MIN = -(FFT_DATA_W + 1)'(2 ** (SAMPLE_W - 1));

  // Window stage registers
  logic                                  valid_s0;
  sfr_range_in_t                         beat_s0;
  logic                                  valid_s1;
  logic                                  valid_s2;
  logic                                  valid_s3;
  sfr_range_hdr_t                        hdr_s1;
  sfr_range_hdr_t                        hdr_s2;
  sfr_range_hdr_t                        hdr_s3;
  logic [1:0]                            marks_s1;
  logic [1:0]                            marks_s2;
  logic [1:0]                            marks_s3;
  logic signed [PRODUCT_W-1:0]           re_product_s1 [LANES];
  logic signed [PRODUCT_W-1:0]           im_product_s1 [LANES];
  logic signed [PRODUCT_W-1:0]           re_product_s2 [LANES];
  logic signed [PRODUCT_W-1:0]           im_product_s2 [LANES];
  sfr_cplx_fft_t [LANES-1:0]             windowed_s3;

  // Core ports
  logic                                  fft_valid;
  logic                                  fft_first;
  logic                                  fft_last;
  logic [HDR_W-1:0]                      fft_tag;
  sfr_cplx_fft_t [LANES-1:0]             fft_data;
  logic [MAX_LOG2-1:0]                   fft_sat;
  sfr_range_hdr_t                        fft_hdr;

  // Output stage
  sfr_cplx16_t [LANES-1:0]               rounded;
  logic                                  round_sat;
  logic                                  job_round_sat_q;
  logic                                  job_round_sat;
  logic [7:0]                            beat_index_q;
  logic [7:0]                            beat_index;
  logic                                  out_valid_q;
  sfr_range_out_t                        out_beat_q;
  logic                                  done_valid_q;
  logic                                  sat_valid_q;
  sfr_sat_evt_t                          sat_q;
  logic [STAGE_FLAGS:0]                  job_flags;

  // Busy accounting
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][JOB_COUNT_W-1:0] jobs_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][JOB_COUNT_W-1:0] jobs_next;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]                  busy_q;

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
    end else begin
      valid_s0 <= ingest_pipe_valid;
      valid_s1 <= valid_s0;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    beat_s0 <= ingest_pipe_beat;
  end

  // Window multiply, two pipeline stages
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      re_product_s1[lane] <= beat_s0.sample[lane].re * $signed(beat_s0.window[lane]);
      im_product_s1[lane] <= beat_s0.sample[lane].im * $signed(beat_s0.window[lane]);
    end
    re_product_s2 <= re_product_s1;
    im_product_s2 <= im_product_s1;
    hdr_s1        <= beat_s0.hdr;
    hdr_s2        <= hdr_s1;
    hdr_s3        <= hdr_s2;
    marks_s1      <= {beat_s0.first, beat_s0.last};
    marks_s2      <= marks_s1;
    marks_s3      <= marks_s2;
  end

  // Round to 20 bits with four fraction bits
  function automatic logic signed [FFT_DATA_W-1:0] window_round(
      input logic signed [PRODUCT_W-1:0] product);
    logic signed [PRODUCT_W-1:0] shifted;
    shifted = (product + WINDOW_HALF) >>> WINDOW_SHIFT;
    if (shifted > WINDOW_MAX) begin
      return WINDOW_MAX[FFT_DATA_W-1:0];
    end
    if (shifted < WINDOW_MIN) begin
      return WINDOW_MIN[FFT_DATA_W-1:0];
    end
    return shifted[FFT_DATA_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      windowed_s3[lane].re <= window_round(re_product_s2[lane]);
      windowed_s3[lane].im <= window_round(im_product_s2[lane]);
    end
  end

  sfr_fft #(
    .MAX_LOG2 (MAX_LOG2),
    .TAG_W    (HDR_W)
  ) u_fft (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (valid_s3),
    .in_first     (marks_s3[1]),
    .in_last      (marks_s3[0]),
    .in_log2      (hdr_s3.range_log2),
    .in_scale     (hdr_s3.scale[MAX_LOG2-1:0]),
    .in_tag       (hdr_s3),
    .in_data      (windowed_s3),
    .out_valid    (fft_valid),
    .out_first    (fft_first),
    .out_last     (fft_last),
    .out_tag      (fft_tag),
    .out_data     (fft_data),
    .out_sat      (fft_sat),
    .ctrl_fft_ecc (ctrl_pipe_ecc),
    .fft_ctrl_ecc (pipe_ctrl_ecc)
  );

  assign fft_hdr = sfr_range_hdr_t'(fft_tag);

  // Round to 16 bits and flag saturation
  function automatic logic signed [FFT_DATA_W:0] out_round(
      input logic signed [FFT_DATA_W-1:0] value);
    return ((FFT_DATA_W + 1)'(value) + (FFT_DATA_W + 1)'(OUT_HALF)) >>> OUT_SHIFT;
  endfunction

  always_comb begin
    round_sat = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [FFT_DATA_W:0] re_wide;
      logic signed [FFT_DATA_W:0] im_wide;
      re_wide = out_round(fft_data[lane].re);
      im_wide = out_round(fft_data[lane].im);
      rounded[lane].re = re_wide[SAMPLE_W-1:0];
      rounded[lane].im = im_wide[SAMPLE_W-1:0];
      if (re_wide > OUT_MAX) begin
        rounded[lane].re = OUT_MAX[SAMPLE_W-1:0];
        round_sat = 1'b1;
      end else if (re_wide < OUT_MIN) begin
        rounded[lane].re = OUT_MIN[SAMPLE_W-1:0];
        round_sat = 1'b1;
      end
      if (im_wide > OUT_MAX) begin
        rounded[lane].im = OUT_MAX[SAMPLE_W-1:0];
        round_sat = 1'b1;
      end else if (im_wide < OUT_MIN) begin
        rounded[lane].im = OUT_MIN[SAMPLE_W-1:0];
        round_sat = 1'b1;
      end
    end
  end

  // Beat index and job flags
  assign beat_index    = fft_first ? '0 : beat_index_q + 1'b1;
  assign job_round_sat = (fft_first ? 1'b0 : job_round_sat_q) | round_sat;
  assign job_flags     = {job_round_sat, STAGE_FLAGS'(fft_sat)};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index_q    <= '0;
      job_round_sat_q <= 1'b0;
    end else if (fft_valid) begin
      beat_index_q    <= beat_index;
      job_round_sat_q <= job_round_sat;
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      done_valid_q <= 1'b0;
      sat_valid_q  <= 1'b0;
      sat_q        <= '0;
    end else begin
      out_valid_q  <= fft_valid;
      done_valid_q <= fft_valid && fft_last;
      sat_valid_q  <= fft_valid && fft_last && (job_flags != '0);
      if (fft_valid && fft_last) begin
        sat_q.tag    <= fft_hdr.tag;
        sat_q.stages <= job_flags;
      end
    end
  end

  always_ff @(posedge clk) begin
    out_beat_q.hdr    <= fft_hdr;
    out_beat_q.first  <= fft_first;
    out_beat_q.last   <= fft_last;
    out_beat_q.beat   <= beat_index;
    out_beat_q.sample <= rounded;
  end

  // Count jobs per slot from first input beat to last output beat
  always_comb begin
    jobs_next = jobs_q;
    for (int head = 0; head < NUM_HEADS; head++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        logic enter;
        logic leave;
        enter = ingest_pipe_valid && ingest_pipe_beat.first
                && (ingest_pipe_beat.hdr.tag.head == HEAD_W'(head))
                && (ingest_pipe_beat.hdr.tag.slot == 1'(slot));
        leave = out_valid_q && out_beat_q.last
                && (out_beat_q.hdr.tag.head == HEAD_W'(head))
                && (out_beat_q.hdr.tag.slot == 1'(slot));
        if (enter && !leave) begin
          jobs_next[head][slot] = jobs_q[head][slot] + 1'b1;
        end else if (leave && !enter) begin
          jobs_next[head][slot] = jobs_q[head][slot] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jobs_q <= '0;
      busy_q <= '0;
    end else begin
      jobs_q <= jobs_next;
      for (int head = 0; head < NUM_HEADS; head++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          busy_q[head][slot] <= (jobs_next[head][slot] != '0);
        end
      end
    end
  end

  assign pipe_cube_valid       = out_valid_q;
  assign pipe_cube_beat        = out_beat_q;
  assign pipe_sched_done_valid = done_valid_q;
  assign pipe_sched_done_head  = sat_q.tag.head;
  assign pipe_sat_valid        = sat_valid_q;
  assign pipe_sat              = sat_q;
  assign pipe_sched_busy       = busy_q;

endmodule
