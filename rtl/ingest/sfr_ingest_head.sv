// Ingest head

module sfr_ingest_head
  import sfr_pkg::*;
  import sfr_ingest_pkg::*;
#(
  parameter int                HEAD_ID        = 0,
  parameter int                RANGE_FFT_SIZE = RANGE_FFT_MAX,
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

  output logic [NUM_SLOTS-1:0]                 head_sched_busy,

  // Wide interference spans
  output logic                                 head_ctrl_intf_wide,
  output logic [NUM_SLOTS-1:0][INTF_WIDE_W-1:0] head_output_slot_wide,

  // RAM error injection and reports: buffer and metadata, then the window lanes
  input  sfr_ecc_ctl_t                         ctrl_head_ecc,
  output sfr_ecc_evt_t [1:0]                   head_ctrl_buffer_ecc,
  output sfr_ecc_evt_t [LANES-1:0]             head_ctrl_window_ecc
);

  // Input registers
  logic                         tready_q;
  logic                         beat_valid_s1;
  sfr_ingest_tuser_t            beat_user_s1;
  logic                         beat_last_s1;
  sfr_cplx16_t [LANES-1:0]      beat_data_s1;

  logic                         beat_valid_s2;
  sfr_ingest_tuser_t            beat_user_s2;
  logic                         beat_last_s2;
  sfr_cplx16_t [LANES-1:0]      beat_data_s2;
  logic signed [SAMPLE_W+1:0]   beat_sum_re_s2;
  logic signed [SAMPLE_W+1:0]   beat_sum_im_s2;
  logic [MAGNITUDE_W+2:0]       beat_magnitude_s2;
  logic [LANES-1:0][MAGNITUDE_W-1:0] beat_lane_magnitude_s2;

  // Frame decisions and state
  logic                         ev_start;
  logic                         ev_accept;
  logic                         ev_end;
  logic                         ev_drop;
  logic [NUM_DROP_CAUSES-1:0]   ev_cause;
  logic                         take_beat;
  logic                         first_beat;
  logic                         rollback;
  logic                         restart_base;
  logic                         discard_pending_beat;
  logic                         capture_cfg;
  logic                         open_next;
  logic                         frame_open_q;
  logic                         start_pending_q;
  logic                         drop_owed_q;
  logic                         frame_slot_q;
  logic [EPOCH_W-1:0]           frame_epoch_q;
  logic [3:0]                   frame_range_log2_q;
  logic                         frame_dc_enable_q;
  sfr_ingest_intf_cfg_t         frame_intf_q;
  logic [7:0]                   take_index;
  logic [RX_W-1:0]              take_rx;
  logic                         push_valid_q;
  logic [CHIRP_W-1:0]           push_chirp_q;
  logic [RX_W-1:0]              push_rx_q;
  logic                         flush;

  // Buffer pointers
  logic [INGEST_PTR_W-1:0]      buf_wr_q;
  logic [INGEST_PTR_W-1:0]      buf_disp_q;
  logic [INGEST_PTR_W-1:0]      buf_rd_q;
  logic [INGEST_PTR_W-1:0]      frame_base_q;
  logic [8:0]                   job_left_q;
  logic [META_CNT_W-1:0]        frame_pushed_q;

  // Metadata FIFO view
  logic                         meta_pop;
  logic                         meta_push;
  logic [META_CNT_W-1:0]        count_after_pop;
  logic                         protect_head;
  logic [META_CNT_W-1:0]        meta_count_q;
  logic                         meta_head_valid_q;
  logic                         cc_ready_q;
  logic                         doomed_q;
  logic [NUM_SLOTS-1:0][META_CNT_W-1:0] slot_count_q;
  sfr_ingest_cc_t               cc_push;
  logic                         egress_pop_taken;

  // Buffer write port
  logic                         buf_wr_en_s3;
  logic [BUF_ADDR_W-1:0]        buf_wr_addr_s3;
  logic [127:0]                 buf_wr_data_s3;

  // Rollback and occupancy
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

  // Statistics and wide spans
  sfr_cplx16_t                  accum_push_dc;
  sfr_ingest_span_t             accum_push_span;
  logic [NUM_SLOTS-1:0]         accum_busy;

  function automatic logic [MAGNITUDE_W-1:0] abs_sample(input logic signed [SAMPLE_W-1:0] value);
    logic signed [SAMPLE_W:0] wide;
    wide = (SAMPLE_W + 1)'(value);
    if (wide < 0) begin
      wide = -wide;
    end
    return MAGNITUDE_W'(wide);
  endfunction

  // Advance a metadata pointer with wrap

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
      beat_user_s1 <= sfr_ingest_tuser_t'(s_axis_tuser);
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
      for (int lane = 0; lane < LANES; lane++) begin
        beat_lane_magnitude_s2[lane] <= abs_sample(beat_data_s1[lane].re) +
            abs_sample(beat_data_s1[lane].im);
      end
    end
  end


  assign flush = sched_head_purge || !ctrl_head_run;

  // Marker checks and frame decisions
  sfr_ingest_frame #(
    .RANGE_FFT_SIZE(RANGE_FFT_SIZE)
  ) u_frame (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ctrl_cfg_next          (ctrl_cfg_next),
    .sched_slot_epoch       (sched_slot_epoch),
    .sched_ingest_slot_free (sched_ingest_slot_free),
    .sched_ingest_slot      (sched_ingest_slot),
    .flush                  (flush),
    .beat_valid_s2          (beat_valid_s2),
    .beat_user_s2           (beat_user_s2),
    .beat_last_s2           (beat_last_s2),
    .buf_full               (buf_full),
    .buf_full_first         (buf_full_first),
    .ev_start               (ev_start),
    .ev_accept              (ev_accept),
    .ev_end                 (ev_end),
    .ev_drop                (ev_drop),
    .ev_cause               (ev_cause),
    .take_beat              (take_beat),
    .first_beat             (first_beat),
    .rollback               (rollback),
    .restart_base           (restart_base),
    .discard_pending_beat   (discard_pending_beat),
    .capture_cfg            (capture_cfg),
    .open_next              (open_next),
    .frame_open_q           (frame_open_q),
    .start_pending_q        (start_pending_q),
    .drop_owed_q            (drop_owed_q),
    .frame_slot_q           (frame_slot_q),
    .frame_epoch_q          (frame_epoch_q),
    .frame_range_log2_q     (frame_range_log2_q),
    .frame_dc_enable_q      (frame_dc_enable_q),
    .frame_intf_q           (frame_intf_q),
    .take_index             (take_index),
    .take_rx                (take_rx),
    .push_valid_q           (push_valid_q),
    .push_chirp_q           (push_chirp_q),
    .push_rx_q              (push_rx_q)
  );

  // DC, level and interference spans of each channel-chirp
  sfr_ingest_accum #(
    .RANGE_FFT_SIZE(RANGE_FFT_SIZE)
  ) u_accum (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .flush                  (flush),
    .capture_cfg            (capture_cfg),
    .sched_ingest_slot      (sched_ingest_slot),
    .frame_slot_q           (frame_slot_q),
    .frame_range_log2_q     (frame_range_log2_q),
    .frame_dc_enable_q      (frame_dc_enable_q),
    .frame_intf_q           (frame_intf_q),
    .take_beat              (take_beat),
    .take_index             (take_index),
    .take_rx                (take_rx),
    .beat_sum_re_s2         (beat_sum_re_s2),
    .beat_sum_im_s2         (beat_sum_im_s2),
    .beat_magnitude_s2      (beat_magnitude_s2),
    .beat_lane_magnitude_s2 (beat_lane_magnitude_s2),
    .push_valid_q           (push_valid_q),
    .push_rx_q              (push_rx_q),
    .accum_push_dc          (accum_push_dc),
    .accum_push_span        (accum_push_span),
    .accum_ctrl_intf_wide   (head_ctrl_intf_wide),
    .accum_output_slot_wide (head_output_slot_wide),
    .accum_head_busy        (accum_busy)
  );

  // Buffer occupancy against the oldest unread beat
  assign occupancy_base = (job_left_q != '0) ? buf_rd_q : buf_disp_q;
  assign restart_pos    = frame_open_q ? drop_target : start_pending_q ? frame_base_q : buf_wr_q;
  assign occupancy      = buf_wr_q - occupancy_base;
  assign occupancy_first = restart_pos - occupancy_base;
  assign buf_full       = occupancy[INGEST_PTR_W-1];
  assign buf_full_first = occupancy_first[INGEST_PTR_W-1];

  // Metadata FIFO bookkeeping
  assign head_size        = INGEST_PTR_W'(1) << (head_egress_cc.range_log2 - 4'd2);
  assign buf_disp_after   = buf_disp_q + (meta_pop ? head_size : '0);
  assign egress_pop_taken = egress_head_pop && meta_head_valid_q;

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
    cc_push.tag.head   = HEAD_W'(HEAD_ID);
    cc_push.tag.slot   = frame_slot_q;
    cc_push.tag.epoch  = frame_epoch_q;
    cc_push.chirp      = push_chirp_q;
    cc_push.rx         = push_rx_q;
    cc_push.range_log2 = frame_range_log2_q;
    cc_push.dc         = accum_push_dc;
    cc_push.span       = accum_push_span;
  end

  // Buffer pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_wr_q       <= '0;
      buf_disp_q     <= '0;
      buf_rd_q       <= '0;
      frame_base_q   <= '0;
      job_left_q     <= '0;
      frame_pushed_q <= '0;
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

      if (egress_pop_taken) begin
        buf_rd_q   <= buf_disp_q;
        job_left_q <= 9'(head_size);
      end else if (egress_head_rd_en) begin
        buf_rd_q   <= buf_rd_q + 1'b1;
        job_left_q <= job_left_q - 1'b1;
      end

      // Saturate the frame's push count. A frame has many more channel-chirps than the FIFO
      // holds, and a wrapped count would roll back too few entries on a drop.
      if (restart_base) begin
        frame_pushed_q <= '0;
      end else if (meta_push && (frame_pushed_q != '1)) begin
        frame_pushed_q <= frame_pushed_q + 1'b1;
      end
    end
  end

  // Channel-chirp metadata
  sfr_ingest_meta #(
    .HEAD_ID(HEAD_ID)
  ) u_meta (
    .clk               (clk),
    .rst_n             (rst_n),
    .meta_push         (meta_push),
    .push_entry        (cc_push),
    .push_slot         (frame_slot_q),
    .egress_meta_pop   (egress_head_pop),
    .sched_head_purge  (sched_head_purge),
    .rollback          (rollback),
    .meta_remove       (meta_remove),
    .keep_doomed       (keep_doomed),
    .meta_pop          (meta_pop),
    .count_after_pop   (count_after_pop),
    .protect_head      (protect_head),
    .meta_count_q      (meta_count_q),
    .meta_head_valid_q (meta_head_valid_q),
    .meta_head_q       (head_egress_cc),
    .cc_ready_q        (cc_ready_q),
    .doomed_q          (doomed_q),
    .slot_count_q      (slot_count_q),
    .ctrl_meta_ecc     (ctrl_head_ecc),
    .meta_ctrl_ecc     (head_ctrl_buffer_ecc[1])
  );

  assign head_sched_cc_ready  = cc_ready_q;
  assign head_egress_cc_valid = meta_head_valid_q;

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

  sfr_ecc_flip_t buf_inject;
  logic       buf_corrected;
  logic       buf_uncorrected;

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
    .ecc_inject      (buf_inject),
    .ecc_corrected   (buf_corrected),
    .ecc_uncorrected (buf_uncorrected)
  );

  sfr_ram_ecc_tap #(
    .DEPTH        (INGEST_BUF_BEATS),
    .READ_LATENCY (2),
    .RAM_INDEX    (ECC_RAM_INGEST_BUFFER),
    .OWNER_HEAD   (HEAD_ID)
  ) u_buffer_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_head_ecc),
    .wr_en               (buf_wr_en_s3),
    .wr_addr             (buf_wr_addr_s3),
    .rd_en               (egress_head_rd_en),
    .rd_addr             (buf_rd_q[BUF_ADDR_W-1:0]),
    .rd_written          (1'b1),
    .tap_ram_inject      (buf_inject),
    .ram_tap_corrected   (buf_corrected),
    .ram_tap_uncorrected (buf_uncorrected),
    .tap_ctrl_event      (head_ctrl_buffer_ecc[0])
  );

  // Range window table
  sfr_ingest_window #(
    .HEAD_ID        (HEAD_ID),
    .RANGE_FFT_SIZE (RANGE_FFT_SIZE)
  ) u_window (
    .clk                  (clk),
    .rst_n                (rst_n),
    .tbl_wr_valid         (tbl_wr_valid),
    .tbl_wr_bank          (tbl_wr_bank),
    .tbl_wr_addr          (tbl_wr_addr),
    .tbl_wr_data          (tbl_wr_data),
    .egress_head_rd_en    (egress_head_rd_en),
    .egress_head_win_bank (egress_head_win_bank),
    .egress_head_win_index(egress_head_win_index),
    .head_egress_win_data (head_egress_win_data),
    .ctrl_head_ecc        (ctrl_head_ecc),
    .head_ctrl_window_ecc (head_ctrl_window_ecc)
  );

  // Frame events
  assign head_sched_frame_start  = ev_start;
  assign head_sched_frame_accept = ev_accept;
  assign head_sched_frame_end    = ev_end;
  assign head_sched_frame_drop   = ev_drop;
  assign head_ctrl_drop          = ev_cause;

  // Slot busy: open frame, pending push, buffered entries, reading job, completion in measure
  logic [NUM_SLOTS-1:0] busy_q;
  logic                 job_slot_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_slot_q <= 1'b0;
    end else if (egress_pop_taken) begin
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
                     || ((job_left_q != '0) && (job_slot_q == 1'(slot)))
                     || accum_busy[slot];
      end
    end
  end

  assign head_sched_busy = busy_q;

  logic unused_ok;
  assign unused_ok = ^{beat_user_s1, drop_owed_q, meta_count_q, doomed_q};

endmodule
