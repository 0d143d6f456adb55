// Scheduler

module sfr_sched
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX,
  parameter int TILE_SIZE = TILE_SAMPLES
) (
  input  logic                                                     clk,
  input  logic                                                     rst_n,
  input  sfr_cfg_t        [NUM_HEADS-1:0]                          ctrl_cfg_next,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the enables and weights of the supervisor set are read here
  input  sfr_sup_cfg_t                                             ctrl_sup,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic            [NUM_HEADS-1:0]                          ctrl_head_run,
  input  logic            [NUM_HEADS-1:0]                          ctrl_sched_member,
  input  logic            [NUM_HEADS-1:0]                          ctrl_sched_abort,
  output sfr_cfg_t        [NUM_HEADS-1:0][NUM_SLOTS-1:0]           sched_snap,
  output logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  output logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0][FRAME_W-1:0] sched_slot_frame,
  output sfr_slot_state_e [NUM_HEADS-1:0][NUM_SLOTS-1:0]           sched_slot_state,
  output logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           sched_slot_sat,
  output logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           sched_slot_late,
  output logic            [NUM_HEADS-1:0]                          sched_head_purge,
  output logic            [NUM_HEADS-1:0]                          sched_ctrl_drained,
  output sfr_sched_stat_t [NUM_HEADS-1:0]                          sched_ctrl_stat,
  output sfr_head_evt_t   [NUM_HEADS-1:0]                          sched_ctrl_evt,
  output logic            [NUM_HEADS-1:0]                          sched_ingest_slot_free,
  output logic            [NUM_HEADS-1:0]                          sched_ingest_slot,
  input  logic            [NUM_HEADS-1:0]                          ingest_sched_frame_start,
  input  logic            [NUM_HEADS-1:0]                          ingest_sched_frame_accept,
  input  logic            [NUM_HEADS-1:0]                          ingest_sched_frame_end,
  input  logic            [NUM_HEADS-1:0]                          ingest_sched_frame_drop,
  input  logic            [NUM_HEADS-1:0]                          ingest_sched_cc_ready,
  input  logic            [1:0]                                    ingest_sched_pipe_ready,
  input  logic            [NUM_HEADS-1:0]                          ingest_sched_input_done,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           ingest_sched_busy,
  output logic                                                     sched_range_valid,
  output sfr_range_dispatch_t                                      sched_range_dispatch,
  input  logic            [1:0]                                    range_sched_done_valid,
  input  logic            [1:0][HEAD_W-1:0]                        range_sched_done_head,
  input  logic            [1:0]                                    range_sat_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  // Saturation reports are taken by tag only, the stage mask goes to the registers
  input  sfr_sat_evt_t    [1:0]                                    range_sat,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           range_sched_busy,
  input  logic            [NUM_HEADS-1:0]                          cube_sched_room,
  input  logic                                                     cube_sched_written_valid,
  input  sfr_tag_t                                                 cube_sched_written,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           cube_sched_busy,
  output logic                                                     sched_doppler_valid,
  output sfr_doppler_job_t                                         sched_doppler_job,
  input  logic                                                     doppler_sched_ready,
  input  logic                                                     doppler_sched_fence_valid,
  input  sfr_doppler_job_t                                         doppler_sched_fence,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           doppler_sched_busy,
  input  logic                                                     doppler_sched_hold_valid,
  input  sfr_doppler_hold_t                                        doppler_sched_hold,
  input  logic                                                     doppler_sat_valid,
  input  sfr_sat_evt_t                                             doppler_sat,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic            [NUM_HEADS-1:0]                          detect_sched_line_room,
  input  logic            [NUM_HEADS-1:0]                          detect_sched_cell_valid,
  input  sfr_cell_t       [NUM_HEADS-1:0]                          detect_sched_cell,
  output logic                                                     sched_detect_pop_valid,
  output logic            [HEAD_W-1:0]                             sched_detect_pop_head,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           detect_sched_busy,
  input  logic                                                     angle_sched_ready,
  input  logic                                                     angle_sched_frame_done_valid,
  input  sfr_tag_t                                                 angle_sched_frame_done,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           angle_sched_busy,
  input  logic                                                     angle_sched_hold_valid,
  input  sfr_angle_hold_t                                          angle_sched_hold,
  input  logic                                                     angle_sat_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  // Saturation reports are taken by tag only
  input  sfr_sat_evt_t                                             angle_sat,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic            [NUM_HEADS-1:0]                          output_sched_room,
  input  logic                                                     output_sched_summary_valid,
  input  sfr_tag_t                                                 output_sched_summary,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           output_sched_busy,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           fabric_sched_busy
);

  localparam int ANGLE_BASE = 200;
  localparam int ANGLE_CHARGE_MIN = 32;
  localparam int GRACE = 1024;
  localparam int CHARGE_W = HOLD_W + 1;
  localparam int INDEX_W = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1;
  localparam int BYTES_W = 18;
  localparam int DEBT_W = 24;
  localparam int DOPPLER_ESTIMATES = 5;
  localparam int ANGLE_ESTIMATES = 32;

  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]  slot_busy;
  logic            [NUM_HEADS-1:0]                 head_enable;
  logic            [NUM_HEADS-1:0]                 head_purge;
  logic            [NUM_HEADS-1:0]                 head_drained;
  logic            [NUM_HEADS-1:0]                 evt_deadline_miss;
  logic            [NUM_HEADS-1:0]                 evt_drain_timeout;

  // Per-head report filters
  logic            [NUM_HEADS-1:0]                 written_valid;
  logic            [NUM_HEADS-1:0]                 fence_valid;
  logic            [NUM_HEADS-1:0]                 done_valid;
  logic            [NUM_HEADS-1:0]                 summary_valid;
  logic            [NUM_HEADS-1:0][3:0]            sat_valid;
  sfr_tag_t        [3:0]                           sat_tag;

  // Candidates
  logic            [NUM_HEADS-1:0]                 range_tag_valid;
  sfr_tag_t        [NUM_HEADS-1:0]                 range_tag;
  logic            [NUM_HEADS-1:0][15:0]           range_cost;
  logic            [NUM_HEADS-1:0]                 range_sent;
  logic            [15:0]                          range_sent_cost;
  logic            [NUM_HEADS-1:0]                 doppler_cand_valid;
  sfr_doppler_job_t [NUM_HEADS-1:0]                doppler_cand;
  logic            [NUM_HEADS-1:0][15:0]           doppler_cost;
  logic            [NUM_HEADS-1:0][BYTES_W-1:0]    doppler_bytes;
  logic            [NUM_HEADS-1:0]                 doppler_ready;
  logic            [NUM_HEADS-1:0]                 doppler_sent;
  logic                                            doppler_decide;
  logic            [INDEX_W-1:0]                   doppler_decide_head;
  logic                                            doppler_grant_q;
  logic            [HEAD_W-1:0]                    doppler_head_q;
  logic            [15:0]                          doppler_sent_cost;
  logic            [NUM_HEADS-1:0]                 angle_cell_ok;
  logic            [NUM_HEADS-1:0]                 angle_ready;
  logic            [NUM_HEADS-1:0][15:0]           angle_cost;
  logic            [NUM_HEADS-1:0][BYTES_W-1:0]    angle_bytes;
  logic            [NUM_HEADS-1:0]                 angle_stale;
  logic            [NUM_HEADS-1:0]                 angle_hold_here;
  logic            [NUM_HEADS-1:0]                 angle_sent;
  /* verilator lint_off UNUSEDSIGNAL */
  // A pop carries no payload, so the decision itself is not captured
  logic                                            angle_decide;
  logic            [INDEX_W-1:0]                   angle_decide_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                            angle_grant_q;
  logic            [HEAD_W-1:0]                    angle_head_q;
  logic            [15:0]                          angle_sent_cost;

  // Job buckets
  logic            [NUM_HEADS-1:0]                 doppler_covered;
  logic            [NUM_HEADS-1:0]                 angle_covered;

  // Hold reports, registered, and the estimates they settle
  logic                                            dop_hold_q;
  sfr_doppler_hold_t                               dop_hold_data_q;
  logic                                            ang_hold_q;
  sfr_angle_hold_t                                 ang_hold_data_q;
  sfr_sched_charge_t                               dop_charge;
  sfr_sched_charge_t                               ang_charge;
  sfr_sched_charge_t                               dop_charge_in;
  sfr_sched_charge_t                               ang_charge_in;
  logic            [CHARGE_W-1:0]                  doppler_decide_charge;
  logic            [CHARGE_W-1:0]                  angle_decide_charge;
  logic            [HOLD_W-1:0]                    ang_time;
  logic                                            angle_count_ready;
  logic                                            dop_estimate_valid;
  logic                                            ang_estimate_valid;
  logic                                            dop_estimate_room;
  logic                                            ang_estimate_room;
  logic            [$clog2(DOPPLER_ESTIMATES+1)-1:0] dop_estimate_count;
  logic            [$clog2(ANGLE_ESTIMATES+1)-1:0] ang_estimate_count;
  logic signed     [DEBT_W-1:0]                    dop_settle;
  logic signed     [DEBT_W-1:0]                    ang_settle;
  /* verilator lint_off UNUSEDSIGNAL */
  // The debts are read by the bound checker
  logic signed     [NUM_HEADS-1:0][DEBT_W-1:0]     doppler_debt;
  logic signed     [NUM_HEADS-1:0][DEBT_W-1:0]     angle_debt;
  /* verilator lint_on UNUSEDSIGNAL */
  assign sat_tag[0]    = range_sat[0].tag;
  assign sat_tag[1]    = range_sat[1].tag;
  assign sat_tag[2]    = doppler_sat.tag;
  assign sat_tag[3]    = angle_sat.tag;

  // Combine busy vectors and filter reports per head
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        slot_busy[h][s] = ingest_sched_busy[h][s] | range_sched_busy[h][s]
                        | cube_sched_busy[h][s] | doppler_sched_busy[h][s]
                        | detect_sched_busy[h][s] | angle_sched_busy[h][s]
                        | output_sched_busy[h][s] | fabric_sched_busy[h][s];
      end
      head_enable[h]   = ctrl_sup.head_enable[h] && ctrl_head_run[h] && !head_purge[h];
      written_valid[h] = cube_sched_written_valid && (cube_sched_written.head == HEAD_W'(h));
      fence_valid[h]   = doppler_sched_fence_valid
                      && (doppler_sched_fence.tag.head == HEAD_W'(h));
      done_valid[h]    = angle_sched_frame_done_valid
                      && (angle_sched_frame_done.head == HEAD_W'(h));
      summary_valid[h] = output_sched_summary_valid
                      && (output_sched_summary.head == HEAD_W'(h));
      sat_valid[h][0]  = range_sat_valid[0] && (range_sat[0].tag.head == HEAD_W'(h));
      sat_valid[h][1]  = range_sat_valid[1] && (range_sat[1].tag.head == HEAD_W'(h));
      sat_valid[h][2]  = doppler_sat_valid && (doppler_sat.tag.head == HEAD_W'(h));
      sat_valid[h][3]  = angle_sat_valid && (angle_sat.tag.head == HEAD_W'(h));
      angle_hold_here[h] = angle_sched_hold_valid && (angle_sched_hold.head == HEAD_W'(h));
    end
  end

  // Head contexts
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head
    sfr_sched_head #(
      .HEAD      (HEAD_W'(h)),
      .TILE_SIZE (TILE_SIZE)
    ) u_head (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctrl_cfg_next        (ctrl_cfg_next[h]),
      .ctrl_head_run        (ctrl_head_run[h]),
      .ctrl_abort           (ctrl_sched_abort[h]),
      .ingest_frame_start   (ingest_sched_frame_start[h]),
      .ingest_frame_accept  (ingest_sched_frame_accept[h]),
      .ingest_frame_end     (ingest_sched_frame_end[h]),
      .ingest_frame_drop    (ingest_sched_frame_drop[h]),
      .cube_written_valid   (written_valid[h]),
      .cube_written         (cube_sched_written),
      .doppler_fence_valid  (fence_valid[h]),
      .doppler_fence        (doppler_sched_fence),
      .angle_hold_valid     (angle_hold_here[h]),
      .angle_hold           (angle_sched_hold),
      .angle_done_valid     (done_valid[h]),
      .angle_done           (angle_sched_frame_done),
      .output_summary_valid (summary_valid[h]),
      .output_summary       (output_sched_summary),
      .sat_valid            (sat_valid[h]),
      .sat_tag              (sat_tag),
      .slot_busy            (slot_busy[h]),
      .range_sent           (range_sent[h]),
      .doppler_sent         (doppler_sent[h]),
      .doppler_sent_slot    (sched_doppler_job.tag.slot),
      .slot_snap            (sched_snap[h]),
      .slot_epoch           (sched_slot_epoch[h]),
      .slot_frame           (sched_slot_frame[h]),
      .slot_state           (sched_slot_state[h]),
      .slot_sat             (sched_slot_sat[h]),
      .slot_late            (sched_slot_late[h]),
      .head_purge           (head_purge[h]),
      .head_drained         (head_drained[h]),
      .evt_deadline_miss    (evt_deadline_miss[h]),
      .evt_drain_timeout    (evt_drain_timeout[h]),
      .ingest_slot_free     (sched_ingest_slot_free[h]),
      .ingest_slot          (sched_ingest_slot[h]),
      .range_tag_valid      (range_tag_valid[h]),
      .range_tag            (range_tag[h]),
      .range_cost           (range_cost[h]),
      .doppler_valid        (doppler_cand_valid[h]),
      .doppler_job          (doppler_cand[h]),
      .doppler_cost         (doppler_cost[h]),
      .doppler_bytes        (doppler_bytes[h]),
      .detect_cell          (detect_sched_cell[h]),
      .angle_cell_ok        (angle_cell_ok[h]),
      .angle_stale          (angle_stale[h]),
      .angle_cost           (angle_cost[h]),
      .angle_bytes          (angle_bytes[h])
    );
  end

  assign sched_head_purge   = head_purge;
  assign sched_ctrl_drained = head_drained;

  // Range dispatch
  sfr_sched_range #(
    .NUM_HEADS(NUM_HEADS)
  ) u_range (
    .clk               (clk),
    .rst_n             (rst_n),
    .head_enable       (head_enable),
    .weight            (ctrl_sup.weight_range[NUM_HEADS-1:0]),
    .tag_valid         (range_tag_valid),
    .tag               (range_tag),
    .cost              (range_cost),
    .ingest_cc_ready   (ingest_sched_cc_ready),
    .ingest_pipe_ready (ingest_sched_pipe_ready),
    .ingest_input_done (ingest_sched_input_done),
    .cube_room         (cube_sched_room),
    .head_drained      (head_drained),
    .range_valid_q     (sched_range_valid),
    .range_dispatch_q  (sched_range_dispatch),
    .range_cost_q      (range_sent_cost),
    .head_sent         (range_sent)
  );

  // Doppler dispatch
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      doppler_ready[h] = doppler_cand_valid[h] && detect_sched_line_room[h] && doppler_covered[h];
    end
  end

  sfr_sched_dwrr #(
    .NUM_HEADS (NUM_HEADS),
    .COST_W    (16),
    .DEFICIT_W (24),
    .BASE                   (TILE_SIZE / 4 + 2),
    .RESERVED               (1'b1),
    .SHARED_CHARGE_DISPATCH (1'b1),
    .CHARGE_MIN             (2),
    .GRACE                  (GRACE)
  ) u_doppler_dwrr (
    .clk           (clk),
    .rst_n         (rst_n),
    .head_member   (ctrl_sched_member),
    .head_enable   (head_enable),
    .job_ready     (doppler_ready),
    .job_cost      (doppler_cost),
    .weight        (ctrl_sup.weight_doppler[NUM_HEADS-1:0]),
    .engine_ready  (doppler_sched_ready),
    .count_ready   (1'b0),
    .settle_valid  (dop_hold_q),
    .settle_head   (dop_hold_data_q.tag.head),
    .settle_delta  (dop_settle),
    .debt_out      (doppler_debt),
    .decide_grant  (doppler_decide),
    .decide_charge (doppler_decide_charge),
    .decide_head   (doppler_decide_head),
    .grant_valid_q (doppler_grant_q),
    .grant_head_q  (doppler_head_q),
    .grant_cost_q  (doppler_sent_cost)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_doppler_job <= '0;
    end else if (doppler_decide) begin
      sched_doppler_job <= doppler_cand[doppler_decide_head];
    end
  end

  assign sched_doppler_valid = doppler_grant_q;

  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      doppler_sent[h] = doppler_grant_q && (doppler_head_q == HEAD_W'(h));
    end
  end

  // Angle pops
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      angle_ready[h] = detect_sched_cell_valid[h] && angle_cell_ok[h] && output_sched_room[h]
                    && (angle_covered[h] || angle_stale[h]);
    end
  end

  sfr_sched_dwrr #(
    .NUM_HEADS (NUM_HEADS),
    .COST_W    (16),
    .DEFICIT_W (24),
    .BASE       (ANGLE_BASE + 2),
    .RESERVED   (1'b1),
    .CHARGE_MIN (ANGLE_CHARGE_MIN),
    .GRACE      (GRACE),
    .COUNT_FROM_READY (1'b0)
  ) u_angle_dwrr (
    .clk           (clk),
    .rst_n         (rst_n),
    .head_member   (ctrl_sched_member),
    .head_enable   (head_enable),
    .job_ready     (angle_ready),
    .job_cost      (angle_cost),
    .weight        (ctrl_sup.weight_angle[NUM_HEADS-1:0]),
    .engine_ready  (angle_sched_ready),
    .count_ready   (angle_count_ready),
    .settle_valid  (ang_hold_q),
    .settle_head   (ang_hold_data_q.head),
    .settle_delta  (ang_settle),
    .debt_out      (angle_debt),
    .decide_grant  (angle_decide),
    .decide_charge (angle_decide_charge),
    .decide_head   (angle_decide_head),
    .grant_valid_q (angle_grant_q),
    .grant_head_q  (angle_head_q),
    .grant_cost_q  (angle_sent_cost)
  );

  assign sched_detect_pop_valid = angle_grant_q;
  assign sched_detect_pop_head  = angle_head_q;

  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      angle_sent[h] = angle_grant_q && (angle_head_q == HEAD_W'(h));
    end
  end

  // Job buckets, debited in the decision cycle
  sfr_sched_bucket #(
    .NUM_HEADS (NUM_HEADS),
    .COST_W    (BYTES_W)
  ) u_bucket (
    .clk                (clk),
    .rst_n              (rst_n),
    .bucket_enable      (ctrl_sup.job_bucket_enable[NUM_HEADS-1:0]),
    .bucket_rate        (ctrl_sup.job_bucket_rate[NUM_HEADS-1:0]),
    .bucket_depth       (ctrl_sup.job_bucket_depth[NUM_HEADS-1:0]),
    .doppler_bytes      (doppler_bytes),
    .angle_bytes        (angle_bytes),
    .doppler_debit      (doppler_decide),
    .doppler_debit_head (HEAD_W'(doppler_decide_head)),
    .angle_debit        (angle_decide && !angle_stale[angle_decide_head]),
    .angle_debit_head   (HEAD_W'(angle_decide_head)),
    .doppler_covered    (doppler_covered),
    .angle_covered      (angle_covered)
  );

  // Charges and heads of the dispatches, in the order the engines report the jobs
  assign dop_charge_in.head   = HEAD_W'(doppler_decide_head);
  assign dop_charge_in.charge = doppler_decide_charge;
  assign ang_charge_in.head   = HEAD_W'(angle_decide_head);
  assign ang_charge_in.charge = angle_decide_charge;

  sfr_fifo #(
    .T     (sfr_sched_charge_t),
    .DEPTH (DOPPLER_ESTIMATES)
  ) u_dop_estimates (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (doppler_decide),
    .in_ready  (dop_estimate_room),
    .in_data   (dop_charge_in),
    .out_valid (dop_estimate_valid),
    .out_ready (dop_hold_q),
    .out_data  (dop_charge),
    .count     (dop_estimate_count)
  );

  sfr_fifo #(
    .T     (sfr_sched_charge_t),
    .DEPTH (ANGLE_ESTIMATES)
  ) u_ang_estimates (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (angle_decide),
    .in_ready  (ang_estimate_room),
    .in_data   (ang_charge_in),
    .out_valid (ang_estimate_valid),
    .out_ready (ang_hold_q),
    .out_data  (ang_charge),
    .count     (ang_estimate_count)
  );

  // Count an angle turn once the engine has reported every item of the turns before it
  assign angle_count_ready = !ang_estimate_valid || (ang_charge.head == HEAD_W'(angle_decide_head));

  // Register the reports, then settle each against its estimate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dop_hold_q <= 1'b0;
      ang_hold_q <= 1'b0;
    end else begin
      dop_hold_q <= doppler_sched_hold_valid;
      ang_hold_q <= angle_sched_hold_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (doppler_sched_hold_valid) begin
      dop_hold_data_q <= doppler_sched_hold;
    end
    if (angle_sched_hold_valid) begin
      ang_hold_data_q <= angle_sched_hold;
    end
  end

  // Take an angle item's engine time as at least its charge floor
  assign ang_time = (ang_hold_data_q.cycles < HOLD_W'(ANGLE_CHARGE_MIN)) ? HOLD_W'(ANGLE_CHARGE_MIN)
                                                                       : ang_hold_data_q.cycles;

  assign dop_settle = DEBT_W'($signed({1'b0, dop_hold_data_q.cycles})
                              - $signed({1'b0, dop_charge.charge}));
  assign ang_settle = DEBT_W'($signed({1'b0, ang_time}) - $signed({1'b0, ang_charge.charge}));

  // Engine-time counters
  sfr_sched_stats #(
    .NUM_HEADS(NUM_HEADS)
  ) u_stats (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_head_run       (ctrl_head_run),
    .head_enable         (head_enable),
    .range_sent          (range_sent),
    .range_cost          (range_sent_cost),
    .doppler_backlog     (doppler_ready),
    .doppler_decide      (doppler_decide),
    .doppler_decide_head (HEAD_W'(doppler_decide_head)),
    .doppler_hold        (dop_hold_q),
    .doppler_head        (dop_hold_data_q.tag.head),
    .doppler_cycles      (dop_hold_data_q.cycles),
    .angle_backlog       (angle_ready),
    .angle_decide        (angle_decide),
    .angle_decide_head   (HEAD_W'(angle_decide_head)),
    .angle_hold          (ang_hold_q),
    .angle_head          (ang_hold_data_q.head),
    .angle_cycles        (ang_time),
    .sched_ctrl_stat     (sched_ctrl_stat)
  );

  logic unused_ok;
  assign unused_ok = ^{doppler_sent_cost, angle_sent_cost, angle_sent, dop_estimate_valid,
                       dop_charge.head,
                       ang_estimate_valid, dop_estimate_room, ang_estimate_room,
                       ang_hold_data_q.slot, ang_hold_data_q.data, dop_hold_data_q.tag.slot,
                       dop_hold_data_q.tag.epoch, dop_estimate_count, ang_estimate_count,
                       range_sched_done_valid, range_sched_done_head};

  // Events into the register block
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      sched_ctrl_evt[h]               = '0;
      sched_ctrl_evt[h].deadline_miss = evt_deadline_miss[h];
      sched_ctrl_evt[h].drain_done    = head_drained[h];
      sched_ctrl_evt[h].drain_timeout = evt_drain_timeout[h];
    end
  end

endmodule
