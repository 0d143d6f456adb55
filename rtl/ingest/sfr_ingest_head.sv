// Ingest head

module sfr_ingest_head
  import sfr_pkg::*;
  import sfr_ingest_pkg::*;
#(
  parameter int                HEAD_ID        = 0,
  parameter int                RANGE_FFT_SIZE = RANGE_FFT_MAX,
  localparam int               RANGE_LOG2_MAX = $clog2(RANGE_FFT_SIZE),
  localparam int               WIN_DEPTH      = 2 * RANGE_FFT_SIZE / LANES,
  localparam int               WIN_ADDR_W     = $clog2(WIN_DEPTH),
  localparam int               BUF_ADDR_W     = INGEST_PTR_W - 1,
  localparam int               META_PTR_W     = $clog2(INGEST_META_DEPTH),
  localparam int               META_CNT_W     = META_PTR_W + 1
) (
  input  logic                                 clk,
  input  logic                                 rst_n,

  // Sensor stream
  input  logic [127:0]                         s_axis_tdata,
  input  logic [3:0]                           s_axis_tuser,
  input  logic                                 s_axis_tlast,
  input  logic                                 s_axis_tvalid,
  output logic                                 s_axis_tready,

  // Settings and slot view
  input  sfr_cfg_t                             ctrl_cfg_next,
  input  logic                                 ctrl_head_run,
  input  logic [NUM_SLOTS-1:0][EPOCH_W-1:0]    sched_slot_epoch,
  input  logic                                 sched_head_purge,
  input  logic                                 sched_ingest_slot_free,
  input  logic                                 sched_ingest_slot,

  // Range window table writes, decoded for this head
  input  logic                                 tbl_wr_valid,
  input  logic                                 tbl_wr_bank,
  input  logic [TBL_ADDR_W-1:0]                tbl_wr_addr,
  input  logic [WINDOW_W-1:0]                  tbl_wr_data,

  // Frame events
  output logic                                 head_sched_frame_start,
  output logic                                 head_sched_frame_accept,
  output logic                                 head_sched_frame_end,
  output logic                                 head_sched_frame_drop,
  output logic [NUM_DROP_CAUSES-1:0]           head_ctrl_drop,

  // Metadata FIFO head and dispatch
  output logic                                 head_sched_cc_ready,
  output logic                                 head_egress_cc_valid,
  output sfr_ingest_cc_t                       head_egress_cc,
  input  logic                                 egress_head_pop,

  // Buffer read port
  input  logic                                 egress_head_rd_en,
  input  logic                                 egress_head_win_bank,
  input  logic [7:0]                           egress_head_win_index,
  output logic [127:0]                         head_egress_rd_data,
  output logic [LANES-1:0][WINDOW_W-1:0]       head_egress_win_data,

  output logic [NUM_SLOTS-1:0]                 head_sched_busy
);

  localparam int ACC_W       = SAMPLE_W + RANGE_LOG2_MAX + 1;
  localparam int MAG_ACC_W   = MAGNITUDE_W + RANGE_LOG2_MAX + 2;
  localparam int IDLE_W      = 20;
  localparam int DOOM_WAIT   = 4;

  typedef struct packed {
    logic                       link;
    logic                       frame_end;
    logic                       chirp_start;
    logic                       frame_start;
  } sfr_tuser_t;

  // Input registers
  logic                         tready_q;
  logic                         beat_valid_s1;
  sfr_tuser_t                   beat_user_s1;
  logic                         beat_last_s1;
  sfr_cplx16_t [LANES-1:0]      beat_data_s1;

  logic                         beat_valid_s2;
  sfr_tuser_t                   beat_user_s2;
  logic                         beat_last_s2;
  sfr_cplx16_t [LANES-1:0]      beat_data_s2;
  logic signed [SAMPLE_W+1:0]   beat_sum_re_s2;
  logic signed [SAMPLE_W+1:0]   beat_sum_im_s2;
  logic [MAGNITUDE_W+2:0]       beat_magnitude_s2;

  // Frame state
  logic                         frame_open_q;
  logic                         start_pending_q;
  logic [NUM_DROP_CAUSES-1:0]   pending_fault_q;
  logic                         drop_owed_q;
  logic [NUM_DROP_CAUSES-1:0]   owed_cause_q;
  logic                         frame_slot_q;
  logic [EPOCH_W-1:0]           frame_epoch_q;
  logic [3:0]                   frame_range_log2_q;
  logic [7:0]                   frame_cc_last_q;
  logic [RX_W-1:0]              frame_rx_last_q;
  logic [CHIRP_W-1:0]           frame_chirp_last_q;
  logic                         frame_dc_enable_q;
  logic [IDLE_W-1:0]            frame_idle_limit_q;
  logic [7:0]                   beat_count_q;
  logic [RX_W-1:0]              rx_count_q;
  logic [CHIRP_W-1:0]           chirp_count_q;
  logic [IDLE_W-1:0]            idle_count_q;
  logic [META_CNT_W-1:0]        frame_pushed_q;

  // Accumulators and completion stage
  logic signed [ACC_W-1:0]      acc_re_q;
  logic signed [ACC_W-1:0]      acc_im_q;
  logic [MAG_ACC_W-1:0]         acc_magnitude_q;
  logic                         push_valid_q;
  logic [CHIRP_W-1:0]           push_chirp_q;
  logic [RX_W-1:0]              push_rx_q;

  // Buffer pointers
  logic [INGEST_PTR_W-1:0]      buf_wr_q;
  logic [INGEST_PTR_W-1:0]      buf_disp_q;
  logic [INGEST_PTR_W-1:0]      buf_rd_q;
  logic [INGEST_PTR_W-1:0]      frame_base_q;
  logic [8:0]                   job_left_q;

  // Metadata FIFO
  sfr_ingest_cc_t               meta_q [INGEST_META_DEPTH];
  logic [META_PTR_W-1:0]        meta_wr_q;
  logic [META_PTR_W-1:0]        meta_rd_q;
  logic [META_CNT_W-1:0]        meta_count_q;
  logic [NUM_SLOTS-1:0][META_CNT_W-1:0] slot_count_q;
  logic                         doomed_q;
  logic [2:0]                   doom_timer_q;
  logic                         cc_ready_q;

  // Buffer write port
  logic                         buf_wr_en_s3;
  logic [BUF_ADDR_W-1:0]        buf_wr_addr_s3;
  logic [127:0]                 buf_wr_data_s3;

  // Decision outputs
  logic                         ev_start;
  logic                         ev_accept;
  logic                         ev_end;
  logic                         ev_drop;
  logic [NUM_DROP_CAUSES-1:0]   ev_cause;
  logic                         take_beat;
  logic                         first_beat;
  logic                         rollback;
  logic                         close_frame;
  logic                         open_next;
  logic                         pending_next;
  logic [NUM_DROP_CAUSES-1:0]   pending_fault_next;
  logic                         owed_next;
  logic [NUM_DROP_CAUSES-1:0]   owed_cause_next;
  logic                         restart_base;
  logic                         discard_pending_beat;
  logic                         capture_cfg;

  // Metadata and pointer bookkeeping
  logic                         meta_pop;
  logic                         meta_push;
  logic [META_CNT_W-1:0]        count_after_pop;
  logic                         protect_head;
  logic                         keep_doomed;
  logic [META_CNT_W-1:0]        meta_remove;
  logic [INGEST_PTR_W-1:0]      head_size;
  logic [INGEST_PTR_W-1:0]      buf_disp_after;
  logic [INGEST_PTR_W-1:0]      rollback_target;
  logic [INGEST_PTR_W-1:0]      buf_wr_eff;
  logic [INGEST_PTR_W-1:0]      occupancy;
  logic [INGEST_PTR_W-1:0]      occupancy_first;
  logic [INGEST_PTR_W-1:0]      occupancy_base;
  logic [INGEST_PTR_W-1:0]      restart_pos;
  logic [INGEST_PTR_W-1:0]      drop_target;
  logic [META_CNT_W-1:0]        drop_remove;
  logic                         drop_keep;
  logic                         buf_full;
  logic                         buf_full_first;
  logic                         flush;
  logic                         doom_discard;

  // Beat expectations
  logic                         exp_chirp_start;
  logic                         exp_last;
  logic                         exp_frame_end;
  logic [NUM_DROP_CAUSES-1:0]   beat_fault;
  logic [NUM_DROP_CAUSES-1:0]   first_fault;
  logic                         timeout_hit;

  sfr_ingest_cc_t               cc_push;
  logic [3:0]                   cfg_range_log2;
  logic [3:0]                   cfg_chirp_log2;
  logic [4:0]                   cfg_num_rx;

  // Return the one-hot vector of a drop cause
  function automatic logic [NUM_DROP_CAUSES-1:0] cause_bit(input sfr_drop_cause_e cause);
    logic [NUM_DROP_CAUSES-1:0] bits;
    bits = '0;
    bits[cause] = 1'b1;
    return bits;
  endfunction

  // Check one beat against the markers expected at its position
  function automatic logic [NUM_DROP_CAUSES-1:0] check_beat(
    input logic       link,
    input logic       chirp_start,
    input logic       frame_end,
    input logic       last,
    input logic       want_chirp_start,
    input logic       want_last,
    input logic       want_frame_end,
    input logic       full
  );
    if (link) return cause_bit(DROP_LINK);
    if (last != want_last) return cause_bit(DROP_LENGTH);
    if (chirp_start != want_chirp_start) return cause_bit(DROP_MARKER);
    if (frame_end && !last) return cause_bit(DROP_MARKER);
    if (frame_end != want_frame_end) return cause_bit(DROP_COUNT);
    if (full) return cause_bit(DROP_OVERFLOW);
    return '0;
  endfunction

  // Return the smaller of two counts
  function automatic logic [META_CNT_W-1:0] min_count(
    input logic [META_CNT_W-1:0] a,
    input logic [META_CNT_W-1:0] b
  );
    return (a < b) ? a : b;
  endfunction

  // Return the magnitude of a sample, 32768 included
  function automatic logic [MAGNITUDE_W-1:0] abs_sample(input logic signed [SAMPLE_W-1:0] value);
    logic signed [SAMPLE_W:0] wide;
    wide = (SAMPLE_W+1)'(value);
    if (wide < 0) begin
      wide = -wide;
    end
    return MAGNITUDE_W'(wide);
  endfunction

  // Advance a metadata pointer with wrap
  function automatic logic [META_PTR_W-1:0] meta_step(input logic [META_PTR_W-1:0] ptr);
    return ptr + 1'b1;
  endfunction

  // Clamp the settings to the specification's limits
  always_comb begin
    cfg_range_log2 = ctrl_cfg_next.range_log2;
    if (cfg_range_log2 < 4'd6) begin
      cfg_range_log2 = 4'd6;
    end else if (cfg_range_log2 > 4'(RANGE_LOG2_MAX)) begin
      cfg_range_log2 = 4'(RANGE_LOG2_MAX);
    end

    cfg_chirp_log2 = ctrl_cfg_next.chirp_log2;
    if (cfg_chirp_log2 < 4'd5) begin
      cfg_chirp_log2 = 4'd5;
    end else if (cfg_chirp_log2 > 4'd9) begin
      cfg_chirp_log2 = 4'd9;
    end

    cfg_num_rx = ctrl_cfg_next.num_rx;
    if (cfg_num_rx == 5'd0) begin
      cfg_num_rx = 5'd1;
    end else if (cfg_num_rx > 5'(RX_MAX)) begin
      cfg_num_rx = 5'(RX_MAX);
    end
  end

  // Stream ready out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tready_q <= 1'b0;
    end else begin
      tready_q <= 1'b1;
    end
  end

  assign s_axis_tready = tready_q;

  // Capture beats of a running head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
      beat_valid_s2 <= 1'b0;
    end else begin
      beat_valid_s1 <= s_axis_tvalid && tready_q && ctrl_head_run && !sched_head_purge;
      beat_valid_s2 <= beat_valid_s1 && ctrl_head_run && !sched_head_purge;
    end
  end

  always_ff @(posedge clk) begin
    if (s_axis_tvalid && tready_q) begin
      beat_user_s1 <= sfr_tuser_t'(s_axis_tuser);
      beat_last_s1 <= s_axis_tlast;
      beat_data_s1 <= s_axis_tdata;
    end
  end

  // Sum the four samples of a beat
  always_ff @(posedge clk) begin
    if (beat_valid_s1) begin
      logic signed [SAMPLE_W+1:0] sum_re;
      logic signed [SAMPLE_W+1:0] sum_im;
      logic [MAGNITUDE_W+2:0]     magnitude;
      sum_re    = '0;
      sum_im    = '0;
      magnitude = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        sum_re    = sum_re + (SAMPLE_W+2)'(beat_data_s1[lane].re);
        sum_im    = sum_im + (SAMPLE_W+2)'(beat_data_s1[lane].im);
        magnitude = magnitude
                  + (MAGNITUDE_W+3)'(abs_sample(beat_data_s1[lane].re))
                  + (MAGNITUDE_W+3)'(abs_sample(beat_data_s1[lane].im));
      end
      beat_user_s2      <= beat_user_s1;
      beat_last_s2      <= beat_last_s1;
      beat_data_s2      <= beat_data_s1;
      beat_sum_re_s2    <= sum_re;
      beat_sum_im_s2    <= sum_im;
      beat_magnitude_s2 <= magnitude;
    end
  end

  // Expected markers at the current position
  assign exp_chirp_start = (beat_count_q == '0) && (rx_count_q == '0);
  assign exp_last        = (beat_count_q == frame_cc_last_q) && (rx_count_q == frame_rx_last_q);
  assign exp_frame_end   = exp_last && (chirp_count_q == frame_chirp_last_q);
  assign timeout_hit     = frame_open_q && !beat_valid_s2 && (idle_count_q >= frame_idle_limit_q);

  // Buffer occupancy against the oldest unread beat
  assign occupancy_base = (job_left_q != '0) ? buf_rd_q : buf_disp_q;
  assign restart_pos    = frame_open_q ? drop_target : start_pending_q ? frame_base_q : buf_wr_q;
  assign occupancy      = buf_wr_q - occupancy_base;
  assign occupancy_first = restart_pos - occupancy_base;
  assign buf_full       = occupancy[INGEST_PTR_W-1];
  assign buf_full_first = occupancy_first[INGEST_PTR_W-1];

  assign beat_fault  = check_beat(beat_user_s2.link, beat_user_s2.chirp_start,
                                  beat_user_s2.frame_end, beat_last_s2, exp_chirp_start,
                                  exp_last, exp_frame_end, buf_full);
  assign first_fault = check_beat(beat_user_s2.link, beat_user_s2.chirp_start,
                                  beat_user_s2.frame_end, beat_last_s2, 1'b1, 1'b0, 1'b0,
                                  buf_full_first);

  // Frame decisions
  always_comb begin
    ev_start             = 1'b0;
    ev_accept            = 1'b0;
    ev_end               = 1'b0;
    ev_drop              = drop_owed_q;
    ev_cause             = drop_owed_q ? owed_cause_q : '0;
    take_beat            = 1'b0;
    first_beat           = 1'b0;
    rollback             = 1'b0;
    close_frame          = 1'b0;
    open_next            = frame_open_q;
    pending_next         = 1'b0;
    pending_fault_next   = pending_fault_q;
    owed_next            = 1'b0;
    owed_cause_next      = owed_cause_q;
    restart_base         = 1'b0;
    discard_pending_beat = 1'b0;
    capture_cfg          = 1'b0;

    if (start_pending_q) begin
      // Resolve the frame start seen last cycle
      ev_start = 1'b1;
      if (beat_valid_s2 && beat_user_s2.frame_start) begin
        ev_cause             = cause_bit(DROP_MARKER);
        discard_pending_beat = 1'b1;
        restart_base         = 1'b1;
        pending_next         = 1'b1;
        pending_fault_next   = first_fault;
        take_beat            = (first_fault == '0);
        first_beat           = 1'b1;
      end else if (sched_ingest_slot_free) begin
        ev_accept   = 1'b1;
        capture_cfg = 1'b1;
        if (pending_fault_q != '0) begin
          owed_next            = 1'b1;
          owed_cause_next      = pending_fault_q;
          discard_pending_beat = 1'b1;
        end else if (beat_valid_s2 && (beat_fault != '0)) begin
          owed_next            = 1'b1;
          owed_cause_next      = beat_fault;
          discard_pending_beat = 1'b1;
        end else begin
          open_next = 1'b1;
          take_beat = beat_valid_s2;
        end
      end else begin
        ev_cause             = cause_bit(DROP_NO_SLOT);
        discard_pending_beat = 1'b1;
      end
    end else if (frame_open_q) begin
      if (timeout_hit) begin
        ev_drop     = 1'b1;
        ev_cause    = cause_bit(DROP_TIMEOUT);
        rollback    = 1'b1;
        close_frame = 1'b1;
      end else if (beat_valid_s2 && beat_user_s2.frame_start) begin
        // A new frame start drops the open frame and is resolved next cycle
        ev_drop            = 1'b1;
        ev_cause           = cause_bit(DROP_MARKER);
        rollback           = 1'b1;
        close_frame        = 1'b1;
        restart_base       = 1'b1;
        pending_next       = 1'b1;
        pending_fault_next = first_fault;
        take_beat          = (first_fault == '0);
        first_beat         = 1'b1;
      end else if (beat_valid_s2) begin
        if (beat_fault != '0) begin
          ev_drop     = 1'b1;
          ev_cause    = beat_fault;
          rollback    = 1'b1;
          close_frame = 1'b1;
        end else begin
          take_beat = 1'b1;
          if (exp_frame_end) begin
            ev_end    = 1'b1;
            open_next = 1'b0;
          end
        end
      end
    end else if (beat_valid_s2 && beat_user_s2.frame_start) begin
      if (drop_owed_q) begin
        // Keep an accept out of the cycle that carries a drop
        restart_base       = 1'b1;
        pending_next       = 1'b1;
        pending_fault_next = first_fault;
        take_beat          = (first_fault == '0);
        first_beat         = 1'b1;
      end else begin
        ev_start = 1'b1;
        if (sched_ingest_slot_free) begin
          ev_accept    = 1'b1;
          capture_cfg  = 1'b1;
          restart_base = 1'b1;
          first_beat   = 1'b1;
          if (first_fault != '0) begin
            owed_next       = 1'b1;
            owed_cause_next = first_fault;
          end else begin
            open_next = 1'b1;
            take_beat = 1'b1;
          end
        end else begin
          ev_cause = cause_bit(DROP_NO_SLOT);
        end
      end
    end

    if (close_frame) begin
      open_next = 1'b0;
    end

    // Purge or a stopped head closes everything without events
    if (flush) begin
      ev_start             = 1'b0;
      ev_accept            = 1'b0;
      ev_end               = 1'b0;
      ev_drop              = 1'b0;
      ev_cause             = '0;
      take_beat            = 1'b0;
      open_next            = 1'b0;
      pending_next         = 1'b0;
      owed_next            = 1'b0;
      restart_base         = 1'b0;
      capture_cfg          = 1'b0;
      rollback             = frame_open_q;
      discard_pending_beat = start_pending_q;
    end
  end

  assign flush = sched_head_purge || !ctrl_head_run;

  // Metadata FIFO bookkeeping
  assign meta_pop        = (egress_head_pop || doom_discard) && (meta_count_q != '0);
  assign count_after_pop = meta_count_q - META_CNT_W'(meta_pop);
  assign protect_head    = !meta_pop && (cc_ready_q || doomed_q) && (meta_count_q != '0);
  assign head_size       = INGEST_PTR_W'(1) << (head_egress_cc.range_log2 - 4'd2);
  assign buf_disp_after  = buf_disp_q + (meta_pop ? head_size : '0);
  assign doom_discard    = doomed_q && (doom_timer_q == '0) && !egress_head_pop;

  // Roll back the open frame's entries, keeping a head entry already offered
  always_comb begin
    if (frame_pushed_q < count_after_pop) begin
      drop_remove = frame_pushed_q;
      drop_keep   = 1'b0;
      drop_target = frame_base_q;
    end else begin
      drop_remove = count_after_pop - META_CNT_W'(protect_head);
      drop_keep   = protect_head;
      drop_target = buf_disp_after + (protect_head ? head_size : '0);
    end
  end

  always_comb begin
    meta_remove     = '0;
    keep_doomed     = 1'b0;
    rollback_target = buf_wr_q;
    if (sched_head_purge) begin
      meta_remove     = count_after_pop - META_CNT_W'(protect_head);
      keep_doomed     = protect_head;
      rollback_target = buf_disp_after + (protect_head ? head_size : '0);
    end else if (rollback) begin
      meta_remove     = drop_remove;
      keep_doomed     = drop_keep;
      rollback_target = drop_target;
    end
  end

  // The first beat of a restarted frame goes where the rollback left the pointer
  assign buf_wr_eff = (rollback || sched_head_purge) ? rollback_target
                    : discard_pending_beat ? frame_base_q
                    : buf_wr_q;

  assign meta_push = push_valid_q && !ev_drop && !rollback && !sched_head_purge;

  // Completed channel-chirp entry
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
    cc_push.tag.head   = HEAD_W'(HEAD_ID);
    cc_push.tag.slot   = frame_slot_q;
    cc_push.tag.epoch  = frame_epoch_q;
    cc_push.chirp      = push_chirp_q;
    cc_push.rx         = push_rx_q;
    cc_push.range_log2 = frame_range_log2_q;
    cc_push.dc.re      = frame_dc_enable_q ? SAMPLE_W'(dc_re) : '0;
    cc_push.dc.im      = frame_dc_enable_q ? SAMPLE_W'(dc_im) : '0;
    cc_push.magnitude  = MAGNITUDE_W'(magnitude);
  end

  // Frame state and counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q       <= 1'b0;
      start_pending_q    <= 1'b0;
      pending_fault_q    <= '0;
      drop_owed_q        <= 1'b0;
      owed_cause_q       <= '0;
      frame_slot_q       <= 1'b0;
      frame_epoch_q      <= '0;
      frame_range_log2_q <= 4'd6;
      frame_cc_last_q    <= 8'd15;
      frame_rx_last_q    <= '0;
      frame_chirp_last_q <= CHIRP_W'(31);
      frame_dc_enable_q  <= 1'b0;
      frame_idle_limit_q <= '1;
      beat_count_q       <= '0;
      rx_count_q         <= '0;
      chirp_count_q      <= '0;
      idle_count_q       <= '0;
      frame_pushed_q     <= '0;
      push_valid_q       <= 1'b0;
      push_chirp_q       <= '0;
      push_rx_q          <= '0;
    end else begin
      frame_open_q    <= open_next;
      start_pending_q <= pending_next;
      pending_fault_q <= pending_fault_next;
      drop_owed_q     <= owed_next;
      owed_cause_q    <= owed_cause_next;

      if (capture_cfg) begin
        frame_slot_q       <= sched_ingest_slot;
        frame_epoch_q      <= sched_slot_epoch[sched_ingest_slot];
        frame_range_log2_q <= cfg_range_log2;
        frame_cc_last_q    <= 8'((9'd1 << (cfg_range_log2 - 4'd2)) - 9'd1);
        frame_rx_last_q    <= RX_W'(cfg_num_rx - 5'd1);
        frame_chirp_last_q <= CHIRP_W'((10'd1 << cfg_chirp_log2) - 10'd1);
        frame_dc_enable_q  <= ctrl_cfg_next.dc_enable;
        frame_idle_limit_q <= {ctrl_cfg_next.stall_timeout, 4'b0};
      end

      // Position of the next beat
      if (take_beat) begin
        if (first_beat) begin
          beat_count_q  <= 8'd1;
          rx_count_q    <= '0;
          chirp_count_q <= '0;
        end else if (beat_count_q == frame_cc_last_q) begin
          beat_count_q <= '0;
          if (rx_count_q == frame_rx_last_q) begin
            rx_count_q    <= '0;
            chirp_count_q <= chirp_count_q + 1'b1;
          end else begin
            rx_count_q <= rx_count_q + 1'b1;
          end
        end else begin
          beat_count_q <= beat_count_q + 1'b1;
        end
      end

      // Stall timer
      if (!frame_open_q || beat_valid_s2) begin
        idle_count_q <= '0;
      end else if (idle_count_q != '1) begin
        idle_count_q <= idle_count_q + 1'b1;
      end

      // Channel-chirp completion, pushed next cycle
      push_valid_q <= take_beat && !first_beat && (beat_count_q == frame_cc_last_q)
                   && !flush;
      if (take_beat && !first_beat && (beat_count_q == frame_cc_last_q)) begin
        push_chirp_q <= chirp_count_q;
        push_rx_q    <= rx_count_q;
      end

      if (restart_base) begin
        frame_pushed_q <= '0;
      end else if (meta_push) begin
        frame_pushed_q <= frame_pushed_q + 1'b1;
      end
    end
  end

  // Channel-chirp accumulators
  always_ff @(posedge clk) begin
    if (take_beat) begin
      if (first_beat || (beat_count_q == '0)) begin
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

  // Buffer pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_q     <= '0;
      buf_disp_q   <= '0;
      buf_rd_q     <= '0;
      frame_base_q <= '0;
      job_left_q   <= '0;
    end else begin
      if (take_beat) begin
        buf_wr_q <= buf_wr_eff + 1'b1;
      end else begin
        buf_wr_q <= buf_wr_eff;
      end

      if (restart_base) begin
        frame_base_q <= buf_wr_eff;
      end

      buf_disp_q <= buf_disp_after;

      if (egress_head_pop && (meta_count_q != '0)) begin
        buf_rd_q   <= buf_disp_q;
        job_left_q <= 9'(head_size);
      end else if (egress_head_rd_en) begin
        buf_rd_q   <= buf_rd_q + 1'b1;
        job_left_q <= job_left_q - 1'b1;
      end
    end
  end

  // Metadata FIFO pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_wr_q    <= '0;
      meta_rd_q    <= '0;
      meta_count_q <= '0;
      slot_count_q <= '0;
      doomed_q     <= 1'b0;
      doom_timer_q <= '0;
      cc_ready_q   <= 1'b0;
    end else begin
      logic [META_CNT_W-1:0]                count_next;
      logic [NUM_SLOTS-1:0][META_CNT_W-1:0] slot_next;
      logic                                 doomed_next;

      count_next = count_after_pop - meta_remove + META_CNT_W'(meta_push);
      slot_next  = slot_count_q;
      if (meta_pop) begin
        slot_next[head_egress_cc.tag.slot] = slot_next[head_egress_cc.tag.slot] - 1'b1;
      end
      if (sched_head_purge) begin
        slot_next = '0;
        if (protect_head) begin
          slot_next[head_egress_cc.tag.slot] = META_CNT_W'(1);
        end
      end else if (rollback) begin
        slot_next[frame_slot_q] = slot_next[frame_slot_q] - meta_remove;
      end
      if (meta_push) begin
        slot_next[frame_slot_q] = slot_next[frame_slot_q] + 1'b1;
      end

      doomed_next = doomed_q;
      if (meta_pop) begin
        doomed_next = 1'b0;
      end
      if (keep_doomed) begin
        doomed_next = 1'b1;
      end

      meta_rd_q    <= meta_pop ? meta_step(meta_rd_q) : meta_rd_q;
      meta_wr_q    <= meta_wr_q - META_PTR_W'(meta_remove) + META_PTR_W'(meta_push);
      meta_count_q <= count_next;
      slot_count_q <= slot_next;
      doomed_q     <= doomed_next;
      if (keep_doomed && !doomed_q) begin
        doom_timer_q <= 3'(DOOM_WAIT - 1);
      end else if (doom_timer_q != '0) begin
        doom_timer_q <= doom_timer_q - 1'b1;
      end
      cc_ready_q <= (count_next != '0) && !doomed_next && !sched_head_purge;
    end
  end

  // Metadata storage
  always_ff @(posedge clk) begin
    if (meta_push) begin
      meta_q[meta_wr_q] <= cc_push;
    end
  end

  assign head_sched_cc_ready  = cc_ready_q;
  assign head_egress_cc_valid = (meta_count_q != '0);
  assign head_egress_cc       = meta_q[meta_rd_q];

  // Buffer write port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_en_s3 <= 1'b0;
    end else begin
      buf_wr_en_s3 <= take_beat;
    end
  end

  always_ff @(posedge clk) begin
    if (take_beat) begin
      buf_wr_addr_s3 <= buf_wr_eff[BUF_ADDR_W-1:0];
      buf_wr_data_s3 <= beat_data_s2;
    end
  end

  logic [1:0] buf_ecc_status;

  sfr_ram_1r1w #(
    .WIDTH        (128),
    .DEPTH        (INGEST_BUF_BEATS),
    .READ_LATENCY (2)
  ) u_buffer (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (buf_wr_en_s3),
    .wr_addr         (buf_wr_addr_s3),
    .wr_data         (buf_wr_data_s3),
    .rd_en           (egress_head_rd_en),
    .rd_addr         (buf_rd_q[BUF_ADDR_W-1:0]),
    .rd_data         (head_egress_rd_data),
    .ecc_inject      (2'b00),
    .ecc_corrected   (buf_ecc_status[0]),
    .ecc_uncorrected (buf_ecc_status[1])
  );

  // Range window table, one RAM per lane
  logic                  win_wr_en_q;
  logic                  win_wr_bank_q;
  logic [TBL_ADDR_W-1:0] win_wr_addr_q;
  logic [WINDOW_W-1:0]   win_wr_data_q;
  logic [LANES-1:0][1:0] win_ecc_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_wr_en_q <= 1'b0;
    end else begin
      win_wr_en_q <= tbl_wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_wr_valid) begin
      win_wr_bank_q <= tbl_wr_bank;
      win_wr_addr_q <= tbl_wr_addr;
      win_wr_data_q <= tbl_wr_data;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_window
    sfr_ram_1r1w #(
      .WIDTH        (WINDOW_W),
      .DEPTH        (WIN_DEPTH),
      .READ_LATENCY (2)
    ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (win_wr_en_q && (win_wr_addr_q[1:0] == 2'(lane))),
      .wr_addr         (WIN_ADDR_W'({win_wr_bank_q, win_wr_addr_q[TBL_ADDR_W-1:2]})),
      .wr_data         (win_wr_data_q),
      .rd_en           (egress_head_rd_en),
      .rd_addr         (WIN_ADDR_W'({egress_head_win_bank, egress_head_win_index})),
      .rd_data         (head_egress_win_data[lane]),
      .ecc_inject      (2'b00),
      .ecc_corrected   (win_ecc_status[lane][0]),
      .ecc_uncorrected (win_ecc_status[lane][1])
    );
  end

  // Frame events
  assign head_sched_frame_start  = ev_start;
  assign head_sched_frame_accept = ev_accept;
  assign head_sched_frame_end    = ev_end;
  assign head_sched_frame_drop   = ev_drop;
  assign head_ctrl_drop          = ev_cause;

  // Slot busy: open frame, pending push, buffered entries, reading job
  logic [NUM_SLOTS-1:0] busy_q;
  logic                 job_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_slot_q <= 1'b0;
    end else if (egress_head_pop && (meta_count_q != '0)) begin
      job_slot_q <= head_egress_cc.tag.slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        busy_q[slot] <= (open_next && (frame_slot_q == 1'(slot)) && !capture_cfg)
                     || (open_next && capture_cfg && (sched_ingest_slot == 1'(slot)))
                     || (meta_push && (frame_slot_q == 1'(slot)))
                     || (take_beat && !first_beat && (frame_slot_q == 1'(slot)))
                     || (slot_count_q[slot] != '0)
                     || ((job_left_q != '0) && (job_slot_q == 1'(slot)));
      end
    end
  end

  assign head_sched_busy = busy_q;

  logic unused_ok;
  assign unused_ok = ^{buf_ecc_status, win_ecc_status, ctrl_cfg_next, beat_user_s1};

endmodule
