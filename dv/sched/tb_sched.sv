// Scheduler testbench

module tb_sched;
  import sfr_pkg::*;

  localparam int NH = NUM_HEADS_MAX;
  localparam int NS = NUM_SLOTS;

  // Test selection: random, shares, quiet_idle, quiet_flood, deadline
  string       test_name;
  int unsigned seed;
  int          cycles_max;
  int          errors;
  int          checks;
  longint      cycle;

  logic clk;
  logic rst_n;

  // DUT ports
  sfr_cfg_t        [NH-1:0]                          ctrl_cfg_next;
  sfr_sup_cfg_t                                      ctrl_sup;
  logic            [NH-1:0]                          ctrl_head_run;
  logic            [NH-1:0]                          ctrl_sched_member;
  logic            [NH-1:0]                          ctrl_sched_abort;
  sfr_cfg_t        [NH-1:0][NS-1:0]                  sched_snap;
  logic            [NH-1:0][NS-1:0][EPOCH_W-1:0]     sched_slot_epoch;
  logic            [NH-1:0][NS-1:0][FRAME_W-1:0]     sched_slot_frame;
  sfr_slot_state_e [NH-1:0][NS-1:0]                  sched_slot_state;
  logic            [NH-1:0][NS-1:0]                  sched_slot_sat;
  logic            [NH-1:0][NS-1:0]                  sched_slot_late;
  logic            [NH-1:0]                          sched_head_purge;
  logic            [NH-1:0]                          sched_ctrl_drained;
  sfr_sched_stat_t [NH-1:0]                          sched_ctrl_stat;
  sfr_head_evt_t   [NH-1:0]                          sched_ctrl_evt;
  logic            [NH-1:0]                          sched_ingest_slot_free;
  logic            [NH-1:0]                          sched_ingest_slot;
  logic            [NH-1:0]                          ingest_sched_frame_start;
  logic            [NH-1:0]                          ingest_sched_frame_accept;
  logic            [NH-1:0]                          ingest_sched_frame_end;
  logic            [NH-1:0]                          ingest_sched_frame_drop;
  logic            [NH-1:0]                          ingest_sched_cc_ready;
  logic            [1:0]                             ingest_sched_pipe_ready;
  logic            [NH-1:0]                          ingest_sched_input_done;
  logic            [NH-1:0][NS-1:0]                  ingest_sched_busy;
  logic                                              sched_range_valid;
  sfr_range_dispatch_t                               sched_range_dispatch;
  logic            [1:0]                             range_sched_done_valid;
  logic            [1:0][HEAD_W-1:0]                 range_sched_done_head;
  logic            [1:0]                             range_sat_valid;
  sfr_sat_evt_t    [1:0]                             range_sat;
  logic            [NH-1:0][NS-1:0]                  range_sched_busy;
  logic            [NH-1:0]                          cube_sched_room;
  logic                                              cube_sched_written_valid;
  sfr_tag_t                                          cube_sched_written;
  logic            [NH-1:0][NS-1:0]                  cube_sched_busy;
  logic                                              sched_doppler_valid;
  sfr_doppler_job_t                                  sched_doppler_job;
  logic                                              doppler_sched_ready;
  logic                                              doppler_sched_fence_valid;
  sfr_doppler_job_t                                  doppler_sched_fence;
  logic            [NH-1:0][NS-1:0]                  doppler_sched_busy;
  logic                                              doppler_sched_hold_valid;
  sfr_doppler_hold_t                                 doppler_sched_hold;
  logic                                              angle_sched_hold_valid;
  sfr_angle_hold_t                                   angle_sched_hold;
  logic                                              doppler_sat_valid;
  sfr_sat_evt_t                                      doppler_sat;
  logic            [NH-1:0]                          detect_sched_line_room;
  logic            [NH-1:0]                          detect_sched_cell_valid;
  sfr_cell_t       [NH-1:0]                          detect_sched_cell;
  logic                                              sched_detect_pop_valid;
  logic            [HEAD_W-1:0]                      sched_detect_pop_head;
  logic            [NH-1:0][NS-1:0]                  detect_sched_busy;
  logic                                              angle_sched_ready;
  logic                                              angle_sched_frame_done_valid;
  sfr_tag_t                                          angle_sched_frame_done;
  logic            [NH-1:0][NS-1:0]                  angle_sched_busy;
  logic                                              angle_sat_valid;
  sfr_sat_evt_t                                      angle_sat;
  logic            [NH-1:0]                          output_sched_room;
  logic                                              output_sched_summary_valid;
  sfr_tag_t                                          output_sched_summary;
  logic            [NH-1:0][NS-1:0]                  output_sched_busy;
  logic            [NH-1:0][NS-1:0]                  fabric_sched_busy;

  sfr_sched #(
    .NUM_HEADS (NH)
  ) u_dut (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .ctrl_cfg_next                (ctrl_cfg_next),
    .ctrl_sup                     (ctrl_sup),
    .ctrl_head_run                (ctrl_head_run),
    .ctrl_sched_member            (ctrl_sched_member),
    .ctrl_sched_abort             (ctrl_sched_abort),
    .sched_snap                   (sched_snap),
    .sched_slot_epoch             (sched_slot_epoch),
    .sched_slot_frame             (sched_slot_frame),
    .sched_slot_state             (sched_slot_state),
    .sched_slot_sat               (sched_slot_sat),
    .sched_slot_late              (sched_slot_late),
    .sched_head_purge             (sched_head_purge),
    .sched_ctrl_drained           (sched_ctrl_drained),
    .sched_ctrl_stat              (sched_ctrl_stat),
    .sched_ctrl_evt               (sched_ctrl_evt),
    .sched_ingest_slot_free       (sched_ingest_slot_free),
    .sched_ingest_slot            (sched_ingest_slot),
    .ingest_sched_frame_start     (ingest_sched_frame_start),
    .ingest_sched_frame_accept    (ingest_sched_frame_accept),
    .ingest_sched_frame_end       (ingest_sched_frame_end),
    .ingest_sched_frame_drop      (ingest_sched_frame_drop),
    .ingest_sched_cc_ready        (ingest_sched_cc_ready),
    .ingest_sched_pipe_ready      (ingest_sched_pipe_ready),
    .ingest_sched_input_done      (ingest_sched_input_done),
    .ingest_sched_busy            (ingest_sched_busy),
    .sched_range_valid            (sched_range_valid),
    .sched_range_dispatch         (sched_range_dispatch),
    .range_sched_done_valid       (range_sched_done_valid),
    .range_sched_done_head        (range_sched_done_head),
    .range_sat_valid              (range_sat_valid),
    .range_sat                    (range_sat),
    .range_sched_busy             (range_sched_busy),
    .cube_sched_room              (cube_sched_room),
    .cube_sched_written_valid     (cube_sched_written_valid),
    .cube_sched_written           (cube_sched_written),
    .cube_sched_busy              (cube_sched_busy),
    .sched_doppler_valid          (sched_doppler_valid),
    .sched_doppler_job            (sched_doppler_job),
    .doppler_sched_ready          (doppler_sched_ready),
    .doppler_sched_fence_valid    (doppler_sched_fence_valid),
    .doppler_sched_fence          (doppler_sched_fence),
    .doppler_sched_busy           (doppler_sched_busy),
    .doppler_sched_hold_valid     (doppler_sched_hold_valid),
    .doppler_sched_hold           (doppler_sched_hold),
    .doppler_sat_valid            (doppler_sat_valid),
    .doppler_sat                  (doppler_sat),
    .detect_sched_line_room       (detect_sched_line_room),
    .detect_sched_cell_valid      (detect_sched_cell_valid),
    .detect_sched_cell            (detect_sched_cell),
    .sched_detect_pop_valid       (sched_detect_pop_valid),
    .sched_detect_pop_head        (sched_detect_pop_head),
    .detect_sched_busy            (detect_sched_busy),
    .angle_sched_ready            (angle_sched_ready),
    .angle_sched_frame_done_valid (angle_sched_frame_done_valid),
    .angle_sched_frame_done       (angle_sched_frame_done),
    .angle_sched_busy             (angle_sched_busy),
    .angle_sched_hold_valid       (angle_sched_hold_valid),
    .angle_sched_hold             (angle_sched_hold),
    .angle_sat_valid              (angle_sat_valid),
    .angle_sat                    (angle_sat),
    .output_sched_room            (output_sched_room),
    .output_sched_summary_valid   (output_sched_summary_valid),
    .output_sched_summary         (output_sched_summary),
    .output_sched_busy            (output_sched_busy),
    .fabric_sched_busy            (fabric_sched_busy)
  );

  // A running head holds its turns, as the control block's every state but IDLE
  assign ctrl_sched_member = ctrl_sup.head_enable[NH-1:0] & ctrl_head_run;

  // Next-cycle values of the unit models, applied right after the clock edge
  logic            [NH-1:0]                          n_ctrl_sched_abort;
  logic            [NH-1:0]                          n_ingest_sched_frame_start;
  logic            [NH-1:0]                          n_ingest_sched_frame_accept;
  logic            [NH-1:0]                          n_ingest_sched_frame_end;
  logic            [NH-1:0]                          n_ingest_sched_frame_drop;
  logic            [NH-1:0]                          n_ingest_sched_cc_ready;
  logic            [1:0]                             n_ingest_sched_pipe_ready;
  logic            [NH-1:0]                          n_ingest_sched_input_done;
  logic            [NH-1:0][NS-1:0]                  n_ingest_sched_busy;
  logic            [1:0]                             n_range_sched_done_valid;
  logic            [1:0][HEAD_W-1:0]                 n_range_sched_done_head;
  logic            [1:0]                             n_range_sat_valid;
  sfr_sat_evt_t    [1:0]                             n_range_sat;
  logic            [NH-1:0][NS-1:0]                  n_range_sched_busy;
  logic            [NH-1:0]                          n_cube_sched_room;
  logic                                              n_cube_sched_written_valid;
  sfr_tag_t                                          n_cube_sched_written;
  logic            [NH-1:0][NS-1:0]                  n_cube_sched_busy;
  logic                                              n_doppler_sched_ready;
  logic                                              n_doppler_sched_fence_valid;
  sfr_doppler_job_t                                  n_doppler_sched_fence;
  logic            [NH-1:0][NS-1:0]                  n_doppler_sched_busy;
  logic                                              n_doppler_sched_hold_valid;
  sfr_doppler_hold_t                                 n_doppler_sched_hold;
  logic                                              n_angle_sched_hold_valid;
  sfr_angle_hold_t                                   n_angle_sched_hold;
  logic                                              n_doppler_sat_valid;
  sfr_sat_evt_t                                      n_doppler_sat;
  logic            [NH-1:0]                          n_detect_sched_line_room;
  logic            [NH-1:0]                          n_detect_sched_cell_valid;
  sfr_cell_t       [NH-1:0]                          n_detect_sched_cell;
  logic            [NH-1:0][NS-1:0]                  n_detect_sched_busy;
  logic                                              n_angle_sched_ready;
  logic                                              n_angle_sched_frame_done_valid;
  sfr_tag_t                                          n_angle_sched_frame_done;
  logic            [NH-1:0][NS-1:0]                  n_angle_sched_busy;
  logic            [NH-1:0]                          n_output_sched_room;
  logic                                              n_output_sched_summary_valid;
  sfr_tag_t                                          n_output_sched_summary;
  logic            [NH-1:0][NS-1:0]                  n_output_sched_busy;
  logic            [NH-1:0][NS-1:0]                  n_fabric_sched_busy;

  task automatic apply_inputs();
    ctrl_sched_abort = n_ctrl_sched_abort;
    ingest_sched_frame_start = n_ingest_sched_frame_start;
    ingest_sched_frame_accept = n_ingest_sched_frame_accept;
    ingest_sched_frame_end = n_ingest_sched_frame_end;
    ingest_sched_frame_drop = n_ingest_sched_frame_drop;
    ingest_sched_cc_ready = n_ingest_sched_cc_ready;
    ingest_sched_pipe_ready = n_ingest_sched_pipe_ready;
    ingest_sched_input_done = n_ingest_sched_input_done;
    ingest_sched_busy = n_ingest_sched_busy;
    range_sched_done_valid = n_range_sched_done_valid;
    range_sched_done_head = n_range_sched_done_head;
    range_sat_valid = n_range_sat_valid;
    range_sat = n_range_sat;
    range_sched_busy = n_range_sched_busy;
    cube_sched_room = n_cube_sched_room;
    cube_sched_written_valid = n_cube_sched_written_valid;
    cube_sched_written = n_cube_sched_written;
    cube_sched_busy = n_cube_sched_busy;
    doppler_sched_ready = n_doppler_sched_ready;
    doppler_sched_fence_valid = n_doppler_sched_fence_valid;
    doppler_sched_fence = n_doppler_sched_fence;
    doppler_sched_busy = n_doppler_sched_busy;
    doppler_sched_hold_valid = n_doppler_sched_hold_valid;
    doppler_sched_hold = n_doppler_sched_hold;
    angle_sched_hold_valid = n_angle_sched_hold_valid;
    angle_sched_hold = n_angle_sched_hold;
    doppler_sat_valid = n_doppler_sat_valid;
    doppler_sat = n_doppler_sat;
    detect_sched_line_room = n_detect_sched_line_room;
    detect_sched_cell_valid = n_detect_sched_cell_valid;
    detect_sched_cell = n_detect_sched_cell;
    detect_sched_busy = n_detect_sched_busy;
    angle_sched_ready = n_angle_sched_ready;
    angle_sched_frame_done_valid = n_angle_sched_frame_done_valid;
    angle_sched_frame_done = n_angle_sched_frame_done;
    angle_sched_busy = n_angle_sched_busy;
    output_sched_room = n_output_sched_room;
    output_sched_summary_valid = n_output_sched_summary_valid;
    output_sched_summary = n_output_sched_summary;
    output_sched_busy = n_output_sched_busy;
    fabric_sched_busy = n_fabric_sched_busy;
  endtask

  // ---------------------------------------------------------------------------
  // Test knobs, set per test in the initial block
  int          frame_gap_max [NH];   // idle cycles between frames of a head
  int          frame_prob    [NH];   // percent chance per cycle that a frame may start
  int          drop_permille;        // chance per cycle (x 1/100000) that an open frame is dropped
  int          abort_permille;       // chance per cycle (x 1/100000) of a head abort
  bit          fast_range;           // ingest and range take one cycle per job
  bit          gap_from_start;       // frame gaps count from the frame start, not its end
  bit          exact_engines;        // engines take exactly the job cost
  int          cells_per_tile;       // detections per tile (upper bound when random)
  int          room_permille;        // chance of a room flag being low
  int          deadline_cfg  [NH];
  int          geom_range    [NH];
  int          geom_chirp    [NH];
  int          geom_rx       [NH];
  int          slow_factor   [NH];   // a head's Doppler tiles take this many times their estimate

  // Reference geometry, computed here from the interface specification
  function automatic int tile_log2_of(int range_log2, int chirp_log2, int num_rx);
    int rxl;
    int limit;
    rxl   = (num_rx <= 1) ? 0 : (num_rx <= 2) ? 1 : (num_rx <= 4) ? 2 : (num_rx <= 8) ? 3 : 4;
    limit = 14 - chirp_log2 - rxl;
    return (limit > range_log2) ? range_log2 : limit;
  endfunction

  // ---------------------------------------------------------------------------
  // Frame bookkeeping of the testbench, one entry per (head, slot) frame instance
  typedef struct {
    bit  live;
    bit  aborted;
    int  epoch;
    int  frame_no;
    int  cc_total;
    int  cc_done;
    int  tiles;
    int  tile_log2;
    int  tile_cost;
    int  next_tile;
    int  fenced;
    bit  written;
    bit  marker_sent;
    longint end_cycle;
    longint summary_cycle;
    int  deadline;
    bit  late_seen;
    int  miss_pulses;
    longint written_cycle;
    bit  frame_checked;
    bit  sat_sent;
    int  late_check_in;
    bit  late_expected;
  } frame_t;

  frame_t fr [NH][NS];

  // Ingest model
  typedef struct {
    int  slot;
    int  epoch;
  } cc_t;

  cc_t    cc_q        [NH][$];
  bit     ing_open    [NH];
  int     ing_slot    [NH];
  int     ing_epoch   [NH];
  int     ing_made    [NH];
  int     ing_total   [NH];
  int     ing_timer   [NH];
  int     ing_gap     [NH];
  int     frame_count [NH];
  bit     run_started [NH];

  // Range pipes: input in progress, then output after a latency
  int     pipe_input_left [2];
  int     pipe_input_head [2];
  int     pipe_input_slot [2];
  int     pipe_input_epoch[2];
  typedef struct {
    int     head;
    int     slot;
    int     epoch;
    longint out_cycle;
  } range_job_t;
  range_job_t pipe_jobs [2][$];
  bit     head_locked    [NH];

  // Cube writer model
  int     cube_count  [NH][NS];
  int     cube_epoch  [NH][NS];
  longint written_at  [NH][NS];
  bit     written_pend[NH][NS];

  // Doppler engine model
  bit     dop_busy;
  int     dop_left;
  int     dop_hold;
  sfr_doppler_job_t dop_job;
  int     tail_left  [NH][NS];

  // Detection model
  sfr_cell_t det_q [NH][$];
  bit     line_room [NH];

  // Angle engine model
  bit     ang_busy;
  int     ang_left;
  int     ang_hold;
  bit     ang_data;
  sfr_cell_t ang_item;
  int     summary_left [NH][NS];
  int     summary_epoch[NH][NS];
  bit     out_room [NH];

  // Measurements
  longint hold_sum_doppler [NH];
  longint hold_sum_angle   [NH];
  bit     hold_rep_doppler [NH];
  bit     hold_rep_angle   [NH];
  int     hold_cyc_doppler;
  int     hold_cyc_angle;
  longint hold_dop_d1      [NH];
  longint hold_dop_d2      [NH];
  longint hold_ang_d1      [NH];
  longint hold_ang_d2      [NH];
  int     counter_checks;

  // Backlog-gated counters against the testbench's own backlog, as a range: a whole
  // round whose ends lie within BACKLOG_MARGIN cycles of a backlog change may fall either way
  localparam int BACKLOG_MARGIN = 2;
  typedef struct {
    longint gate;
    longint counted;
    int     head;
    longint value;
    bit     angle;
  } gated_report_t;
  gated_report_t gated_q[$];
  longint dop_gate_q[$];
  longint ang_gate_q[$];
  bit     dop_all_hist[];
  bit     ang_all_hist[];
  longint dop_gated_low  [NH];
  longint dop_gated_high [NH];
  longint ang_gated_low  [NH];
  longint ang_gated_high [NH];
  longint frame_latency_sum;
  int     frame_latency_n;
  longint doppler_work   [NH];
  longint angle_work     [NH];
  longint doppler_window;
  longint angle_window;
  int     tiles_pending  [NH];
  longint quiet_latency_sum;
  int     quiet_latency_n;
  longint quiet_latency_max;
  int     frames_done;
  int     frames_aborted;
  int     aborts;
  int     drains;
  int     tiles_total;
  int     cells_total;
  int     lates;
  int     empty_dispatches;
  bit     empty_done [NH];

  // Registered copies of the flags the scheduler decided on
  logic   [NH-1:0] line_room_q;
  logic   [NH-1:0] out_room_q;
  logic   [NH-1:0] cube_room_q;
  logic            dop_ready_q;
  logic            ang_ready_q;
  logic   [1:0]    pipe_ready_q;
  logic   [NH-1:0] cc_ready_q;
  logic   [NH-1:0] locked_q;
  logic   [NH-1:0] cell_valid_q;
  bit              cell_fenced_q [NH];
  sfr_slot_state_e state_q [NH][NS];
  logic   [EPOCH_W-1:0] epoch_q [NH][NS];
  logic   [NH-1:0][NS-1:0] busy_q;
  logic   [NH-1:0] abort_q;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      fail(what);
    end
  endtask

  // One xorshift stream per head, so a head's stimulus never depends on another head's traffic
  int unsigned head_seed [NH];

  function automatic int rnd(int h, int lo, int hi);
    int unsigned x;
    x = head_seed[h];
    x = x ^ (x << 13);
    x = x ^ (x >> 17);
    x = x ^ (x << 5);
    head_seed[h] = x;
    return lo + int'(x % unsigned'(hi - lo + 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Settings for the next frame of each head
  task automatic set_cfg(int h);
    sfr_cfg_t c;
    c            = '0;
    c.range_log2 = 4'(geom_range[h]);
    c.chirp_log2 = 4'(geom_chirp[h]);
    c.num_rx     = 5'(geom_rx[h]);
    c.deadline   = 32'(deadline_cfg[h]);
    c.cube_base[0] = 40'(h * 2 + 0) << 24;
    c.cube_base[1] = 40'(h * 2 + 1) << 24;
    ctrl_cfg_next[h] = c;
  endtask

  // ---------------------------------------------------------------------------
  // Models, advanced once per cycle after the DUT outputs of the cycle are seen
  task automatic step_models();
    logic [NH-1:0]      start_n;
    logic [NH-1:0]      accept_n;
    logic [NH-1:0]      end_n;
    logic [NH-1:0]      drop_n;
    logic [NH-1:0]      done_n;
    logic [NH-1:0]      abort_n;
    logic [1:0]         rdone_n;
    logic [1:0][HEAD_W-1:0] rdone_head_n;
    logic               written_v_n;
    sfr_tag_t           written_n;
    logic               fence_v_n;
    sfr_doppler_job_t   fence_n;
    logic               fdone_v_n;
    sfr_tag_t           fdone_n;
    logic               summ_v_n;
    sfr_tag_t           summ_n;
    logic               dsat_v_n;
    sfr_sat_evt_t       dsat_n;

    // Backlog gate: a job is gated in its decision cycle, the cycle before its dispatch, and a
    // report on the input in cycle t is counted from cycle t + 2
    if (doppler_sched_hold_valid) begin
      check(dop_gate_q.size() > 0, "Doppler hold report without a dispatch");
    end
    if (angle_sched_hold_valid) begin
      check(ang_gate_q.size() > 0, "angle hold report without a dispatch");
    end
    if (doppler_sched_hold_valid && dop_gate_q.size() > 0) begin
      gated_q.push_back('{gate: dop_gate_q.pop_front(), counted: cycle + 2,
                          head: int'(doppler_sched_hold.tag.head),
                          value: longint'(doppler_sched_hold.cycles), angle: 1'b0});
    end
    if (angle_sched_hold_valid && ang_gate_q.size() > 0) begin
      gated_q.push_back('{gate: ang_gate_q.pop_front(), counted: cycle + 2,
                          head: int'(angle_sched_hold.head),
                          value: (angle_sched_hold.cycles < 32) ? 32
                                                                : longint'(angle_sched_hold.cycles),
                          angle: 1'b1});
    end
    if (sched_doppler_valid) begin
      dop_gate_q.push_back(cycle - 1);
    end
    if (sched_detect_pop_valid) begin
      ang_gate_q.push_back(cycle - 1);
    end

    // Engine-time counters: a report on the input in cycle t is counted from cycle t + 2
    for (int h = 0; h < NH; h++) begin
      hold_sum_doppler[h] += hold_dop_d2[h];
      hold_sum_angle[h]   += hold_ang_d2[h];
      hold_dop_d2[h] = hold_dop_d1[h];
      hold_ang_d2[h] = hold_ang_d1[h];
      hold_dop_d1[h] = (doppler_sched_hold_valid && (int'(doppler_sched_hold.tag.head) == h))
                     ? longint'(doppler_sched_hold.cycles) : 0;
      // An angle item counts at least its charge floor of 32 cycles
      hold_ang_d1[h] = (angle_sched_hold_valid && (int'(angle_sched_hold.head) == h))
                     ? ((angle_sched_hold.cycles < 32) ? 32 : longint'(angle_sched_hold.cycles)) : 0;
      check(sched_ctrl_stat[h].doppler_time == 32'(hold_sum_doppler[h]),
            $sformatf("head %0d DOPPLER_TIME %0d, testbench measured %0d", h,
                      sched_ctrl_stat[h].doppler_time, hold_sum_doppler[h]));
      check(sched_ctrl_stat[h].angle_time == 32'(hold_sum_angle[h]),
            $sformatf("head %0d ANGLE_TIME %0d, testbench measured %0d", h,
                      sched_ctrl_stat[h].angle_time, hold_sum_angle[h]));
      counter_checks++;
    end
    n_doppler_sched_hold_valid = 1'b0;
    n_angle_sched_hold_valid   = 1'b0;

    start_n = '0; accept_n = '0; end_n = '0; drop_n = '0; done_n = '0; abort_n = '0;
    rdone_n = '0; rdone_head_n = '0;
    written_v_n = 1'b0; written_n = '0;
    fence_v_n = 1'b0; fence_n = '0;
    fdone_v_n = 1'b0; fdone_n = '0;
    summ_v_n = 1'b0; summ_n = '0;
    dsat_v_n = 1'b0; dsat_n = '0;

    // Check the slot sequence and releases against the busy bits seen last cycle
    for (int h = 0; h < NH; h++) begin
      for (int s = 0; s < NS; s++) begin
        if ($test$plusargs("debug") && state_q[h][s] != sched_slot_state[h][s])
          $display("dbg %0d h%0d s%0d %s -> %s busy %b summ %0d", cycle, h, s, state_q[h][s].name(), sched_slot_state[h][s].name(), busy_q[h][s], summary_left[h][s]);
        if (state_q[h][s] != SLOT_FREE && sched_slot_state[h][s] == SLOT_FREE) begin
          check(busy_q[h][s] == 1'b0, $sformatf("head %0d slot %0d freed while busy (was %s)", h, s, state_q[h][s].name()));
          if (state_q[h][s] == SLOT_GATHERING) begin
            check(fr[h][s].live && !fr[h][s].aborted && fr[h][s].marker_sent,
                  $sformatf("head %0d slot %0d finished without its marker", h, s));
            check(fr[h][s].next_tile == fr[h][s].tiles && fr[h][s].fenced == fr[h][s].tiles,
                  $sformatf("head %0d slot %0d finished with %0d of %0d tiles sent", h, s,
                            fr[h][s].next_tile, fr[h][s].tiles));
            check(sched_slot_sat[h][s] == fr[h][s].sat_sent,
                  $sformatf("head %0d slot %0d saturation flag %0d, %0d expected", h, s,
                            sched_slot_sat[h][s], fr[h][s].sat_sent));
            frames_done++;
          end else begin
            frames_aborted++;
          end
          fr[h][s].live = 1'b0;
        end
        if (state_q[h][s] != SLOT_ABORTING && sched_slot_state[h][s] == SLOT_ABORTING) begin
          check(sched_slot_epoch[h][s] == epoch_q[h][s] + 1'b1,
                $sformatf("head %0d slot %0d epoch did not advance on abort", h, s));
          fr[h][s].aborted = 1'b1;
        end
        if (abort_q[h] && state_q[h][s] != SLOT_FREE) begin
          check(sched_slot_state[h][s] == SLOT_ABORTING,
                $sformatf("head %0d slot %0d not aborting after head abort", h, s));
        end
      end
      if (sched_head_purge[h]) begin
        check(!sched_ingest_slot_free[h], $sformatf("head %0d shows a free slot in purge", h));
      end
      if (sched_ctrl_drained[h]) begin
        drains++;
        check(sched_slot_state[h][0] == SLOT_FREE && sched_slot_state[h][1] == SLOT_FREE,
              $sformatf("head %0d drained with a slot in use", h));
      end
      if (sched_ctrl_evt[h].deadline_miss) begin
        lates++;
      end
    end

    // Dispatch spacing
    // (consecutive dispatches are also covered by the bound checker)

    // Range pipes
    for (int h = 0; h < NH; h++) begin
      if (empty_done[h]) begin
        empty_done[h] = 1'b0;
        done_n[h] = 1'b1;
        head_locked[h] = 1'b0;
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (pipe_input_left[p] > 0) begin
        pipe_input_left[p]--;
        if (pipe_input_left[p] == 0) begin
          range_job_t j;
          done_n[pipe_input_head[p]] = 1'b1;
          head_locked[pipe_input_head[p]] = 1'b0;
          j.head = pipe_input_head[p];
          j.slot = pipe_input_slot[p];
          j.epoch = pipe_input_epoch[p];
          j.out_cycle = cycle + (fast_range ? 2 : rnd(j.head, 20, 60));
          pipe_jobs[p].push_back(j);
        end
      end
      if (pipe_jobs[p].size() > 0 && pipe_jobs[p][0].out_cycle <= cycle) begin
        range_job_t j;
        j = pipe_jobs[p].pop_front();
        rdone_n[p] = 1'b1;
        rdone_head_n[p] = HEAD_W'(j.head);
        // Cube writer counts only current-epoch chirps and restarts on a new epoch
        if (int'(sched_slot_epoch[j.head][j.slot]) == j.epoch) begin
          if (cube_epoch[j.head][j.slot] != j.epoch) begin
            cube_epoch[j.head][j.slot] = j.epoch;
            cube_count[j.head][j.slot] = 0;
          end
          cube_count[j.head][j.slot]++;
          if (cube_count[j.head][j.slot] == fr[j.head][j.slot].cc_total) begin
            cube_count[j.head][j.slot] = 0;
            written_pend[j.head][j.slot] = 1'b1;
            written_at[j.head][j.slot] = cycle + rnd(j.head, 2, 30);
          end
        end
        if (rnd(j.head, 0, 99) < 2) begin
          if (int'(sched_slot_epoch[j.head][j.slot]) == j.epoch && fr[j.head][j.slot].live) begin
            fr[j.head][j.slot].sat_sent = 1'b1;
          end
          n_range_sat_valid[p] = 1'b1;
          n_range_sat[p].tag.head = HEAD_W'(j.head);
          n_range_sat[p].tag.slot = 1'(j.slot);
          n_range_sat[p].tag.epoch = EPOCH_W'(j.epoch);
        end
      end
    end

    // Range dispatch: admission, pipe and tag
    if (sched_range_valid) begin
      int h;
      int p;
      h = int'(sched_range_dispatch.tag.head);
      p = int'(sched_range_dispatch.pipe);
      check(cc_ready_q[h] && cube_room_q[h] && pipe_ready_q[p] && !locked_q[h],
            $sformatf("range dispatch of head %0d without admission", h));
      check(p == (pipe_ready_q[0] ? 0 : 1),
            $sformatf("range dispatch of head %0d to pipe %0d while pipe 0 was ready", h, p));
      if (cc_q[h].size() > 0) begin
        check(cc_q[h][0].slot == int'(sched_range_dispatch.tag.slot)
              && cc_q[h][0].epoch == int'(sched_range_dispatch.tag.epoch),
              $sformatf("range tag of head %0d is slot %0d epoch %0d, chirp is slot %0d epoch %0d",
                        h, sched_range_dispatch.tag.slot, sched_range_dispatch.tag.epoch,
                        cc_q[h][0].slot, cc_q[h][0].epoch));
        pipe_input_left[p]  = fast_range ? 1 : (1 << geom_range[h]) / 4;
        pipe_input_head[p]  = h;
        pipe_input_slot[p]  = cc_q[h][0].slot;
        pipe_input_epoch[p] = cc_q[h][0].epoch;
        head_locked[h]      = 1'b1;
        void'(cc_q[h].pop_front());
      end else begin
        // Ingest answers a dispatch that finds its buffer emptied by a drop at once
        empty_dispatches++;
        empty_done[h] = 1'b1;
      end
    end

    // Cube write responses complete
    for (int h = 0; h < NH; h++) begin
      for (int s = 0; s < NS; s++) begin
        if (written_pend[h][s] && written_at[h][s] <= cycle && !written_v_n) begin
          written_pend[h][s] = 1'b0;
          if (int'(sched_slot_epoch[h][s]) == cube_epoch[h][s]) begin
            written_v_n = 1'b1;
            written_n.head = HEAD_W'(h);
            written_n.slot = 1'(s);
            written_n.epoch = EPOCH_W'(cube_epoch[h][s]);
            fr[h][s].written = 1'b1;
            fr[h][s].written_cycle = cycle;
            tiles_pending[h] += fr[h][s].tiles;
          end
        end
      end
    end

    // Doppler dispatch: admission and tile order
    if (sched_doppler_valid) begin
      int h;
      int s;
      h = int'(sched_doppler_job.tag.head);
      s = int'(sched_doppler_job.tag.slot);
      check(dop_ready_q && !dop_busy && line_room_q[h],
            $sformatf("doppler dispatch of head %0d without admission", h));
      check(fr[h][s].live && !fr[h][s].aborted && fr[h][s].written,
            $sformatf("doppler dispatch of head %0d slot %0d that is not written", h, s));
      check(int'(sched_doppler_job.tile) == fr[h][s].next_tile,
            $sformatf("head %0d slot %0d tile %0d dispatched, %0d expected", h, s,
                      sched_doppler_job.tile, fr[h][s].next_tile));
      check(fr[h][s].next_tile < fr[h][s].tiles,
            $sformatf("head %0d slot %0d tile beyond the frame", h, s));
      if (h == 0 && fr[h][s].next_tile == 0 && test_name.substr(0, 4) == "quiet") begin
        longint lat;
        lat = cycle - fr[h][s].written_cycle;
        quiet_latency_sum += lat;
        quiet_latency_n++;
        if (lat > quiet_latency_max) begin
          quiet_latency_max = lat;
        end
      end
      fr[h][s].next_tile++;
      tiles_pending[h]--;
      tiles_total++;
      dop_busy = 1'b1;
      dop_job  = sched_doppler_job;
      dop_left = exact_engines ? fr[h][s].tile_cost * slow_factor[h] : rnd(h, 4, 40);
      dop_hold = dop_left;
    end

    // Doppler engine work and fence
    if (dop_busy && !sched_doppler_valid) begin
      int h;
      int s;
      h = int'(dop_job.tag.head);
      s = int'(dop_job.tag.slot);
      if (doppler_window_open()) begin
        doppler_work[h]++;
        doppler_window++;
      end
      dop_left--;
      if (dop_left <= 0) begin
        dop_busy = 1'b0;

        // Report the cycles the engine worked on the tile, as the engine does after retiring it
        n_doppler_sched_hold_valid  = 1'b1;
        n_doppler_sched_hold.tag    = dop_job.tag;
        n_doppler_sched_hold.cycles = HOLD_W'(dop_hold);
        hold_rep_doppler[h] = 1'b1;
        hold_cyc_doppler    = dop_hold;
        tail_left[h][s] = rnd(h, 0, 6);
        if (int'(sched_slot_epoch[h][s]) == int'(dop_job.tag.epoch)
            && sched_slot_state[h][s] == SLOT_TRANSFORMING) begin
          int ncell;
          fence_v_n = 1'b1;
          fence_n = dop_job;
          fr[h][s].fenced++;
          if ((fr[h][s].fenced == fr[h][s].tiles) && (h != 0) && (test_name.substr(0, 6) == "overrun")) begin
            frame_latency_sum += cycle - fr[h][s].written_cycle;
            frame_latency_n++;
          end
          ncell = (cells_per_tile < 0) ? rnd(h, 0, 2) : cells_per_tile;
          for (int k = 0; k < ncell; k++) begin
            sfr_cell_t c;
            c = '0;
            c.tag = dop_job.tag;
            c.range_bin = RANGE_BIN_W'((int'(dop_job.tile) << fr[h][s].tile_log2)
                          + rnd(h, 0, (1 << fr[h][s].tile_log2) - 1));
            det_q[h].push_back(c);
            cells_total++;
          end
          if (int'(dop_job.tile) == fr[h][s].tiles - 1) begin
            sfr_cell_t m;
            m = '0;
            m.tag = dop_job.tag;
            m.frame_end = 1'b1;
            det_q[h].push_back(m);
          end
          if (rnd(h, 0, 99) < 3) begin
            dsat_v_n = 1'b1;
            dsat_n.tag = dop_job.tag;
            fr[h][s].sat_sent = 1'b1;
          end
        end
      end
    end

    // Angle pop: admission and fence rule
    if (sched_detect_pop_valid) begin
      int h;
      h = int'(sched_detect_pop_head);
      check(cell_valid_q[h] && out_room_q[h] && ang_ready_q && !ang_busy,
            $sformatf("angle pop of head %0d without admission", h));
      check(cell_fenced_q[h], $sformatf("angle pop of head %0d from an unfenced tile", h));
      if (det_q[h].size() > 0) begin
        ang_item = det_q[h].pop_front();
        ang_busy = 1'b1;
        ang_left = exact_engines ? (ang_item.frame_end ? 16 : 200) : rnd(h, 2, 12);
        ang_hold = ang_left;
        ang_data = !ang_item.frame_end
                && (int'(sched_slot_epoch[h][int'(ang_item.tag.slot)]) == int'(ang_item.tag.epoch));
      end else begin
        fail($sformatf("angle pop of head %0d from an empty queue", h));
      end
    end else if (ang_busy) begin
      int h;
      int s;
      h = int'(ang_item.tag.head);
      s = int'(ang_item.tag.slot);
      if (angle_window_open()) begin
        angle_work[h]++;
        angle_window++;
      end
      ang_left--;
      if (ang_left <= 0) begin
        ang_busy = 1'b0;
        n_angle_sched_hold_valid  = 1'b1;
        n_angle_sched_hold.head   = ang_item.tag.head;
        n_angle_sched_hold.slot   = ang_item.tag.slot;
        n_angle_sched_hold.data   = ang_data;
        n_angle_sched_hold.cycles = HOLD_W'(ang_hold);
        hold_rep_angle[h] = 1'b1;
        hold_cyc_angle    = ang_hold;
        if (ang_item.frame_end) begin
          fdone_v_n = 1'b1;
          fdone_n = ang_item.tag;
          if (int'(sched_slot_epoch[h][s]) == int'(ang_item.tag.epoch)) begin
            fr[h][s].marker_sent = 1'b1;
            summary_left[h][s] = rnd(h, 1, 40) + ((deadline_cfg[h] > 0) ? rnd(h, 0, 60) : 0);
            summary_epoch[h][s] = int'(ang_item.tag.epoch);
          end
        end
      end
    end

    // Point output summaries
    for (int h = 0; h < NH; h++) begin
      for (int s = 0; s < NS; s++) begin
        if (summary_left[h][s] > 0) begin
          summary_left[h][s]--;
          if (summary_left[h][s] == 0 && !summ_v_n) begin
            summ_v_n = 1'b1;
            summ_n.head = HEAD_W'(h);
            summ_n.slot = 1'(s);
            summ_n.epoch = EPOCH_W'(summary_epoch[h][s]);
            fr[h][s].summary_cycle = cycle;
            if (fr[h][s].live && !fr[h][s].aborted && summary_epoch[h][s] ==
                int'(sched_slot_epoch[h][s])) begin
              fr[h][s].late_expected = (cycle - fr[h][s].end_cycle > longint'(fr[h][s].deadline));
              fr[h][s].late_check_in = 2;
            end
          end else if (summary_left[h][s] == 0) begin
            summary_left[h][s] = 1;
          end
        end
      end
    end

    // Ingest: frame starts, channel-chirps, frame end and drops
    for (int h = 0; h < NH; h++) begin
      int start_draw;
      int drop_draw;
      int abort_draw;
      if (!ctrl_head_run[h]) begin
        continue;
      end

      // Draw every cycle, so a head's stream never depends on its own timing
      start_draw = rnd(h, 0, 99);
      drop_draw  = rnd(h, 0, 99999);
      abort_draw = rnd(h, 0, 99999);
      if (gap_from_start && ing_gap[h] > 0 && ing_open[h]) begin
        ing_gap[h]--;
      end

      if (sched_head_purge[h]) begin
        cc_q[h].delete();
        ing_open[h] = 1'b0;
        det_q[h].delete();
      end
      if (!ing_open[h]) begin
        if (ing_gap[h] > 0) begin
          ing_gap[h]--;
        end else if (start_draw < frame_prob[h]) begin
          start_n[h] = 1'b1;
          frame_count[h]++;
          if (sched_ingest_slot_free[h] && !abort_q[h]) begin
            int s;
            s = int'(sched_ingest_slot[h]);
            accept_n[h] = 1'b1;
            check(!fr[h][s].live, $sformatf("head %0d slot %0d taken while live", h, s));
            fr[h][s] = '{default: 0};
            fr[h][s].live = 1'b1;
            if ($test$plusargs("debug")) $display("dbg %0d accept h%0d s%0d frame %0d", cycle, h, s, frame_count[h] - 1);
            fr[h][s].epoch = int'(sched_slot_epoch[h][s]);
            fr[h][s].frame_no = frame_count[h] - 1;
            fr[h][s].cc_total = geom_rx[h] << geom_chirp[h];
            fr[h][s].tile_log2 = tile_log2_of(geom_range[h], geom_chirp[h], geom_rx[h]);
            fr[h][s].tiles = 1 << (geom_range[h] - fr[h][s].tile_log2);
            fr[h][s].tile_cost = ((1 << (fr[h][s].tile_log2 + geom_chirp[h])) * geom_rx[h]) / 4;
            fr[h][s].deadline = deadline_cfg[h];
            ing_open[h]  = 1'b1;
            ing_slot[h]  = s;
            ing_epoch[h] = fr[h][s].epoch;
            ing_made[h]  = 0;
            ing_total[h] = fr[h][s].cc_total;
            ing_timer[h] = 0;
          end
          ing_gap[h] = rnd(h, 0, frame_gap_max[h]);
        end
      end else begin
        if (ing_timer[h] > 0) begin
          ing_timer[h]--;
        end else if (cc_q[h].size() < 6) begin
          cc_t c;
          c.slot = ing_slot[h];
          c.epoch = ing_epoch[h];
          cc_q[h].push_back(c);
          ing_made[h]++;
          ing_timer[h] = fast_range ? 0 : rnd(h, 8, (1 << geom_range[h]) / 4 + 8);
          if (ing_made[h] == ing_total[h]) begin
            end_n[h] = 1'b1;
            ing_open[h] = 1'b0;
            fr[h][ing_slot[h]].end_cycle = cycle;
            if ($test$plusargs("debug")) $display("dbg %0d end h%0d s%0d frame %0d", cycle, h, ing_slot[h], fr[h][ing_slot[h]].frame_no);
          end
        end
        if (ing_open[h] && (drop_draw < drop_permille)) begin
          drop_n[h] = 1'b1;
          ing_open[h] = 1'b0;
          for (int k = cc_q[h].size() - 1; k >= 0; k--) begin
            if (cc_q[h][k].slot == ing_slot[h] && cc_q[h][k].epoch == ing_epoch[h]) begin
              cc_q[h].delete(k);
            end
          end
        end
      end

      // Head abort at a random point
      if (!sched_head_purge[h] && !abort_q[h]
          && (abort_draw < abort_permille)) begin
        abort_n[h] = 1'b1;
        aborts++;
      end
    end

    // Deadline flag two cycles after the summary, frame number and saturation
    for (int h = 0; h < NH; h++) begin
      for (int s = 0; s < NS; s++) begin
        if (fr[h][s].late_check_in > 0) begin
          fr[h][s].late_check_in--;
          if (fr[h][s].late_check_in == 0 && fr[h][s].live && !fr[h][s].aborted) begin
            check(sched_slot_late[h][s] == fr[h][s].late_expected,
                  $sformatf("head %0d slot %0d frame %0d late flag %0d, end %0d summary %0d, deadline %0d",
                            h, s, fr[h][s].frame_no, sched_slot_late[h][s], fr[h][s].end_cycle,
                            fr[h][s].summary_cycle, fr[h][s].deadline));
          end
        end
        if (fr[h][s].live && !fr[h][s].frame_checked && sched_slot_state[h][s] != SLOT_FREE) begin
          fr[h][s].frame_checked = 1'b1;
          check(int'(sched_slot_frame[h][s]) == (fr[h][s].frame_no % 65536),
                $sformatf("head %0d slot %0d frame number %0d, %0d expected", h, s,
                          sched_slot_frame[h][s], fr[h][s].frame_no));
        end
      end
    end

    // Drive the next cycle's inputs
    n_ingest_sched_frame_start = start_n;
    n_ingest_sched_frame_accept = accept_n;
    n_ingest_sched_frame_end = end_n;
    n_ingest_sched_frame_drop = drop_n;
    n_ingest_sched_input_done = done_n;
    n_ctrl_sched_abort = abort_n;
    n_range_sched_done_valid = rdone_n;
    n_range_sched_done_head = rdone_head_n;
    n_cube_sched_written_valid = written_v_n;
    n_cube_sched_written = written_n;
    n_doppler_sched_fence_valid = fence_v_n;
    n_doppler_sched_fence = fence_n;
    n_angle_sched_frame_done_valid = fdone_v_n;
    n_angle_sched_frame_done = fdone_n;
    n_output_sched_summary_valid = summ_v_n;
    n_output_sched_summary = summ_n;
    n_doppler_sat_valid = dsat_v_n;
    n_doppler_sat = dsat_n;
  endtask

  // Backlog as the testbench sees it: undispatched tiles, queued cells
  function automatic bit doppler_window_open();
    for (int h = 0; h < NH; h++) begin
      if (tiles_pending[h] <= 0 && int'(dop_job.tag.head) != h) begin
        return 1'b0;
      end
    end
    return test_name == "shares";
  endfunction

  function automatic bit angle_window_open();
    for (int h = 0; h < NH; h++) begin
      if (det_q[h].size() == 0 && int'(ang_item.tag.head) != h) begin
        return 1'b0;
      end
    end
    return test_name == "shares";
  endfunction

  // Flags, busy bits and queue heads as registered unit outputs
  task automatic drive_flags();
    for (int h = 0; h < NH; h++) begin
      bit cube_r;
      bit line_r;
      bit out_r;
      cube_r = rnd(h, 0, 999) >= room_permille;
      line_r = rnd(h, 0, 999) >= room_permille;
      out_r  = rnd(h, 0, 999) >= room_permille;
      n_cube_sched_room[h] = cube_r;
      n_detect_sched_line_room[h] = line_r;
      n_output_sched_room[h] = out_r;
      n_ingest_sched_cc_ready[h] = (cc_q[h].size() > 0) && !head_locked[h];
      n_detect_sched_cell_valid[h] = det_q[h].size() > 0;
      n_detect_sched_cell[h] = (det_q[h].size() > 0) ? det_q[h][0] : '0;
      for (int s = 0; s < NS; s++) begin
        bit ib;
        bit rb;
        bit db;
        bit tb;
        bit ab;
        ib = (ing_open[h] && ing_slot[h] == s);
        foreach (cc_q[h][k]) begin
          if (cc_q[h][k].slot == s) ib = 1'b1;
        end
        rb = 1'b0;
        for (int p = 0; p < 2; p++) begin
          if (pipe_input_left[p] > 0 && pipe_input_head[p] == h && pipe_input_slot[p] == s) begin
            ib = 1'b1;
          end
          foreach (pipe_jobs[p][k]) begin
            if (pipe_jobs[p][k].head == h && pipe_jobs[p][k].slot == s) rb = 1'b1;
          end
        end
        db = (dop_busy && int'(dop_job.tag.head) == h && int'(dop_job.tag.slot) == s);
        tb = 1'b0;
        foreach (det_q[h][k]) begin
          if (int'(det_q[h][k].tag.slot) == s) tb = 1'b1;
        end
        ab = (ang_busy && int'(ang_item.tag.head) == h && int'(ang_item.tag.slot) == s);
        n_ingest_sched_busy[h][s] = ib;
        n_range_sched_busy[h][s] = rb;
        n_cube_sched_busy[h][s] = written_pend[h][s]
                                   || (cube_count[h][s] > 0
                                       && cube_epoch[h][s] == int'(sched_slot_epoch[h][s]));
        n_doppler_sched_busy[h][s] = db;
        n_detect_sched_busy[h][s] = tb;
        n_angle_sched_busy[h][s] = ab;
        n_output_sched_busy[h][s] = summary_left[h][s] > 0;
        if (cube_epoch[h][s] != int'(sched_slot_epoch[h][s])) begin
          cube_epoch[h][s] = int'(sched_slot_epoch[h][s]);
          cube_count[h][s] = 0;
        end
        n_fabric_sched_busy[h][s] = tail_left[h][s] > 0;
        if (tail_left[h][s] > 0) tail_left[h][s]--;
      end
    end
    n_doppler_sched_ready = !dop_busy;
    n_angle_sched_ready = !ang_busy;
    n_ingest_sched_pipe_ready = {pipe_input_left[1] <= 1, pipe_input_left[0] <= 1};
  endtask

  // Fence status of each queue head, from the testbench's own fence count
  function automatic bit head_fenced(int h);
    sfr_cell_t c;
    int s;
    if (det_q[h].size() == 0) return 1'b0;
    c = det_q[h][0];
    s = int'(c.tag.slot);
    if (int'(sched_slot_epoch[h][s]) != int'(c.tag.epoch)) return 1'b1;
    if (c.frame_end) return fr[h][s].fenced == fr[h][s].tiles;
    return (int'(c.range_bin) >> fr[h][s].tile_log2) < fr[h][s].fenced;
  endfunction

  // Every enabled head backlogged in this cycle, from the testbench's own model: a written,
  // live slot with tiles left and line room, or an admitted front item and record room
  task automatic sample_backlog();
    bit dop_all;
    bit ang_all;
    bit any;
    dop_all = 1'b1;
    ang_all = 1'b1;
    any     = 1'b0;
    for (int h = 0; h < NH; h++) begin
      bit tiles_left;
      if (!(ctrl_sup.head_enable[h] && ctrl_head_run[h] && !sched_head_purge[h])) begin
        continue;
      end
      any = 1'b1;
      tiles_left = 1'b0;
      for (int s = 0; s < NS; s++) begin
        if (fr[h][s].live && !fr[h][s].aborted && fr[h][s].written
            && fr[h][s].next_tile < fr[h][s].tiles) begin
          tiles_left = 1'b1;
        end
      end
      if (!(tiles_left && detect_sched_line_room[h])) begin
        dop_all = 1'b0;
      end
      if (!(detect_sched_cell_valid[h] && head_fenced(h) && output_sched_room[h])) begin
        ang_all = 1'b0;
      end
    end
    if (cycle < dop_all_hist.size()) begin
      dop_all_hist[cycle] = dop_all && any;
      ang_all_hist[cycle] = ang_all && any;
    end
  endtask

  // Whether the backlog held in every sampled cycle from first to last
  function automatic bit backlog_always(bit angle, longint first, longint last);
    for (longint c = first; c <= last; c++) begin
      if (c < 0 || c >= cycle || c >= dop_all_hist.size()) return 1'b0;
      if (!(angle ? ang_all_hist[c] : dop_all_hist[c])) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Sort the reported jobs of each engine into rounds by their decisions, a decision for a
  // lower head than the one before starting a round and the jobs before the first such
  // decision belonging to no round, and add up the rounds that the next
  // round's first counted report commits: into the low sum when the backlog held over the
  // round widened by the margin, into the high sum when it held over the round narrowed by it
  task automatic judge_gated();
    for (int engine = 0; engine < 2; engine++) begin
      longint first;
      int     last_head;
      bit     open;
      bit     whole;
      longint round_value [NH];
      open = 1'b0;
      whole = 1'b0;
      last_head = 0;
      first = 0;
      foreach (round_value[h]) round_value[h] = 0;
      foreach (gated_q[k]) begin
        gated_report_t r;
        r = gated_q[k];
        if (int'(r.angle) != engine) continue;
        if (!open || r.head < last_head) begin
          if (whole && r.counted <= cycle) begin
            bit low;
            bit high;
            low  = backlog_always(r.angle, first - BACKLOG_MARGIN, r.gate + BACKLOG_MARGIN);
            high = (first + BACKLOG_MARGIN > r.gate - BACKLOG_MARGIN)
                || backlog_always(r.angle, first + BACKLOG_MARGIN, r.gate - BACKLOG_MARGIN);
            for (int h = 0; h < NH; h++) begin
              if (r.angle) begin
                if (low) ang_gated_low[h] += round_value[h];
                if (high) ang_gated_high[h] += round_value[h];
              end else begin
                if (low) dop_gated_low[h] += round_value[h];
                if (high) dop_gated_high[h] += round_value[h];
              end
            end
          end
          foreach (round_value[h]) round_value[h] = 0;
          whole = open;
          first = r.gate;
          open  = 1'b1;
        end
        round_value[r.head] += r.value;
        last_head = r.head;
      end
    end
  endtask

  // Sample what the scheduler saw in this cycle, for the checks of the next
  task automatic sample_seen();
    sample_backlog();
    for (int h = 0; h < NH; h++) begin
      line_room_q[h]  = detect_sched_line_room[h];
      out_room_q[h]   = output_sched_room[h];
      cube_room_q[h]  = cube_sched_room[h];
      cc_ready_q[h]   = ingest_sched_cc_ready[h];
      cell_valid_q[h] = detect_sched_cell_valid[h];
      cell_fenced_q[h] = head_fenced(h);
      locked_q[h]     = head_locked[h];
      abort_q[h]      = ctrl_sched_abort[h];
      for (int s = 0; s < NS; s++) begin
        state_q[h][s] = sched_slot_state[h][s];
        epoch_q[h][s] = sched_slot_epoch[h][s];
        busy_q[h][s]  = ingest_sched_busy[h][s] | range_sched_busy[h][s] | cube_sched_busy[h][s]
                      | doppler_sched_busy[h][s] | detect_sched_busy[h][s]
                      | angle_sched_busy[h][s] | output_sched_busy[h][s]
                      | fabric_sched_busy[h][s];
      end
    end
    dop_ready_q  = doppler_sched_ready;
    ang_ready_q  = angle_sched_ready;
    pipe_ready_q = ingest_sched_pipe_ready;
  endtask

  // ---------------------------------------------------------------------------
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles_max)) cycles_max = 200000;
    void'($urandom(seed));
    for (int h = 0; h < NH; h++) begin
      head_seed[h] = (seed + 1) * 32'h9e37_79b9 + 32'(h) * 32'h85eb_ca6b + 1;
    end
    errors = 0;
    checks = 0;
    cycle  = 0;

    // Defaults: random traffic with drops, aborts and backpressure
    for (int h = 0; h < NH; h++) begin
      frame_gap_max[h] = 200;
      frame_prob[h]    = 5;
      deadline_cfg[h]  = 3000 + 500 * h;
      geom_range[h]    = 6 + (h % 2);
      geom_chirp[h]    = (h < 2) ? 9 : 5;
      geom_rx[h]       = (h < 2) ? 1 : 16;
      slow_factor[h]   = 1;
    end
    drop_permille  = 2;
    abort_permille = 2;
    fast_range     = 1'b1;
    gap_from_start = 1'b0;
    exact_engines  = 1'b0;
    cells_per_tile = -1;
    room_permille  = 150;
    ctrl_sup       = '0;
    for (int h = 0; h < NH; h++) begin
      ctrl_sup.head_enable[h]    = 1'b1;
      ctrl_sup.weight_range[h]   = 8'd1;
      ctrl_sup.weight_doppler[h] = 8'd1;
      ctrl_sup.weight_angle[h]   = 8'd1;
    end

    if (test_name == "shares") begin
      // Every head backlogged on both engines, unequal weights
      for (int h = 0; h < NH; h++) begin
        frame_gap_max[h] = 0;
        frame_prob[h]    = 100;
        geom_range[h]    = 10;
        geom_chirp[h]    = 5;
        geom_rx[h]       = 16;
        deadline_cfg[h]  = 32'h7fff_ffff;
      end
      ctrl_sup.weight_doppler[0] = 8'd4;
      ctrl_sup.weight_doppler[1] = 8'd2;
      ctrl_sup.weight_doppler[2] = 8'd1;
      ctrl_sup.weight_doppler[3] = 8'd1;
      ctrl_sup.weight_angle[0]   = 8'd1;
      ctrl_sup.weight_angle[1]   = 8'd2;
      ctrl_sup.weight_angle[2]   = 8'd3;
      ctrl_sup.weight_angle[3]   = 8'd2;
      drop_permille  = 0;
      abort_permille = 0;
      exact_engines  = 1'b1;
      cells_per_tile = 40;
      room_permille  = 0;
    end else if (test_name == "quiet_idle" || test_name == "quiet_flood") begin
      // Head 0 sends a one-tile frame now and then; head 1 idles or floods
      for (int h = 0; h < NH; h++) begin
        frame_gap_max[h] = 0;
        frame_prob[h]    = 0;
        deadline_cfg[h]  = 32'h7fff_ffff;
      end
      geom_range[0] = 6;
      geom_chirp[0] = 5;
      geom_rx[0]    = 1;
      frame_prob[0] = 100;
      frame_gap_max[0] = 30000;
      geom_range[1] = 10;
      geom_chirp[1] = 5;
      geom_rx[1]    = 16;
      if (test_name == "quiet_flood") frame_prob[1] = 100;
      gap_from_start = 1'b1;
      drop_permille  = 0;
      abort_permille = 0;
      exact_engines  = 1'b1;
      cells_per_tile = 0;
      room_permille  = 0;
    end else if (test_name == "overrun_nominal" || test_name == "overrun_triple") begin
      // Four CI-scene heads backlogged; head 0's tiles take three times their estimate or not
      for (int h = 0; h < NH; h++) begin
        frame_gap_max[h] = 0;
        frame_prob[h]    = 100;
        geom_range[h]    = 8;
        geom_chirp[h]    = 6;
        geom_rx[h]       = 16;
        deadline_cfg[h]  = 32'h7fff_ffff;
      end
      if (test_name == "overrun_triple") slow_factor[0] = 3;
      drop_permille  = 0;
      abort_permille = 0;
      exact_engines  = 1'b1;
      cells_per_tile = 0;
      room_permille  = 0;
    end else if (test_name == "deadline") begin
      for (int h = 0; h < NH; h++) begin
        deadline_cfg[h] = 40 + 30 * h;
      end
      drop_permille  = 0;
      abort_permille = 0;
    end

    for (int h = 0; h < NH; h++) begin
      set_cfg(h);
    end

    // Reset with every input quiet
    rst_n = 1'b0;
    ctrl_head_run = '0;
    ctrl_sched_abort = '0;
    ingest_sched_frame_start = '0;
    ingest_sched_frame_accept = '0;
    ingest_sched_frame_end = '0;
    ingest_sched_frame_drop = '0;
    ingest_sched_cc_ready = '0;
    ingest_sched_pipe_ready = '0;
    ingest_sched_input_done = '0;
    ingest_sched_busy = '0;
    range_sched_done_valid = '0;
    range_sched_done_head = '0;
    range_sat_valid = '0;
    range_sat = '0;
    range_sched_busy = '0;
    cube_sched_room = '0;
    cube_sched_written_valid = 1'b0;
    cube_sched_written = '0;
    cube_sched_busy = '0;
    doppler_sched_ready = 1'b0;
    doppler_sched_fence_valid = 1'b0;
    doppler_sched_fence = '0;
    doppler_sched_busy = '0;
    doppler_sched_hold_valid = 1'b0;
    doppler_sched_hold = '0;
    angle_sched_hold_valid = 1'b0;
    angle_sched_hold = '0;
    doppler_sat_valid = 1'b0;
    doppler_sat = '0;
    detect_sched_line_room = '0;
    detect_sched_cell_valid = '0;
    detect_sched_cell = '0;
    detect_sched_busy = '0;
    angle_sched_ready = 1'b0;
    angle_sched_frame_done_valid = 1'b0;
    angle_sched_frame_done = '0;
    angle_sched_busy = '0;
    angle_sat_valid = 1'b0;
    angle_sat = '0;
    output_sched_room = '0;
    output_sched_summary_valid = 1'b0;
    output_sched_summary = '0;
    output_sched_busy = '0;
    fabric_sched_busy = '0;
    for (int h = 0; h < NH; h++) begin
      for (int s = 0; s < NS; s++) begin
        fr[h][s] = '{default: 0};
        cube_epoch[h][s] = -1;
        state_q[h][s] = SLOT_FREE;
      end
      frame_count[h] = 0;
      tiles_pending[h] = 0;
      hold_sum_doppler[h] = 0;
      hold_sum_angle[h] = 0;
      hold_dop_d1[h] = 0;
      hold_dop_d2[h] = 0;
      hold_ang_d1[h] = 0;
      hold_ang_d2[h] = 0;
      dop_gated_low[h] = 0;
      dop_gated_high[h] = 0;
      ang_gated_low[h] = 0;
      ang_gated_high[h] = 0;
    end
    dop_all_hist = new[cycles_max + 16];
    ang_all_hist = new[cycles_max + 16];
    n_ctrl_sched_abort = '0;
    n_ingest_sched_frame_start = '0;
    n_ingest_sched_frame_accept = '0;
    n_ingest_sched_frame_end = '0;
    n_ingest_sched_frame_drop = '0;
    n_ingest_sched_cc_ready = '0;
    n_ingest_sched_pipe_ready = '0;
    n_ingest_sched_input_done = '0;
    n_ingest_sched_busy = '0;
    n_range_sched_done_valid = '0;
    n_range_sched_done_head = '0;
    n_range_sat_valid = '0;
    n_range_sat = '0;
    n_range_sched_busy = '0;
    n_cube_sched_room = '0;
    n_cube_sched_written_valid = 1'b0;
    n_cube_sched_written = '0;
    n_cube_sched_busy = '0;
    n_doppler_sched_ready = 1'b0;
    n_doppler_sched_fence_valid = 1'b0;
    n_doppler_sched_fence = '0;
    n_doppler_sched_busy = '0;
    n_doppler_sched_hold_valid = 1'b0;
    n_doppler_sched_hold = '0;
    n_angle_sched_hold_valid = 1'b0;
    n_angle_sched_hold = '0;
    n_doppler_sat_valid = 1'b0;
    n_doppler_sat = '0;
    n_detect_sched_line_room = '0;
    n_detect_sched_cell_valid = '0;
    n_detect_sched_cell = '0;
    n_detect_sched_busy = '0;
    n_angle_sched_ready = 1'b0;
    n_angle_sched_frame_done_valid = 1'b0;
    n_angle_sched_frame_done = '0;
    n_angle_sched_busy = '0;
    n_output_sched_room = '0;
    n_output_sched_summary_valid = 1'b0;
    n_output_sched_summary = '0;
    n_output_sched_busy = '0;
    n_fabric_sched_busy = '0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    ctrl_head_run <= '1;
    $display("tb_sched: test %s seed %0d, %0d cycles", test_name, seed, cycles_max);

    while (cycle < cycles_max) begin
      @(posedge clk);
      #1;
      apply_inputs();
      #1;
      cycle++;
      n_range_sat_valid = '0;
      step_models();
      drive_flags();
      #1;
      sample_seen();
      if (cycle == 2000 && $test$plusargs("debug")) begin
        $display("st %p run %b en %b", sched_slot_state, ctrl_head_run, u_dut.head_enable);
        $display("tagv %b ccr %b room %b pipe %b lock %b ready %b", u_dut.range_tag_valid, ingest_sched_cc_ready, cube_sched_room, ingest_sched_pipe_ready, u_dut.u_range.lock_q, u_dut.u_range.job_ready);
        $display("cc_total %p cc_sent %p", u_dut.g_head[0].u_head.cc_total_q, u_dut.g_head[0].u_head.cc_sent_q);
      end
      if (cycle % 50000 == 0) begin
        $display("tb_sched: cycle %0d, %0d frames done, %0d aborted, %0d tiles, %0d errors",
                 cycle, frames_done, frames_aborted, tiles_total, errors);
      end
    end

    report();
    $finish;
  end

  // ---------------------------------------------------------------------------
  task automatic report();
    int pass_count;
    int fail_count;
    pass_count = 0;
    fail_count = 0;

    // Traffic actually ran; a share run is measured before its long frames finish
    if (tiles_total > 0 && (frames_done > 0 || test_name == "shares")) pass_count++;
    else begin
      fail_count++;
      $display("FAIL no frame completed");
    end

    if (test_name == "random") begin
      $display("tb_sched: %0d frames done, %0d aborted, %0d head aborts, %0d drains, %0d cells, %0d empty dispatches",
               frames_done, frames_aborted, aborts, drains, cells_total, empty_dispatches);
      if (aborts > 0 && drains > 0 && frames_aborted > 0) pass_count++;
      else begin
        fail_count++;
        $display("FAIL aborts were not exercised");
      end
    end

    if (test_name == "shares") begin
      real wsum_d;
      real wsum_a;
      wsum_d = 0.0;
      wsum_a = 0.0;
      for (int h = 0; h < NH; h++) begin
        wsum_d += real'(ctrl_sup.weight_doppler[h]);
        wsum_a += real'(ctrl_sup.weight_angle[h]);
      end
      for (int h = 0; h < NH; h++) begin
        real target;
        real got;
        target = real'(ctrl_sup.weight_doppler[h]) / wsum_d;
        got    = (doppler_window > 0) ? real'(doppler_work[h]) / real'(doppler_window) : 0.0;
        $display("tb_sched: doppler head %0d share %6.3f target %6.3f (%0d of %0d cycles)",
                 h, got, target, doppler_work[h], doppler_window);
        if (got >= target * 0.95 && got <= target * 1.05) pass_count++;
        else begin
          fail_count++;
          $display("FAIL doppler share of head %0d outside 5%% of its weight", h);
        end
      end
      for (int h = 0; h < NH; h++) begin
        real target;
        real got;
        target = real'(ctrl_sup.weight_angle[h]) / wsum_a;
        got    = (angle_window > 0) ? real'(angle_work[h]) / real'(angle_window) : 0.0;
        $display("tb_sched: angle head %0d share %6.3f target %6.3f (%0d of %0d cycles)",
                 h, got, target, angle_work[h], angle_window);
        if (got >= target * 0.95 && got <= target * 1.05) pass_count++;
        else begin
          fail_count++;
          $display("FAIL angle share of head %0d outside 5%% of its weight", h);
        end
      end
    end

    if (test_name.substr(0, 4) == "quiet") begin
      $display("tb_sched: quiet head latency mean %0d max %0d over %0d frames",
               (quiet_latency_n > 0) ? quiet_latency_sum / quiet_latency_n : 0,
               quiet_latency_max, quiet_latency_n);
      $display("QUIET_LATENCY %0d %0d %0d",
               (quiet_latency_n > 0) ? quiet_latency_sum / quiet_latency_n : 0,
               quiet_latency_max, quiet_latency_n);
    end

    if (test_name.substr(0, 6) == "overrun") begin
      $display("tb_sched: other heads' frame Doppler latency mean %0d over %0d frames",
               (frame_latency_n > 0) ? frame_latency_sum / frame_latency_n : 0, frame_latency_n);
      $display("OVERRUN_LATENCY %0d %0d",
               (frame_latency_n > 0) ? frame_latency_sum / frame_latency_n : 0, frame_latency_n);
      if (frame_latency_n >= 6) pass_count++;
      else begin
        fail_count++;
        $display("FAIL too few frames of the other heads measured");
      end
    end

    // Engine-time counters followed the testbench's own count of the engines' cycles
    if (counter_checks > 0) pass_count++;
    else begin
      fail_count++;
      $display("FAIL engine-time counters never compared");
    end
    $display("tb_sched: engine time of head 0: Doppler %0d, angle %0d cycles", hold_sum_doppler[0],
             hold_sum_angle[0]);

    // Backlog-gated counters within the range of the testbench's own backlog
    judge_gated();
    for (int h = 0; h < NH; h++) begin
      $display("tb_sched: head %0d DOPPLER_BACKLOG_TIME %0d (testbench %0d to %0d), ANGLE_BACKLOG_TIME %0d (testbench %0d to %0d)",
               h, sched_ctrl_stat[h].doppler_backlog_time, dop_gated_low[h], dop_gated_high[h],
               sched_ctrl_stat[h].angle_backlog_time, ang_gated_low[h], ang_gated_high[h]);
      if (longint'(sched_ctrl_stat[h].doppler_backlog_time) >= dop_gated_low[h]
          && longint'(sched_ctrl_stat[h].doppler_backlog_time) <= dop_gated_high[h]
          && longint'(sched_ctrl_stat[h].angle_backlog_time) >= ang_gated_low[h]
          && longint'(sched_ctrl_stat[h].angle_backlog_time) <= ang_gated_high[h]) begin
        pass_count++;
      end else begin
        fail_count++;
        $display("FAIL backlog-gated counters of head %0d outside the testbench's range", h);
      end
    end
    if (gated_q.size() > 0) pass_count++;
    else begin
      fail_count++;
      $display("FAIL no hold report was placed against the backlog");
    end

    if (test_name == "deadline") begin
      $display("tb_sched: %0d deadline misses reported", lates);
      if (lates > 0) pass_count++;
      else begin
        fail_count++;
        $display("FAIL no deadline miss was exercised");
      end
    end

    // Every check made along the way
    if (errors == 0) pass_count++;
    else begin
      fail_count++;
      $display("FAIL %0d of %0d scoreboard checks failed", errors, checks);
    end
    $display("tb_sched: %0d scoreboard checks", checks);
    $display("%0d passed, %0d failed", pass_count, fail_count);
  endtask

endmodule
