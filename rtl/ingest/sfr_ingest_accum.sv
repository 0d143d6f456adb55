// Ingest channel-chirp statistics and interference detection

module sfr_ingest_accum
  import sfr_pkg::*;
  import sfr_ingest_pkg::*;
#(
  parameter int                RANGE_FFT_SIZE = RANGE_FFT_MAX,
  localparam int               RANGE_LOG2_MAX = $clog2(RANGE_FFT_SIZE)
) (
  input  logic                                  clk,
  input  logic                                  rst_n,

  // Frame control
  input  logic                                  flush,
  input  logic                                  capture_cfg,
  input  logic                                  sched_ingest_slot,
  input  logic                                  frame_slot_q,
  input  logic [3:0]                            frame_range_log2_q,
  input  logic                                  frame_dc_enable_q,
  input  sfr_ingest_intf_cfg_t                  frame_intf_q,

  // Beat taken
  input  logic                                  take_beat,
  input  logic [7:0]                            take_index,
  input  logic [RX_W-1:0]                       take_rx,
  input  logic signed [SAMPLE_W+1:0]            beat_sum_re_s2,
  input  logic signed [SAMPLE_W+1:0]            beat_sum_im_s2,
  input  logic [MAGNITUDE_W+2:0]                beat_magnitude_s2,
  input  logic [LANES-1:0][MAGNITUDE_W-1:0]     beat_lane_magnitude_s2,

  // Channel-chirp completion
  input  logic                                  push_valid_q,
  input  logic [RX_W-1:0]                       push_rx_q,
  output sfr_cplx16_t                           accum_push_dc,
  output sfr_ingest_span_t                      accum_push_span,

  // Wide spans
  output logic                                  accum_ctrl_intf_wide,
  output logic [NUM_SLOTS-1:0][INTF_WIDE_W-1:0] accum_output_slot_wide,
  output logic [NUM_SLOTS-1:0]                  accum_head_busy
);

  localparam int ACC_W = SAMPLE_W + RANGE_LOG2_MAX + 1;
  localparam int MAG_ACC_W = MAGNITUDE_W + RANGE_LOG2_MAX + 2;
  localparam int EARLY_BEATS = 5;
  localparam int EARLY_IDX_W = $clog2(EARLY_BEATS);
  localparam int EARLY_W = (EARLY_BEATS + 1) * LANES;
  localparam int PRODUCT_W = MAGNITUDE_W + 16;
  localparam int EDGE_W = SAMPLE_IDX_W + 2;
  localparam logic [MAGNITUDE_W-1:0] LEVEL_MAX = MAGNITUDE_W'(65536);

  // Return the lowest set bit of a flag vector
  function automatic logic [4:0] lowest_set(input logic [EARLY_W-1:0] flags);
    logic [4:0] index;
    index = '0;
    for (int bit_index = EARLY_W - 1; bit_index >= 0; bit_index--) begin
      if (flags[bit_index]) begin
        index = 5'(bit_index);
      end
    end
    return index;
  endfunction

  // Return the highest set bit of a flag vector
  function automatic logic [4:0] highest_set(input logic [EARLY_W-1:0] flags);
    logic [4:0] index;
    index = '0;
    for (int bit_index = 0; bit_index < EARLY_W; bit_index++) begin
      if (flags[bit_index]) begin
        index = 5'(bit_index);
      end
    end
    return index;
  endfunction

  // Channel-chirp accumulators
  logic signed [ACC_W-1:0]      acc_re_q;
  logic signed [ACC_W-1:0]      acc_im_q;
  logic [MAG_ACC_W-1:0]         acc_magnitude_q;

  always_ff @(posedge clk) begin
    if (take_beat) begin
      if (take_index == '0) begin
        acc_re_q        <= ACC_W'(beat_sum_re_s2);
        acc_im_q        <= ACC_W'(beat_sum_im_s2);
        acc_magnitude_q <= MAG_ACC_W'(beat_magnitude_s2);
      end else begin
        acc_re_q        <= acc_re_q + ACC_W'(beat_sum_re_s2);
        acc_im_q        <= acc_im_q + ACC_W'(beat_sum_im_s2);
        acc_magnitude_q <= acc_magnitude_q + MAG_ACC_W'(beat_magnitude_s2);
      end
    end
  end

  // Round the DC estimate and the mean magnitude
  logic [MAGNITUDE_W-1:0] push_magnitude;

  always_comb begin
    logic signed [ACC_W:0]  half;
    /* verilator lint_off UNUSEDSIGNAL */
    // A mean of 16-bit samples fits in 16 bits, so the upper bits are only sign copies
    logic signed [ACC_W:0]  dc_re;
    logic signed [ACC_W:0]  dc_im;
    logic [MAG_ACC_W:0]     magnitude;
    /* verilator lint_on UNUSEDSIGNAL */
    half      = (ACC_W+1)'(1) <<< (frame_range_log2_q - 4'd1);
    dc_re     = ((ACC_W+1)'(acc_re_q) + half) >>> frame_range_log2_q;
    dc_im     = ((ACC_W+1)'(acc_im_q) + half) >>> frame_range_log2_q;
    magnitude = ((MAG_ACC_W+1)'(acc_magnitude_q) + (MAG_ACC_W+1)'(half)) >> frame_range_log2_q;
    accum_push_dc.re = frame_dc_enable_q ? SAMPLE_W'(dc_re) : '0;
    accum_push_dc.im = frame_dc_enable_q ? SAMPLE_W'(dc_im) : '0;
    push_magnitude   = MAGNITUDE_W'(magnitude);
  end

  // Level of each receive channel
  logic [RX_MAX-1:0][MAGNITUDE_W-1:0] level_q;
  logic [RX_MAX-1:0]                  level_valid_q;

  always_ff @(posedge clk) begin
    if (push_valid_q) begin
      level_q[push_rx_q] <= push_magnitude;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_valid_q <= '0;
    end else if (flush) begin
      level_valid_q <= '0;
    end else if (push_valid_q) begin
      level_valid_q[push_rx_q] <= 1'b1;
    end
  end

  // Threshold of the channel-chirp being received. The level is read at beat 1, so that the
  // previous chirp's update has landed even with one receive channel, and the threshold is
  // ready four cycles later, by beat 5 at the earliest, after two product registers.
  logic [MAGNITUDE_W-1:0]       level_sel_q;
  logic                         level_sel_valid_q;
  logic                         product_valid_q;
  logic                         product_s2_valid_q;
  logic [PRODUCT_W-1:0]         product_q;
  logic [PRODUCT_W-1:0]         product_s2_q;
  logic [MAGNITUDE_W-1:0]       threshold_q;

  always_ff @(posedge clk) begin
    if (take_beat && (take_index == 8'd1)) begin
      level_sel_q <= level_q[take_rx];
    end
    product_q    <= level_sel_q * frame_intf_q.threshold;
    product_s2_q <= product_q;
    if (!product_s2_valid_q || !frame_intf_q.enable || (product_s2_q[PRODUCT_W-1:24] != '0)) begin
      threshold_q <= LEVEL_MAX;
    end else begin
      threshold_q <= MAGNITUDE_W'(product_s2_q[23:8]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_sel_valid_q  <= 1'b0;
      product_valid_q    <= 1'b0;
      product_s2_valid_q <= 1'b0;
    end else begin
      if (take_beat && (take_index == 8'd1)) begin
        level_sel_valid_q <= level_valid_q[take_rx];
      end
      product_valid_q    <= level_sel_valid_q;
      product_s2_valid_q <= product_valid_q;
    end
  end

  // Hold the first four beats until the threshold is ready
  logic [EARLY_BEATS-1:0][LANES-1:0][MAGNITUDE_W-1:0] early_q;

  always_ff @(posedge clk) begin
    if (take_beat && (take_index < 8'(EARLY_BEATS))) begin
      early_q[take_index[EARLY_IDX_W-1:0]] <= beat_lane_magnitude_s2;
    end
  end

  // Flag samples above the threshold
  logic [EARLY_W-1:0] flags;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int beat = 0; beat < EARLY_BEATS; beat++) begin
        flags[beat*LANES+lane] = (early_q[beat][lane] > threshold_q);
      end
      flags[EARLY_BEATS*LANES+lane] = (beat_lane_magnitude_s2[lane] > threshold_q);
    end
  end

  // First and last flagged sample of the channel-chirp
  logic                         hull_any_q;
  logic [SAMPLE_IDX_W-1:0]      hull_first_q;
  logic [SAMPLE_IDX_W-1:0]      hull_last_q;
  logic [EARLY_W-1:0]           beat_flags;
  logic [4:0]                   beat_lowest;
  logic [4:0]                   beat_highest;

  assign beat_flags   = EARLY_W'(flags[EARLY_W-1 -: LANES]);
  assign beat_lowest  = lowest_set(beat_flags);
  assign beat_highest = highest_set(beat_flags);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hull_any_q <= 1'b0;
    end else if (take_beat && (take_index == 8'(EARLY_BEATS))) begin
      hull_any_q <= (flags != '0);
    end else if (take_beat && (take_index > 8'(EARLY_BEATS)) && (beat_flags != '0)) begin
      hull_any_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take_beat && (take_index == 8'(EARLY_BEATS))) begin
      hull_first_q <= SAMPLE_IDX_W'(lowest_set(flags));
      hull_last_q  <= SAMPLE_IDX_W'(highest_set(flags));
    end else if (take_beat && (take_index > 8'(EARLY_BEATS)) && (beat_flags != '0)) begin
      if (!hull_any_q) begin
        hull_first_q <= {take_index, beat_lowest[1:0]};
      end
      hull_last_q <= {take_index, beat_highest[1:0]};
    end
  end

  // Carry into the next chirp of each receive channel
  logic [RX_MAX-1:0][GUARD_W-1:0] carry_q;

  assign accum_push_span.any   = hull_any_q;
  assign accum_push_span.first = hull_first_q;
  assign accum_push_span.last  = hull_last_q;
  assign accum_push_span.carry = carry_q[push_rx_q];

  // Widen the span by the guard after the push
  logic                         post1_valid_q;
  logic                         post1_carry_q;
  logic                         post1_slot_q;
  logic [RX_W-1:0]              post1_rx_q;
  logic                         post1_any_q;
  logic signed [EDGE_W-1:0]     post1_start_q;
  logic signed [EDGE_W-1:0]     post1_end_q;
  logic [3:0]                   post1_log2_q;
  logic [7:0]                   post1_wide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post1_valid_q <= 1'b0;
      post1_carry_q <= 1'b0;
    end else begin
      post1_valid_q <= push_valid_q;
      post1_carry_q <= push_valid_q && !capture_cfg;
    end
  end

  always_ff @(posedge clk) begin
    if (push_valid_q) begin
      post1_slot_q  <= frame_slot_q;
      post1_rx_q    <= push_rx_q;
      post1_any_q   <= hull_any_q;
      post1_start_q <= EDGE_W'(hull_first_q) - EDGE_W'(frame_intf_q.guard);
      post1_end_q   <= EDGE_W'(hull_last_q) + EDGE_W'(frame_intf_q.guard);
      post1_log2_q  <= frame_range_log2_q;
      post1_wide_q  <= frame_intf_q.wide;
    end
  end

  // Clip the span to the channel-chirp and find the carry
  logic                         post2_valid_q;
  logic                         post2_carry_q;
  logic                         post2_slot_q;
  logic [RX_W-1:0]              post2_rx_q;
  logic                         post2_any_q;
  logic [SAMPLE_IDX_W-1:0]      post2_start_q;
  logic [SAMPLE_IDX_W-1:0]      post2_end_q;
  logic [GUARD_W-1:0]           post2_carry_out_q;
  logic [3:0]                   post2_log2_q;
  logic [7:0]                   post2_wide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post2_valid_q <= 1'b0;
      post2_carry_q <= 1'b0;
    end else begin
      post2_valid_q <= post1_valid_q;
      post2_carry_q <= post1_carry_q && !capture_cfg;
    end
  end

  always_ff @(posedge clk) begin
    if (post1_valid_q) begin
      logic signed [EDGE_W-1:0] last_index;
      logic signed [EDGE_W-1:0] beyond;
      last_index = (EDGE_W'(1) <<< post1_log2_q) - EDGE_W'(1);
      beyond     = post1_end_q - last_index;
      post2_slot_q  <= post1_slot_q;
      post2_rx_q    <= post1_rx_q;
      post2_any_q   <= post1_any_q;
      post2_start_q <= post1_start_q[EDGE_W-1] ? '0 : SAMPLE_IDX_W'(post1_start_q);
      post2_end_q   <= (post1_end_q > last_index) ? SAMPLE_IDX_W'(last_index)
                                                  : SAMPLE_IDX_W'(post1_end_q);
      post2_carry_out_q <= (post1_any_q && (beyond > 0)) ? GUARD_W'(beyond) : '0;
      post2_log2_q  <= post1_log2_q;
      post2_wide_q  <= post1_wide_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_q <= '0;
    end else if (capture_cfg) begin
      carry_q <= '0;
    end else if (post2_carry_q) begin
      carry_q[post2_rx_q] <= post2_carry_out_q;
    end
  end

  // Compare the span with the wide fraction
  logic                         post3_valid_q;
  logic                         post3_slot_q;
  logic                         wide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      post3_valid_q <= 1'b0;
      post3_slot_q  <= 1'b0;
      wide_q        <= 1'b0;
    end else begin
      logic [SAMPLE_IDX_W:0]     length;
      logic [SAMPLE_IDX_W+8:0]   scaled_length;
      logic [SAMPLE_IDX_W+8:0]   limit;
      length        = (SAMPLE_IDX_W+1)'(post2_end_q) - (SAMPLE_IDX_W+1)'(post2_start_q)
                    + (SAMPLE_IDX_W+1)'(1);
      scaled_length = (SAMPLE_IDX_W+9)'(length) << 8;
      limit         = (SAMPLE_IDX_W+9)'(post2_wide_q) << post2_log2_q;
      post3_valid_q <= post2_valid_q;
      if (post2_valid_q) begin
        post3_slot_q <= post2_slot_q;
      end
      wide_q <= post2_valid_q && post2_any_q && (scaled_length > limit);
    end
  end

  // Wide spans per frame slot
  logic [NUM_SLOTS-1:0][INTF_WIDE_W-1:0] slot_wide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_wide_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (capture_cfg && (sched_ingest_slot == 1'(slot))) begin
          slot_wide_q[slot] <= '0;
        end else if (wide_q && (post3_slot_q == 1'(slot))) begin
          slot_wide_q[slot] <= slot_wide_q[slot] + 1'b1;
        end
      end
    end
  end

  assign accum_ctrl_intf_wide   = wide_q;
  assign accum_output_slot_wide = slot_wide_q;

  // Slot busy while a completion is still being measured
  always_comb begin
    accum_head_busy = '0;
    if (post1_valid_q) begin
      accum_head_busy[post1_slot_q] = 1'b1;
    end
    if (post2_valid_q) begin
      accum_head_busy[post2_slot_q] = 1'b1;
    end
    if (post3_valid_q) begin
      accum_head_busy[post3_slot_q] = 1'b1;
    end
  end

  logic unused_ok;
  assign unused_ok = ^{product_s2_q[7:0], beat_lowest[4:2], beat_highest[4:2]};

endmodule
