// Sensor ingest

module sfr_ingest
  import sfr_pkg::*;
  import sfr_ingest_pkg::*;
#(
  parameter int NUM_HEADS      = NUM_HEADS_MAX,
  parameter int RANGE_FFT_SIZE = RANGE_FFT_MAX
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  logic        [NUM_HEADS-1:0][127:0]                   s_axis_tdata,
  input  logic        [NUM_HEADS-1:0][3:0]                     s_axis_tuser,
  input  logic        [NUM_HEADS-1:0]                          s_axis_tlast,
  input  logic        [NUM_HEADS-1:0]                          s_axis_tvalid,
  output logic        [NUM_HEADS-1:0]                          s_axis_tready,
  input  sfr_cfg_t    [NUM_HEADS-1:0]                          ctrl_cfg_next,
  input  logic        [NUM_HEADS-1:0]                          ctrl_head_run,
  input  logic                                                 ctrl_tbl_wr_valid,
  input  sfr_tbl_wr_t                                          ctrl_tbl_wr,
  input  sfr_cfg_t    [NUM_HEADS-1:0][NUM_SLOTS-1:0]           sched_snap,
  input  logic        [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic        [NUM_HEADS-1:0]                          sched_head_purge,
  input  logic        [NUM_HEADS-1:0]                          sched_ingest_slot_free,
  input  logic        [NUM_HEADS-1:0]                          sched_ingest_slot,
  output logic        [NUM_HEADS-1:0]                          ingest_sched_frame_start,
  output logic        [NUM_HEADS-1:0]                          ingest_sched_frame_accept,
  output logic        [NUM_HEADS-1:0]                          ingest_sched_frame_end,
  output logic        [NUM_HEADS-1:0]                          ingest_sched_frame_drop,
  output logic        [NUM_HEADS-1:0]                          ingest_sched_cc_ready,
  output logic        [1:0]                                    ingest_sched_pipe_ready,
  output logic        [NUM_HEADS-1:0]                          ingest_sched_input_done,
  output logic        [NUM_HEADS-1:0][NUM_SLOTS-1:0]           ingest_sched_busy,
  input  logic                                                 sched_range_valid,
  input  sfr_range_dispatch_t                                  sched_range_dispatch,
  output logic        [1:0]                                    ingest_range_valid,
  output sfr_range_in_t [1:0]                                  ingest_range_beat,
  output sfr_head_evt_t [NUM_HEADS-1:0]                        ingest_ctrl_evt,
  output logic        [NUM_HEADS-1:0][NUM_SLOTS-1:0][INTF_WIDE_W-1:0] ingest_slot_wide,
  input  sfr_ecc_ctl_t                                         ctrl_ingest_ecc,
  output sfr_ecc_evt_t [1:0]                                   ingest_ctrl_ecc
);

  localparam int NUM_PIPES = 2;

  // Snapshot fields used on egress
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][9:0] snap_scale_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]      snap_bank_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][GUARD_W-1:0]      snap_guard_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][TAPER_LOG2_W-1:0] snap_taper_q;

  always_ff @(posedge clk) begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        snap_scale_q[head][slot] <= sched_snap[head][slot].range_scale;
        snap_bank_q[head][slot]  <= sched_snap[head][slot].bank_range_win;
        snap_guard_q[head][slot] <= sched_snap[head][slot].intf_guard;
        snap_taper_q[head][slot] <= TAPER_LOG2_W'(sched_snap[head][slot].intf_taper_log2);
      end
    end
  end

  // Per-head wiring
  logic [NUM_HEADS-1:0]                          head_frame_start;
  logic [NUM_HEADS-1:0]                          head_frame_accept;
  logic [NUM_HEADS-1:0]                          head_frame_end;
  logic [NUM_HEADS-1:0]                          head_frame_drop;
  logic [NUM_HEADS-1:0][NUM_DROP_CAUSES-1:0]     head_drop;
  logic [NUM_HEADS-1:0]                          head_cc_valid;
  sfr_ingest_cc_t [NUM_HEADS-1:0]                head_cc;
  logic [NUM_HEADS-1:0]                          head_pop;
  logic [NUM_HEADS-1:0]                          head_rd_en;
  logic [NUM_HEADS-1:0]                          head_win_bank;
  logic [NUM_HEADS-1:0][7:0]                     head_win_index;
  logic [NUM_HEADS-1:0][127:0]                   head_rd_data;
  logic [NUM_HEADS-1:0][LANES-1:0][WINDOW_W-1:0] head_win_data;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]           head_busy;
  logic [NUM_HEADS-1:0]                          head_tbl_wr;
  logic [NUM_HEADS-1:0]                          head_intf_wide;

  // Per-pipe wiring
  logic [NUM_PIPES-1:0]                          pipe_job_valid;
  sfr_ingest_job_t                               dispatch_job;
  logic [NUM_PIPES-1:0]                          pipe_rd_en;
  logic [NUM_PIPES-1:0][HEAD_W-1:0]              pipe_rd_head;
  logic [NUM_PIPES-1:0]                          pipe_win_bank;
  logic [NUM_PIPES-1:0][7:0]                     pipe_win_index;
  logic [NUM_PIPES-1:0][NUM_HEADS-1:0]           pipe_input_done;
  logic [NUM_PIPES-1:0][NUM_HEADS-1:0][NUM_SLOTS-1:0] pipe_busy;

  // Decode the dispatch
  logic [HEAD_W-1:0] dispatch_head;
  logic              dispatch_empty;
  logic [NUM_HEADS-1:0] empty_done_q;

  assign dispatch_head  = sched_range_dispatch.tag.head;
  assign dispatch_empty = sched_range_valid && !head_cc_valid[dispatch_head];

  sfr_ingest_cc_t cc;

  assign cc = head_cc[dispatch_head];

  always_comb begin
    dispatch_job.hdr.tag        = cc.tag;
    dispatch_job.hdr.chirp      = cc.chirp;
    dispatch_job.hdr.rx         = cc.rx;
    dispatch_job.hdr.range_log2 = cc.range_log2;
    dispatch_job.hdr.scale      = snap_scale_q[dispatch_head][cc.tag.slot];
    dispatch_job.dc             = cc.dc;
    dispatch_job.span           = cc.span;
    dispatch_job.guard          = snap_guard_q[dispatch_head][cc.tag.slot];
    dispatch_job.taper_log2     = snap_taper_q[dispatch_head][cc.tag.slot];
    dispatch_job.bank           = snap_bank_q[dispatch_head][cc.tag.slot];
    dispatch_job.last_beat      = 8'((9'd1 << (cc.range_log2 - 4'd2)) - 9'd1);

    for (int head = 0; head < NUM_HEADS; head++) begin
      head_pop[head] = sched_range_valid && (dispatch_head == HEAD_W'(head));
    end
    for (int pipe = 0; pipe < NUM_PIPES; pipe++) begin
      pipe_job_valid[pipe] = sched_range_valid && !dispatch_empty
                           && (sched_range_dispatch.pipe == 1'(pipe));
    end
  end

  // A dispatch that finds no buffered channel-chirp (only possible around a purge) sends
  // nothing and releases the head's input lock at once, so the scheduler never hangs on it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_done_q <= '0;
    end else begin
      empty_done_q <= '0;
      if (dispatch_empty) begin
        empty_done_q[dispatch_head] <= 1'b1;
      end
    end
  end

  // Route each pipe's reads to its head
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      head_rd_en[head]     = 1'b0;
      head_win_bank[head]  = 1'b0;
      head_win_index[head] = '0;
      for (int pipe = NUM_PIPES - 1; pipe >= 0; pipe--) begin
        if (pipe_rd_en[pipe] && (pipe_rd_head[pipe] == HEAD_W'(head))) begin
          head_rd_en[head]     = 1'b1;
          head_win_bank[head]  = pipe_win_bank[pipe];
          head_win_index[head] = pipe_win_index[pipe];
        end
      end
    end
  end

  // Decode range window writes
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      head_tbl_wr[head] = ctrl_tbl_wr_valid && (ctrl_tbl_wr.table_id == TBL_RANGE_WIN)
                        && (ctrl_tbl_wr.head == HEAD_W'(head));
    end
  end

  sfr_ecc_evt_t [NUM_HEADS*2-1:0]     buffer_ecc;
  sfr_ecc_evt_t [NUM_HEADS*LANES-1:0] window_ecc;

  for (genvar head = 0; head < NUM_HEADS; head++) begin : g_head
    sfr_ingest_head #(
      .HEAD_ID        (head),
      .RANGE_FFT_SIZE (RANGE_FFT_SIZE)
    ) u_head (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .s_axis_tdata            (s_axis_tdata[head]),
      .s_axis_tuser            (s_axis_tuser[head]),
      .s_axis_tlast            (s_axis_tlast[head]),
      .s_axis_tvalid           (s_axis_tvalid[head]),
      .s_axis_tready           (s_axis_tready[head]),
      .ctrl_cfg_next           (ctrl_cfg_next[head]),
      .ctrl_head_run           (ctrl_head_run[head]),
      .sched_slot_epoch        (sched_slot_epoch[head]),
      .sched_head_purge        (sched_head_purge[head]),
      .sched_ingest_slot_free  (sched_ingest_slot_free[head]),
      .sched_ingest_slot       (sched_ingest_slot[head]),
      .tbl_wr_valid            (head_tbl_wr[head]),
      .tbl_wr_bank             (ctrl_tbl_wr.bank),
      .tbl_wr_addr             (ctrl_tbl_wr.addr),
      .tbl_wr_data             (ctrl_tbl_wr.data[WINDOW_W-1:0]),
      .head_sched_frame_start  (head_frame_start[head]),
      .head_sched_frame_accept (head_frame_accept[head]),
      .head_sched_frame_end    (head_frame_end[head]),
      .head_sched_frame_drop   (head_frame_drop[head]),
      .head_ctrl_drop          (head_drop[head]),
      .head_sched_cc_ready     (ingest_sched_cc_ready[head]),
      .head_egress_cc_valid    (head_cc_valid[head]),
      .head_egress_cc          (head_cc[head]),
      .egress_head_pop         (head_pop[head]),
      .egress_head_rd_en       (head_rd_en[head]),
      .egress_head_win_bank    (head_win_bank[head]),
      .egress_head_win_index   (head_win_index[head]),
      .head_egress_rd_data     (head_rd_data[head]),
      .head_egress_win_data    (head_win_data[head]),
      .head_sched_busy         (head_busy[head]),
      .head_ctrl_intf_wide     (head_intf_wide[head]),
      .head_output_slot_wide   (ingest_slot_wide[head]),
      .ctrl_head_ecc           (ctrl_ingest_ecc),
      .head_ctrl_buffer_ecc    (buffer_ecc[head*2 +: 2]),
      .head_ctrl_window_ecc    (window_ecc[head*LANES +: LANES])
    );
  end

  // Merge the RAM reports, one port per group
  sfr_ram_ecc_merge #(
    .NUM_INPUTS(NUM_HEADS * 2)
  ) u_buffer_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (buffer_ecc),
    .merge_ctrl_event (ingest_ctrl_ecc[0])
  );

  sfr_ram_ecc_merge #(
    .NUM_INPUTS(NUM_HEADS * LANES)
  ) u_window_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (window_ecc),
    .merge_ctrl_event (ingest_ctrl_ecc[1])
  );

  for (genvar pipe = 0; pipe < NUM_PIPES; pipe++) begin : g_pipe
    sfr_ingest_pipe #(
      .NUM_HEADS(NUM_HEADS)
    ) u_pipe (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .job_valid             (pipe_job_valid[pipe]),
      .job                   (dispatch_job),
      .pipe_sched_ready      (ingest_sched_pipe_ready[pipe]),
      .pipe_head_rd_en       (pipe_rd_en[pipe]),
      .pipe_head_rd_head     (pipe_rd_head[pipe]),
      .pipe_head_win_bank    (pipe_win_bank[pipe]),
      .pipe_head_win_index   (pipe_win_index[pipe]),
      .head_pipe_rd_data     (head_rd_data),
      .head_pipe_win_data    (head_win_data),
      .ingest_range_valid    (ingest_range_valid[pipe]),
      .ingest_range_beat     (ingest_range_beat[pipe]),
      .pipe_sched_input_done (pipe_input_done[pipe]),
      .pipe_sched_busy       (pipe_busy[pipe])
    );
  end

  // Scheduler and control outputs
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      ingest_sched_frame_start[head]  = head_frame_start[head];
      ingest_sched_frame_accept[head] = head_frame_accept[head];
      ingest_sched_frame_end[head]    = head_frame_end[head];
      ingest_sched_frame_drop[head]   = head_frame_drop[head];
      ingest_sched_input_done[head]   = pipe_input_done[0][head] || pipe_input_done[1][head]
                                      || empty_done_q[head];
      ingest_sched_busy[head]         = head_busy[head] | pipe_busy[0][head] | pipe_busy[1][head];

      ingest_ctrl_evt[head]             = '0;
      ingest_ctrl_evt[head].frame_start = head_frame_accept[head];
      ingest_ctrl_evt[head].frame_end   = head_frame_end[head];
      ingest_ctrl_evt[head].drop        = head_drop[head];
      ingest_ctrl_evt[head].intf_wide   = head_intf_wide[head];
    end
  end

  logic unused_ok;
  assign unused_ok = ^{ctrl_tbl_wr.data[31:WINDOW_W], sched_snap};

endmodule
