// Ingest marker checker

module sfr_ingest_frame
  import sfr_pkg::*;
  import sfr_ingest_pkg::*;
#(
  parameter int                RANGE_FFT_SIZE = RANGE_FFT_MAX,
  localparam int               RANGE_LOG2_MAX = $clog2(RANGE_FFT_SIZE)
) (
  input  logic                                 clk,
  input  logic                                 rst_n,

  // Settings and slot view
  input  sfr_cfg_t                             ctrl_cfg_next,
  input  logic [NUM_SLOTS-1:0][EPOCH_W-1:0]    sched_slot_epoch,
  input  logic                                 sched_ingest_slot_free,
  input  logic                                 sched_ingest_slot,
  input  logic                                 flush,

  // Beat under check and buffer room
  input  logic                                 beat_valid_s2,
  input  sfr_ingest_tuser_t                    beat_user_s2,
  input  logic                                 beat_last_s2,
  input  logic                                 buf_full,
  input  logic                                 buf_full_first,

  // Decisions
  output logic                                 ev_start,
  output logic                                 ev_accept,
  output logic                                 ev_end,
  output logic                                 ev_drop,
  output logic [NUM_DROP_CAUSES-1:0]           ev_cause,
  output logic                                 take_beat,
  output logic                                 first_beat,
  output logic                                 rollback,
  output logic                                 restart_base,
  output logic                                 discard_pending_beat,
  output logic                                 capture_cfg,
  output logic                                 open_next,

  // Frame state
  output logic                                 frame_open_q,
  output logic                                 start_pending_q,
  output logic                                 drop_owed_q,
  output logic                                 frame_slot_q,
  output logic [EPOCH_W-1:0]                   frame_epoch_q,
  output logic [3:0]                           frame_range_log2_q,
  output logic                                 frame_dc_enable_q,
  output sfr_ingest_intf_cfg_t                 frame_intf_q,

  // Position of the beat taken and channel-chirp completion
  output logic [7:0]                           take_index,
  output logic [RX_W-1:0]                      take_rx,
  output logic                                 push_valid_q,
  output logic [CHIRP_W-1:0]                   push_chirp_q,
  output logic [RX_W-1:0]                      push_rx_q
);

  localparam int IDLE_W = 20;

  logic [NUM_DROP_CAUSES-1:0]   pending_fault_q;
  logic [NUM_DROP_CAUSES-1:0]   owed_cause_q;
  logic [7:0]                   frame_cc_last_q;
  logic [RX_W-1:0]              frame_rx_last_q;
  logic [CHIRP_W-1:0]           frame_chirp_last_q;
  logic [IDLE_W-1:0]            frame_idle_limit_q;
  logic [7:0]                   beat_count_q;
  logic [RX_W-1:0]              rx_count_q;
  logic [CHIRP_W-1:0]           chirp_count_q;
  logic [IDLE_W-1:0]            idle_count_q;

  logic                         close_frame;
  logic                         pending_next;
  logic [NUM_DROP_CAUSES-1:0]   pending_fault_next;
  logic                         owed_next;
  logic [NUM_DROP_CAUSES-1:0]   owed_cause_next;

  logic                         exp_chirp_start;
  logic                         exp_last;
  logic                         exp_frame_end;
  logic [NUM_DROP_CAUSES-1:0]   beat_fault;
  logic [NUM_DROP_CAUSES-1:0]   first_fault;
  logic                         timeout_hit;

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
      input logic link, input logic chirp_start, input logic frame_end, input logic last,
      input logic want_chirp_start, input logic want_last, input logic want_frame_end,
      input logic full);
    if (link) return cause_bit(DROP_LINK);
    if (last != want_last) return cause_bit(DROP_LENGTH);
    if (chirp_start != want_chirp_start) return cause_bit(DROP_MARKER);
    if (frame_end && !last) return cause_bit(DROP_MARKER);
    if (frame_end != want_frame_end) return cause_bit(DROP_COUNT);
    if (full) return cause_bit(DROP_OVERFLOW);
    return '0;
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

  // Expected markers at the current position
  assign exp_chirp_start = (beat_count_q == '0) && (rx_count_q == '0);
  assign exp_last        = (beat_count_q == frame_cc_last_q) && (rx_count_q == frame_rx_last_q);
  assign exp_frame_end   = exp_last && (chirp_count_q == frame_chirp_last_q);
  assign timeout_hit     = frame_open_q && !beat_valid_s2 && (idle_count_q >= frame_idle_limit_q);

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
      frame_intf_q       <= '0;
      frame_idle_limit_q <= '1;
      beat_count_q       <= '0;
      rx_count_q         <= '0;
      chirp_count_q      <= '0;
      idle_count_q       <= '0;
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
        frame_intf_q.enable    <= ctrl_cfg_next.intf_enable;
        frame_intf_q.threshold <= ctrl_cfg_next.intf_threshold;
        frame_intf_q.guard     <= ctrl_cfg_next.intf_guard;
        frame_intf_q.wide      <= ctrl_cfg_next.intf_wide;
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
      push_valid_q <= take_beat && !first_beat && (beat_count_q == frame_cc_last_q) && !flush;
      if (take_beat && !first_beat && (beat_count_q == frame_cc_last_q)) begin
        push_chirp_q <= chirp_count_q;
        push_rx_q    <= rx_count_q;
      end
    end
  end

  // Position of the beat being taken
  assign take_index = first_beat ? '0 : beat_count_q;
  assign take_rx    = first_beat ? '0 : rx_count_q;

  logic unused_ok;
  assign unused_ok = ^{ctrl_cfg_next};

endmodule
