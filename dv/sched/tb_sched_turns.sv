// Reserved turn cases

module tb_sched_turns;
  import sfr_pkg::*;

  localparam int NUM_HEADS = 4;
  localparam int COST_W = 16;
  localparam int DEBT_W = 24;
  localparam int BYTES_W = 18;
  localparam int ENGINES = 2;
  localparam int DOPPLER = 0;
  localparam int ANGLE = 1;
  localparam int DOPPLER_BASE = 4096 + 2;
  localparam int ANGLE_BASE = 200 + 2;

  // Jobs the engine model holds before it drops ready: two tile buffers, the angle input margin
  localparam int ROOM_DOPPLER = 2;
  localparam int ROOM_ANGLE = 4;

  // Estimates: a full tile, and a cell with 8 occupied rows at 64 azimuth points
  localparam int TILE_COST = 4096;
  localparam int CELL_COST = 128;

  // Job bucket of the late admission case: one CI tile deep, refilled in about 17,500 cycles
  // against a round of 16,392, so the tile becomes covered later in each round
  localparam int TILE_BYTES = 114688;
  localparam int LATE_RATE = 105;

  // Turns that start before the quanta leave their pipeline are not checked
  localparam int SETTLE_CYCLES = 8;

  logic                                            clk;
  logic                                            rst_n;

  // Round robin ports, one set per engine
  logic [NUM_HEADS-1:0]                            head_member;
  logic [NUM_HEADS-1:0]                            head_enable;
  logic [ENGINES-1:0][NUM_HEADS-1:0]               job_wanted;
  logic [ENGINES-1:0][NUM_HEADS-1:0]               job_ready;
  logic [ENGINES-1:0][NUM_HEADS-1:0][COST_W-1:0]   job_cost;
  logic [ENGINES-1:0][NUM_HEADS-1:0][7:0]          weight;
  logic [ENGINES-1:0]                              engine_ready;
  logic [ENGINES-1:0]                              decide_grant;
  logic [ENGINES-1:0][1:0]                         decide_head;
  logic [ENGINES-1:0]                              grant_valid_q;
  logic [ENGINES-1:0][HEAD_W-1:0]                  grant_head_q;
  logic [ENGINES-1:0][COST_W-1:0]                  grant_cost_q;
  logic signed [ENGINES-1:0][NUM_HEADS-1:0][DEBT_W-1:0] debt;

  // Job bucket
  logic [NUM_HEADS-1:0]                            bucket_enable;
  logic [NUM_HEADS-1:0][15:0]                      bucket_rate;
  logic [NUM_HEADS-1:0][23:0]                      bucket_depth;
  logic [NUM_HEADS-1:0][BYTES_W-1:0]               tile_bytes;
  logic [NUM_HEADS-1:0]                            doppler_covered;
  logic [NUM_HEADS-1:0]                            angle_covered;

  // Test knobs
  string                                           test_name;
  int                                              cycles_max;
  int                                              engine;
  int                                              stall_heads[$];
  int                                              stall_offset;
  int                                              stall_length;

  // Engine model: jobs in acceptance order, each working its estimate after the one before
  int                                              job_head[$];
  int                                              job_left[$];
  int                                              job_accepted[$];
  bit                                              ready_q;
  bit                                              ready_set;
  logic [NUM_HEADS-1:0]                            member_set;
  logic [NUM_HEADS-1:0]                            enable_set;
  int                                              stall_begin;
  int                                              stall_end;

  // Turn record
  int                                              cycle;
  int                                              turn_start;
  int                                              turn_head;
  int                                              turn_load;
  int                                              turn_first_ready;
  int                                              turn_inherited;
  bit                                              turn_skipped;
  bit                                              turn_granted;
  int                                              turn_count[NUM_HEADS];
  int                                              turn_min[NUM_HEADS];
  int                                              turn_max[NUM_HEADS];
  int                                              prefix_max[NUM_HEADS];
  int                                              stalled_turns[NUM_HEADS];
  bit                                              turn_stalled;
  bit                                              turn_enabled;
  logic [NUM_HEADS-1:0]                            enable_at_end;
  int                                              grants[NUM_HEADS];
  int                                              passes[NUM_HEADS];
  int                                              cuts;
  int                                              cut_cycle;
  int                                              idle_cycle;
  int                                              late_admissions;
  bit                                              covered_before;
  bit                                              rejoin_checked;
  int                                              joins;
  int                                              joins_checked;
  int                                              join_cycle;
  int                                              leave_cycle;
  int                                              errors;
  int                                              checks;
  bit                                              ready_now;

  always #1 clk = !clk;

  // Apply the inputs planned in the previous cycle after the edge
  always @(posedge clk) begin
    head_member <= member_set;
    head_enable <= enable_set;
    ready_q     <= ready_set;
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    sfr_sched_dwrr #(
      .NUM_HEADS (NUM_HEADS),
      .COST_W    (COST_W),
      .DEFICIT_W (24),
      .BASE      ((e == DOPPLER) ? DOPPLER_BASE : ANGLE_BASE),
      .RESERVED  (1'b1)
    ) u_dwrr (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_member   (head_member),
      .head_enable   (head_enable),
      .job_ready     (job_ready[e]),
      .job_cost      (job_cost[e]),
      .weight        (weight[e]),
      .engine_ready  (engine_ready[e]),
      .settle_valid  (1'b0),
      .settle_head   ('0),
      .settle_delta  ('0),
      .debt_out      (debt[e]),
      .decide_grant  (decide_grant[e]),
      .decide_head   (decide_head[e]),
      .grant_valid_q (grant_valid_q[e]),
      .grant_head_q  (grant_head_q[e]),
      .grant_cost_q  (grant_cost_q[e])
    );
  end

  sfr_sched_bucket #(
    .NUM_HEADS (NUM_HEADS),
    .COST_W    (BYTES_W)
  ) u_bucket (
    .clk                (clk),
    .rst_n              (rst_n),
    .bucket_enable      (bucket_enable),
    .bucket_rate        (bucket_rate),
    .bucket_depth       (bucket_depth),
    .doppler_bytes      (tile_bytes),
    .angle_bytes        ('0),
    .doppler_debit      (decide_grant[DOPPLER]),
    .doppler_debit_head (HEAD_W'(decide_head[DOPPLER])),
    .angle_debit        (1'b0),
    .angle_debit_head   ('0),
    .doppler_covered    (doppler_covered),
    .angle_covered      (angle_covered)
  );

  // Admit a wanted Doppler tile only when its head's job bucket covers it
  assign job_ready[DOPPLER] = job_wanted[DOPPLER] & doppler_covered;
  assign job_ready[ANGLE]   = job_wanted[ANGLE] & angle_covered;

  // Only the engine under test is ever ready
  assign engine_ready[DOPPLER] = ready_q && (engine == DOPPLER);
  assign engine_ready[ANGLE]   = ready_q && (engine == ANGLE);

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  // Read the round robin of the engine under test
  function automatic int timer_now();
    return (engine == DOPPLER) ? int'(g_engine[0].u_dwrr.timer_q) : int'(g_engine[1].u_dwrr.timer_q);
  endfunction

  function automatic int budget_now();
    return (engine == DOPPLER) ? int'(g_engine[0].u_dwrr.budget_q) : int'(g_engine[1].u_dwrr.budget_q);
  endfunction

  function automatic bit turn_over_now();
    return (engine == DOPPLER) ? g_engine[0].u_dwrr.turn_over : g_engine[1].u_dwrr.turn_over;
  endfunction

  function automatic int turn_now();
    return (engine == DOPPLER) ? int'(g_engine[0].u_dwrr.turn_q) : int'(g_engine[1].u_dwrr.turn_q);
  endfunction

  function automatic bit skip_now();
    return (engine == DOPPLER) ? g_engine[0].u_dwrr.skip_q : g_engine[1].u_dwrr.skip_q;
  endfunction

  function automatic int quantum_now(int h);
    return (engine == DOPPLER) ? int'(g_engine[0].u_dwrr.quantum_s3[h])
                               : int'(g_engine[1].u_dwrr.quantum_s3[h]);
  endfunction

  // Sum the work of every job that the engine has not done by the end of this cycle
  function automatic int work_total();
    int total;
    total = 0;
    foreach (job_left[i]) total += job_left[i];
    return total;
  endfunction

  // Sum the work of a head's jobs that the engine has not done by the end of this cycle
  function automatic int work_left(int h);
    int total;
    total = 0;
    foreach (job_head[i]) begin
      if (job_head[i] == h) total += job_left[i];
    end
    return total;
  endfunction

  // Work the front job and take the accepted one
  task automatic step_engine();
    if ((job_left.size() > 0) && (job_accepted[0] < cycle)) begin
      job_left[0]--;
      if (job_left[0] == 0) begin
        void'(job_head.pop_front());
        void'(job_left.pop_front());
        void'(job_accepted.pop_front());
      end
    end
    if (grant_valid_q[engine]) begin
      job_head.push_back(int'(grant_head_q[engine]));
      job_left.push_back(int'(grant_cost_q[engine]));
      job_accepted.push_back(cycle);
    end
  endtask

  // Ready of the next cycle, low while the engine has no room or is stalled
  task automatic plan_ready();
    int room;
    room = (engine == DOPPLER) ? ROOM_DOPPLER : ROOM_ANGLE;
    ready_set = (job_left.size() < room) && !((cycle + 1 >= stall_begin) && (cycle + 1 < stall_end));
  endtask

  // Record a turn at its start, and check it at its end
  task automatic watch_turn(bit ready);
    int h;
    h = turn_now();
    if (cycle == turn_start) begin
      turn_head        = h;
      turn_load        = timer_now();
      turn_first_ready = -1;
      turn_inherited   = 0;
      turn_skipped     = skip_now();
      turn_granted     = 1'b0;
      turn_stalled     = 1'b0;
      turn_enabled     = head_enable[h] || enable_at_end[h];

      // Stall the engine inside the chosen heads' turns
      foreach (stall_heads[i]) begin
        if ((stall_heads[i] == h) && head_member[h] && !turn_skipped) begin
          stall_begin = cycle + stall_offset;
          stall_end   = cycle + stall_offset + stall_length;
        end
      end
    end
    if ((turn_first_ready < 0) && ready) begin
      turn_first_ready = cycle;
      turn_inherited   = work_total();
    end
    if ((turn_first_ready >= 0) && !ready) turn_stalled = 1'b1;
    // Count a tile that its bucket covers only once the turn has too few cycles left for it
    if ((test_name == "late_admit") && (h == 0) && head_member[0] && !turn_granted
        && doppler_covered[0] && !covered_before && (timer_now() < TILE_COST + 2)) begin
      late_admissions++;
      $display("tb_sched_turns: cycle %0d, head 0's tile admitted with %0d cycles left in its turn",
               cycle, timer_now());
    end
    covered_before = doppler_covered[0];

    if (decide_grant[engine]) begin
      // A turn's first dispatch after its first counted cycle fits in the cycles left
      if (!turn_granted && (cycle != turn_first_ready)) begin
        check(timer_now() >= int'(job_cost[engine][h]) + 2, $sformatf(
              "head %0d dispatches a job of %0d cycles first in its turn with %0d cycles left",
              h, job_cost[engine][h], timer_now()));
      end
      grants[h]++;
      turn_granted = 1'b1;
    end

    if (!turn_over_now()) return;
    if (turn_start >= SETTLE_CYCLES) end_turn(h);
    turn_start    = cycle + 1;
    enable_at_end = head_enable;
  endtask

  task automatic end_turn(int h);
    int length;
    int counted;
    int overdraw;
    length   = cycle - turn_start + 1;
    counted  = (turn_first_ready < 0) ? 0 : cycle - turn_first_ready + 1;
    overdraw = (budget_now() < 0) ? -budget_now() : 0;
    if (!head_member[h]) begin
      if (length == 1) begin
        passes[h]++;
      end else begin
        cuts++;
        cut_cycle = cycle;
        $display("tb_sched_turns: cycle %0d, turn of head %0d cut short by IDLE after %0d cycles",
                 cycle, h, length);
      end
      return;
    end
    if (turn_skipped) begin
      check(length == 1, $sformatf("skipped turn of head %0d lasts %0d cycles", h, length));
      check(turn_enabled, $sformatf("turn of head %0d out of RUN skipped", h));
      return;
    end

    // A turn lasts its cycles before the engine is first ready, then exactly its load
    check(counted == turn_load,
          $sformatf("turn of head %0d (enable %0b) lasts %0d cycles, %0d from its first ready cycle, loaded with %0d",
                    h, head_enable[h], length, counted, turn_load));
    check(turn_load <= quantum_now(h), $sformatf("turn of head %0d loaded with %0d, quantum %0d",
                                                 h, turn_load, quantum_now(h)));

    // A head out of RUN owes nothing, so its turns are loaded with the whole quantum
    if (!turn_enabled) begin
      check(turn_load == quantum_now(h), $sformatf(
            "turn of head %0d out of RUN loaded with %0d, quantum %0d", h, turn_load,
            quantum_now(h)));
    end
    turn_count[h]++;
    if (turn_stalled) stalled_turns[h]++;
    if (length < turn_min[h]) turn_min[h] = length;
    if (length > turn_max[h]) turn_max[h] = length;
    if (length - counted > prefix_max[h]) prefix_max[h] = length - counted;

    // The head's work left in the engine after its turn is at most the charged overdraw, once
    // the work that the engine held at the turn's first counted cycle is done, plus the two
    // cycles of a dispatch into an idle engine
    if ((engine == DOPPLER) && head_enable[h]) begin
      check(work_left(h) <= overdraw + turn_inherited + 2,
            $sformatf("head %0d leaves %0d cycles of work after its turn, overdraw %0d, %0d cycles of work held at its first counted cycle",
                      h, work_left(h), overdraw, turn_inherited));
    end
  endtask

  // Change head states at the chosen points of a case
  task automatic drive_case();
    if (test_name == "cut_idle") begin
      // Head 1 drains 300 cycles into its fourth turn, and enters IDLE 100 cycles later
      if ((turn_now() == 1) && (turn_count[1] == 3) && (cycle == turn_start + 300)
          && enable_set[1] && (idle_cycle < 0)) begin
        enable_set[1] = 1'b0;
        $display("tb_sched_turns: cycle %0d, head 1 leaves RUN in its turn", cycle + 1);
      end
      if (!enable_set[1] && member_set[1] && (idle_cycle < 0) && (turn_now() == 1)
          && (cycle >= turn_start + 400)) begin
        member_set[1] = 1'b0;
        idle_cycle     = cycle + 1;
        $display("tb_sched_turns: cycle %0d, head 1 enters IDLE", idle_cycle);
      end
      // Restart head 1 once the round has passed it a few times
      if (!member_set[1] && (passes[1] >= 4) && (turn_now() == 3)) begin
        member_set[1] = 1'b1;
        enable_set[1] = 1'b1;
        $display("tb_sched_turns: cycle %0d, head 1 restarted", cycle + 1);
      end
    end
    if (test_name == "idle_round") begin
      // Take every head out of the round for 1,001, 1,002 and 1,003 cycles, then back in at once
      if ((joins < 3) && (member_set != '0) && (turn_count[0] >= 3 * (joins + 1))
          && (cycle >= join_cycle + 2000)) begin
        member_set = '0;
        enable_set = '0;
        leave_cycle = cycle + 1;
      end
      if ((member_set == '0) && (cycle + 1 == leave_cycle + 1001 + joins)) begin
        member_set = '1;
        enable_set = '1;
        join_cycle = cycle + 1;
        joins++;
        $display("tb_sched_turns: cycle %0d, every head joins after %0d idle cycles", join_cycle,
                 join_cycle - leave_cycle);
      end
    end
    if (test_name == "solo_halt") begin
      // The only member halts in the cycle after an oversized dispatch that leaves its budget
      // more than a quantum below zero
      if (decide_grant[ANGLE] && (budget_now() - 258 < -ANGLE_BASE) && enable_set[1]) begin
        enable_set[1] = 1'b0;
        $display("tb_sched_turns: cycle %0d, head 1 halts with budget %0d", cycle + 1,
                 budget_now() - 258);
      end
    end
    if (test_name == "halted_enable_write") begin
      // Head 3 takes a fatal error right after its first dispatch of a turn and halts
      if ((turn_now() == 3) && (turn_count[3] == 2) && turn_granted && enable_set[3]) begin
        enable_set[3] = 1'b0;
        $display("tb_sched_turns: cycle %0d, head 3 halts", cycle + 1);
      end
      // The write of 0 to HEAD_ENABLE changes nothing here: the head stays a member
      if ((cycle == cycles_max * 3 / 4) && !head_enable[3]) begin
        $display("tb_sched_turns: cycle %0d, HEAD_ENABLE written with 0 for halted head 3", cycle);
      end
    end
  endtask

  task automatic configure();
    engine       = ANGLE;
    stall_offset = 30;
    stall_length = 40;
    member_set   = '1;
    enable_set   = '1;
    job_wanted   = '1;
    for (int e = 0; e < ENGINES; e++) begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        weight[e][h]   = 8'd1;
        job_cost[e][h] = COST_W'((e == DOPPLER) ? TILE_COST : CELL_COST);
      end
    end
    case (test_name)
      "late_admit": begin
        engine          = DOPPLER;
        bucket_enable   = 4'b0001;
        bucket_rate[0]  = 16'(LATE_RATE);
        bucket_depth[0] = 24'(TILE_BYTES);
        tile_bytes[0]   = BYTES_W'(TILE_BYTES);
      end
      "halted_angle": begin
        // Head 2 halted, heads 1 and 2 with a stall inside every turn
        enable_set[2] = 1'b0;
        stall_heads    = '{1, 2};
      end
      "cut_idle": begin
        weight[ANGLE][1] = 8'd8;
      end
      "idle_round": begin
        weight[ANGLE][0] = 8'd3;
      end
      "solo_halt": begin
        // One member with cells larger than its angle quantum
        member_set         = 4'b0010;
        enable_set         = 4'b0010;
        job_cost[ANGLE][1] = COST_W'(256);
      end
      "halted_enable_write": begin
        engine       = DOPPLER;
        // The stall falls after the wait for a tile buffer at the turn start
        stall_heads  = '{3};
        stall_offset = TILE_COST + 300;
        stall_length = 500;
      end
      default: begin
        $display("ERROR unknown test %s", test_name);
        $finish;
      end
    endcase
  endtask

  // Final checks of each case
  task automatic report();
    for (int h = 0; h < NUM_HEADS; h++) begin
      $display("tb_sched_turns: head %0d enable %0b: %0d turns of %0d to %0d cycles, %0d at most before the first ready cycle, %0d with the engine not ready later, %0d dispatches, %0d passes",
               h, head_enable[h], turn_count[h], (turn_count[h] > 0) ? turn_min[h] : 0, turn_max[h],
               prefix_max[h], stalled_turns[h], grants[h], passes[h]);
    end
    case (test_name)
      "late_admit": begin
        $display("tb_sched_turns: %0d late admissions of head 0", late_admissions);
        check(late_admissions >= 2, "the case never admitted head 0's tile late in its turn");
        check(grants[0] >= 5, $sformatf("head 0 dispatched only %0d tiles", grants[0]));
        // A turn waits at most for the feed of the tile ahead of the free tile buffer
        for (int h = 1; h < NUM_HEADS; h++) begin
          check(prefix_max[h] <= TILE_COST, $sformatf("a turn of head %0d started %0d cycles late",
                                                      h, prefix_max[h]));
        end
      end
      "halted_angle": begin
        // Every turn was checked against its load, so the stalls must fall inside the turns
        check(stalled_turns[2] >= 20, $sformatf("only %0d halted turns saw the engine not ready",
                                                stalled_turns[2]));
        check(stalled_turns[1] >= 20, $sformatf("only %0d working turns saw the engine not ready",
                                                stalled_turns[1]));
      end
      "cut_idle": begin
        check(cuts == 1, $sformatf("%0d cut turns instead of one", cuts));
        check(cut_cycle == idle_cycle, $sformatf("the cut turn ended in cycle %0d, IDLE from %0d",
                                                 cut_cycle, idle_cycle));
        check(passes[1] >= 4, "the idle head was not passed");
        check(grants[1] > 0, "head 1 never dispatched");
      end
      "idle_round": begin
        check(joins_checked == 3, $sformatf("%0d of 3 joins checked", joins_checked));
      end
      "solo_halt": begin
        check(grants[1] >= 2, "the oversized cells were never dispatched");
        check(!head_enable[1] && (turn_count[1] >= 10), "the halted head lost its turns");
      end
      "halted_enable_write": begin
        check(turn_count[3] >= 10, "too few turns of the halted head");
        check(stalled_turns[3] >= 10, $sformatf("only %0d halted turns saw the engine not ready",
                                                stalled_turns[3]));
        check(turn_max[3] <= DOPPLER_BASE + TILE_COST, $sformatf(
              "the halted head's turn lasts up to %0d cycles", turn_max[3]));
        for (int h = 0; h < 3; h++) begin
          check(prefix_max[h] <= TILE_COST, $sformatf("a turn of head %0d started %0d cycles late",
                                                      h, prefix_max[h]));
        end
      end
      default: ;
    endcase
    if (errors > 0) $display("FAIL %0d of %0d checks", errors, checks);
    $display("tb_sched_turns: %0d checks", checks);
    $display("%0d passed, %0d failed", (errors == 0) ? 1 : 0, (errors == 0) ? 0 : 1);
  endtask

  // Per-cycle checks that follow from the rules
  task automatic check_cycle();
    // Debt is held at zero while a head may not dispatch
    for (int h = 0; h < NUM_HEADS; h++) begin
      if (!head_enable[h]) begin
        check(debt[engine][h] == 0, $sformatf("head %0d not in RUN owes %0d", h, debt[engine][h]));
      end
    end

    // The turn after a cut starts in the next cycle with the next head
    if ((cycle == idle_cycle + 1) && (idle_cycle >= 0)) begin
      check((turn_now() == 2) && (turn_start == cycle), "the turn after the cut did not start");
    end

    // Heads that join an empty round start with head 0's whole turn in the join cycle
    if ((test_name == "idle_round") && (joins > 0) && (cycle == join_cycle)) begin
      check((turn_now() == 0) && !skip_now() && (timer_now() == quantum_now(0)),
            $sformatf("after the join the round is at head %0d with %0d cycles", turn_now(),
                      timer_now()));
      joins_checked++;
    end

    // A head that rejoins starts its first turn with its whole quantum
    if ((test_name == "cut_idle") && (cycle == turn_start) && (turn_now() == 1) && (passes[1] >= 4)
        && head_member[1] && !rejoin_checked) begin
      rejoin_checked = 1'b1;
      check(!skip_now() && (timer_now() == quantum_now(1)),
            $sformatf("rejoined head 1 loaded with %0d", timer_now()));
    end
  endtask

  initial begin
    clk             = 1'b0;
    rst_n           = 1'b0;
    cycle           = 0;
    errors          = 0;
    checks          = 0;
    job_wanted      = '0;
    job_cost        = '0;
    weight          = '0;
    bucket_enable   = '0;
    bucket_rate     = '0;
    bucket_depth    = '0;
    tile_bytes      = '0;
    ready_set       = 1'b0;
    member_set      = '0;
    enable_set      = '0;
    stall_begin     = 0;
    stall_end       = 0;
    turn_start      = 0;
    cuts            = 0;
    cut_cycle       = -1;
    idle_cycle      = -1;
    late_admissions = 0;
    covered_before  = 1'b0;
    enable_at_end   = '0;
    rejoin_checked  = 1'b0;
    joins           = 0;
    joins_checked   = 0;
    join_cycle      = 0;
    leave_cycle     = 0;
    for (int h = 0; h < NUM_HEADS; h++) begin
      turn_count[h] = 0;
      turn_min[h]   = 1 << 30;
      turn_max[h]   = 0;
      prefix_max[h] = 0;
      stalled_turns[h] = 0;
      grants[h]     = 0;
      passes[h]     = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "late_admit";
    if (!$value$plusargs("cycles=%d", cycles_max)) cycles_max = 300000;
    $display("tb_sched_turns: test %s, %0d cycles", test_name, cycles_max);
    configure();

    // Release reset away from the clock edge
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Sample each cycle after its edge, then set the next cycle's inputs
    while (cycle < cycles_max) begin
      @(negedge clk);
      ready_now = engine_ready[engine];
      step_engine();
      watch_turn(ready_now);
      check_cycle();
      plan_ready();
      drive_case();
      cycle++;
      if ((cycle % 100000) == 0) $display("tb_sched_turns: cycle %0d, %0d errors", cycle, errors);
    end
    report();
    $finish;
  end

endmodule
