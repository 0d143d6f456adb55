// Ingest egress pipe

module sfr_ingest_pipe
  import sfr_pkg::*;
  import sfr_ingest_pkg::*;
#(
  parameter int  NUM_HEADS   = NUM_HEADS_MAX,
  parameter int  READY_LEAD  = 8
) (
  input  logic                                         clk,
  input  logic                                         rst_n,

  // Job from the dispatch crossbar
  input  logic                                         job_valid,
  input  sfr_ingest_job_t                              job,
  output logic                                         pipe_sched_ready,

  // Buffer read request to the job's head
  output logic                                         pipe_head_rd_en,
  output logic [HEAD_W-1:0]                            pipe_head_rd_head,
  output logic                                         pipe_head_win_bank,
  output logic [7:0]                                   pipe_head_win_index,
  input  logic [NUM_HEADS-1:0][127:0]                  head_pipe_rd_data,
  input  logic [NUM_HEADS-1:0][LANES-1:0][WINDOW_W-1:0] head_pipe_win_data,

  // Range beats
  output logic                                         ingest_range_valid,
  output sfr_range_in_t                                ingest_range_beat,
  output logic [NUM_HEADS-1:0]                         pipe_sched_input_done,
  output logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]          pipe_sched_busy
);

  localparam int STAGES = 7;
  localparam int PRODUCT_W = SAMPLE_W + 18;
  localparam logic signed [PRODUCT_W-1:0] ROUND_HALF = PRODUCT_W'(16384);
  localparam logic signed [PRODUCT_W-1:0] PRODUCT_MAX = PRODUCT_W'(32767);
  localparam logic signed [PRODUCT_W-1:0] PRODUCT_MIN = -PRODUCT_W'(32768);

  localparam int DIST_W = 12;
  localparam logic [DIST_W-1:0] DIST_FAR = DIST_W'(2047);

  typedef struct packed {
    sfr_range_hdr_t              hdr;
    sfr_cplx16_t                 dc;
    logic [TAPER_LOG2_W-1:0]     taper_log2;
    logic                        first;
    logic                        last;
  } sfr_pipe_ctl_t;

  // Job queue of two: the job being read and the one that follows it
  logic                  cur_valid_q;
  logic                  next_valid_q;
  sfr_ingest_job_t       cur_q;
  sfr_ingest_job_t       next_q;
  logic                  push;
  logic                  issue;
  logic                  issue_last;
  logic [7:0]            beat_q;
  logic [8:0]            beats_left;
  logic                  ready_q;

  assign push       = job_valid && !next_valid_q;
  assign issue      = cur_valid_q;
  assign issue_last = issue && (beat_q == cur_q.last_beat);
  assign beats_left = 9'(cur_q.last_beat) - 9'(beat_q) + 9'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q  <= 1'b0;
      next_valid_q <= 1'b0;
    end else if (issue_last) begin
      cur_valid_q  <= next_valid_q || push;
      next_valid_q <= next_valid_q && push;
    end else if (push) begin
      cur_valid_q  <= 1'b1;
      next_valid_q <= cur_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_last) begin
      if (next_valid_q) begin
        cur_q <= next_q;
        if (push) begin
          next_q <= job;
        end
      end else if (push) begin
        cur_q <= job;
      end
    end else if (push) begin
      if (cur_valid_q) begin
        next_q <= job;
      end else begin
        cur_q <= job;
      end
    end
  end

  // Beat counter of the job being read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (issue_last) begin
      beat_q <= '0;
    end else if (issue) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // Ready once the current job is within READY_LEAD beats of its end
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= (!cur_valid_q && !push)
              || (issue_last && !next_valid_q && !push)
              || (cur_valid_q && !next_valid_q && !issue_last && !push
                  && (beats_left <= 9'(READY_LEAD + 1)));
    end
  end

  assign pipe_sched_ready = ready_q;

  // Read request
  assign pipe_head_rd_en     = issue;
  assign pipe_head_rd_head   = cur_q.hdr.tag.head;
  assign pipe_head_win_bank  = cur_q.bank;
  assign pipe_head_win_index = beat_q;

  // Control pipeline alongside the buffer read
  logic          [STAGES:1] valid_q;
  sfr_pipe_ctl_t [STAGES:1] ctl_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ctl_q[1].hdr        <= cur_q.hdr;
      ctl_q[1].dc         <= cur_q.dc;
      ctl_q[1].taper_log2 <= cur_q.taper_log2;
      ctl_q[1].first      <= (beat_q == '0);
      ctl_q[1].last       <= issue_last;
    end
    for (int stage = 2; stage <= STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
    end
  end

  // Select the head's read data
  sfr_cplx16_t [LANES-1:0]              data_s3;
  logic        [LANES-1:0][WINDOW_W-1:0] window_s3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      data_s3   <= head_pipe_rd_data[ctl_q[2].hdr.tag.head];
      window_s3 <= head_pipe_win_data[ctl_q[2].hdr.tag.head];
    end
  end

  // Subtract the DC estimate
  sfr_cplx16_t [LANES-1:0]              data_s4;
  logic        [LANES-1:0][WINDOW_W-1:0] window_s4;

  function automatic logic signed [SAMPLE_W-1:0] sub_sat(input logic signed [SAMPLE_W-1:0] value,
                                                         input logic signed [SAMPLE_W-1:0] offset);
    logic signed [SAMPLE_W:0] diff;
    diff = (SAMPLE_W + 1)'(value) - (SAMPLE_W + 1)'(offset);
    if (diff > (SAMPLE_W + 1)'(32767)) return SAMPLE_W'(32767);
    if (diff < -(SAMPLE_W + 1)'(32768)) return SAMPLE_W'(-32768);
    return diff[SAMPLE_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        data_s4[lane].re <= sub_sat(data_s3[lane].re, ctl_q[3].dc.re);
        data_s4[lane].im <= sub_sat(data_s3[lane].im, ctl_q[3].dc.im);
      end
      window_s4 <= window_s3;
    end
  end

  // Distances of each lane's sample to the own span and the carry span
  logic        [LANES-1:0][DIST_W-1:0] left_s1;
  logic        [LANES-1:0][DIST_W-1:0] right_s1;
  logic        [LANES-1:0][DIST_W-1:0] carry_s1;
  logic        [LANES-1:0][DIST_W-2:0] own_s2;
  logic        [LANES-1:0][DIST_W-2:0] after_carry_s2;
  logic        [LANES-1:0]             far_s3;
  logic        [LANES-1:0][TAPER_ADDR_W-1:0] taper_addr_s3;

  always_ff @(posedge clk) begin
    if (issue) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [DIST_W-1:0] index;
        index = DIST_W'({beat_q, 2'(lane)});
        if (cur_q.span.any) begin
          left_s1[lane]  <= DIST_W'(cur_q.span.first) - DIST_W'(cur_q.guard) - index;
          right_s1[lane] <= index - DIST_W'(cur_q.span.last) - DIST_W'(cur_q.guard);
        end else begin
          left_s1[lane]  <= DIST_FAR;
          right_s1[lane] <= DIST_FAR;
        end
        if (cur_q.span.carry != '0) begin
          carry_s1[lane] <= index - DIST_W'(cur_q.span.carry) + DIST_W'(1);
        end else begin
          carry_s1[lane] <= DIST_FAR;
        end
      end
    end
  end

  // Clamp each distance at zero inside its span
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [DIST_W-1:0] own;
        own = ($signed(left_s1[lane]) > $signed(right_s1[lane])) ? left_s1[lane] : right_s1[lane];
        own_s2[lane]         <= own[DIST_W-1] ? '0 : own[DIST_W-2:0];
        after_carry_s2[lane] <= carry_s1[lane][DIST_W-1] ? '0 : carry_s1[lane][DIST_W-2:0];
      end
    end
  end

  // Take the nearer span and scale the distance to the table
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [DIST_W-2:0] distance;
        distance = (own_s2[lane] < after_carry_s2[lane]) ? own_s2[lane] : after_carry_s2[lane];
        far_s3[lane]        <= (distance >> ctl_q[2].taper_log2) != '0;
        taper_addr_s3[lane] <= TAPER_ADDR_W'(distance << (3'(TAPER_LOG2_MAX) - ctl_q[2].taper_log2));
      end
    end
  end

  // Look up the raised-cosine weight
  logic [LANES-1:0][TAPER_W-1:0] taper_s4;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_taper
    sfr_ingest_taper_rom u_taper (
      .clk      (clk),
      .enable   (valid_q[3]),
      .one      (far_s3[lane]),
      .addr     (taper_addr_s3[lane]),
      .weight_q (taper_s4[lane])
    );
  end

  // Apply the interference weight
  logic signed [LANES-1:0][1:0][PRODUCT_W-1:0] product_s5;
  logic signed [LANES-1:0][1:0][PRODUCT_W-1:0] product_s6;
  logic        [LANES-1:0][WINDOW_W-1:0]       window_s5;
  logic        [LANES-1:0][WINDOW_W-1:0]       window_s6;

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        product_s5[lane][0] <= data_s4[lane].re * $signed({1'b0, taper_s4[lane]});
        product_s5[lane][1] <= data_s4[lane].im * $signed({1'b0, taper_s4[lane]});
      end
      window_s5 <= window_s4;
    end
    if (valid_q[5]) begin
      product_s6 <= product_s5;
      window_s6  <= window_s5;
    end
  end

  // Round the tapered sample back to 16 bits
  function automatic logic signed [SAMPLE_W-1:0] taper_round(
      input logic signed [PRODUCT_W-1:0] product);
    logic signed [PRODUCT_W-1:0] rounded;
    rounded = (product + ROUND_HALF) >>> 15;
    if (rounded > PRODUCT_MAX) return SAMPLE_W'(32767);
    if (rounded < PRODUCT_MIN) return SAMPLE_W'(-32768);
    return rounded[SAMPLE_W-1:0];
  endfunction

  sfr_range_in_t beat_s7;

  always_ff @(posedge clk) begin
    if (valid_q[6]) begin
      beat_s7.hdr    <= ctl_q[6].hdr;
      beat_s7.first  <= ctl_q[6].first;
      beat_s7.last   <= ctl_q[6].last;
      beat_s7.window <= window_s6;
      for (int lane = 0; lane < LANES; lane++) begin
        beat_s7.sample[lane].re <= taper_round(product_s6[lane][0]);
        beat_s7.sample[lane].im <= taper_round(product_s6[lane][1]);
      end
    end
  end

  assign ingest_range_valid = valid_q[STAGES];
  assign ingest_range_beat  = beat_s7;

  // Input done at the last beat sent
  always_comb begin
    pipe_sched_input_done = '0;
    if (valid_q[STAGES] && beat_s7.last) begin
      pipe_sched_input_done[beat_s7.hdr.tag.head] = 1'b1;
    end
  end

  // Slot busy over the queue and the stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_sched_busy <= '0;
    end else begin
      logic [NUM_HEADS-1:0][NUM_SLOTS-1:0] busy;
      busy = '0;
      if (job_valid) begin
        busy[job.hdr.tag.head][job.hdr.tag.slot] = 1'b1;
      end
      if (cur_valid_q && !issue_last) begin
        busy[cur_q.hdr.tag.head][cur_q.hdr.tag.slot] = 1'b1;
      end
      if (next_valid_q) begin
        busy[next_q.hdr.tag.head][next_q.hdr.tag.slot] = 1'b1;
      end
      if (issue) begin
        busy[cur_q.hdr.tag.head][cur_q.hdr.tag.slot] = 1'b1;
      end
      for (int stage = 1; stage < STAGES; stage++) begin
        if (valid_q[stage]) begin
          busy[ctl_q[stage].hdr.tag.head][ctl_q[stage].hdr.tag.slot] = 1'b1;
        end
      end
      pipe_sched_busy <= busy;
    end
  end

endmodule
