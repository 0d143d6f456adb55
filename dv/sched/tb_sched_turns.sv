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
  localparam int ANGLE_CHARGE_MIN = 32;
  localparam int GRACE = 1024;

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

  // Tiles of 12 RX and 64 chirps, and the turn of head 1 in which the admission cases start
  localparam int SHORT_TILE_COST = 3072;
  localparam int ADMIT_TURN = 3;

  // Turn starts of the other heads that a case prints for the comparison with its baseline
  localparam int COMPARED_TURNS = 36;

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
  logic [ENGINES-1:0]                              count_ready;
  logic [ENGINES-1:0]                              decide_grant;
  logic [ENGINES-1:0][COST_W:0]                    decide_charge;
  logic [ENGINES-1:0][1:0]                         decide_head;
  logic [ENGINES-1:0]                              grant_valid_q;
  logic [ENGINES-1:0][HEAD_W-1:0]                  grant_head_q;
  logic [ENGINES-1:0][COST_W-1:0]                  grant_cost_q;
  logic signed [ENGINES-1:0][NUM_HEADS-1:0][DEBT_W-1:0] debt;

  // Hold reports of the engine model
  logic                                            report_valid;
  logic [HEAD_W-1:0]                               report_head;
  logic signed [DEBT_W-1:0]                        report_delta;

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

  // Engine model: jobs in acceptance order, each working its estimate after the one before and
  // reported in its first cycle of work
  int                                              job_head[$];
  int                                              job_left[$];
  int                                              job_accepted[$];
  int                                              job_charge[$];
  bit                                              job_reported[$];
  int                                              charges[$];
  int                                              unreported[$];
  bit                                              empty_q;
  int                                              front_head_q;
  logic [ENGINES-1:0][NUM_HEADS-1:0]               wanted_set;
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
  int                                              turn_budget;
  int                                              turn_first_ready;
  int                                              turn_counted;
  int                                              turn_inherited;
  bit                                              turn_granted;
  longint                                          counted_total;
  int                                              turn_count[NUM_HEADS];
  int                                              turn_min[NUM_HEADS];
  int                                              turn_max[NUM_HEADS];
  int                                              prefix_max[NUM_HEADS];
  int                                              stalled_turns[NUM_HEADS];
  bit                                              turn_stalled;
  bit                                              turn_enabled;
  logic [NUM_HEADS-1:0]                            enable_at_end;
  logic [NUM_HEADS-1:0]                            member_at_end;
  bit                                              turn_shared;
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
  int                                              admit_at;
  int                                              admit_cycle;
  int                                              admit_timer;
  int                                              join_at;
  int                                              subject;
  int                                              subject_turns;
  int                                              joined_budget;
  int                                              compared;
  int                                              errors;
  int                                              checks;
  bit                                              ready_now;

  always #1 clk = !clk;

  // Apply the inputs planned in the previous cycle after the edge
  always @(posedge clk) begin
    head_member <= member_set;
    head_enable <= enable_set;
    job_wanted  <= wanted_set;
    ready_q     <= ready_set;
    empty_q     <= (unreported.size() == 0);
    front_head_q <= (unreported.size() == 0) ? -1 : unreported[0];
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    sfr_sched_dwrr #(
      .NUM_HEADS (NUM_HEADS),
      .COST_W    (COST_W),
      .DEFICIT_W (24),
      .BASE      ((e == DOPPLER) ? DOPPLER_BASE : ANGLE_BASE),
      .RESERVED  (1'b1),
      .SHARED_CHARGE_DISPATCH (e == DOPPLER),
      .CHARGE_MIN ((e == DOPPLER) ? 2 : ANGLE_CHARGE_MIN),
      .COUNT_FROM_READY (e == DOPPLER)
    ) u_dwrr (
      .clk           (clk),
      .rst_n         (rst_n),
      .head_member   (head_member),
      .head_enable   (head_enable),
      .job_ready     (job_ready[e]),
      .job_cost      (job_cost[e]),
      .weight        (weight[e]),
      .engine_ready  (engine_ready[e]),
      .count_ready   (count_ready[e]),
      .settle_valid  (report_valid && (engine == e)),
      .settle_head   (report_head),
      .settle_delta  (report_delta),
      .debt_out      (debt[e]),
      .decide_grant  (decide_grant[e]),
      .decide_charge (decide_charge[e]),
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

  // Only the engine under test is ever ready, and only it holds jobs
  assign engine_ready[DOPPLER] = ready_q && (engine == DOPPLER);
  assign engine_ready[ANGLE]   = ready_q && (engine == ANGLE);
  // The angle turn counts once the oldest unreported job is its own or none is left
  assign count_ready[DOPPLER] = 1'b0;
  assign count_ready[ANGLE]   = (engine == ANGLE)
                              && (empty_q || (front_head_q == int'(decide_head[ANGLE])));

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

  // Work the front job, report it in its first cycle of work, and take the accepted one
  task automatic step_engine();
    report_valid = 1'b0;
    if ((job_left.size() > 0) && (job_accepted[0] < cycle)) begin
      if (!job_reported[0]) begin
        job_reported[0] = 1'b1;
        report_valid    = 1'b1;
        report_head     = HEAD_W'(job_head[0]);
        // An angle item's engine time is at least the charge floor
        if ((engine == ANGLE) && (job_left[0] < ANGLE_CHARGE_MIN)) begin
          report_delta = DEBT_W'(ANGLE_CHARGE_MIN - job_charge[0]);
        end else begin
          report_delta = DEBT_W'(job_left[0] - job_charge[0]);
        end
      end
      job_left[0]--;
      if (job_left[0] == 0) begin
        void'(job_head.pop_front());
        void'(job_left.pop_front());
        void'(job_accepted.pop_front());
        void'(job_charge.pop_front());
        void'(job_reported.pop_front());
      end
    end
    if (grant_valid_q[engine]) begin
      job_head.push_back(int'(grant_head_q[engine]));
      job_left.push_back(int'(grant_cost_q[engine]));
      job_accepted.push_back(cycle);
      job_charge.push_back(charges.pop_front());
      job_reported.push_back(1'b0);
    end
  endtask

  // Count the jobs between their decision and their report after this cycle, as the
  // scheduler's queue of charges does
  task automatic count_jobs();
    if (report_valid) void'(unreported.pop_front());
    if (decide_grant[engine]) begin
      charges.push_back(int'(decide_charge[engine]));
      unreported.push_back(int'(decide_head[engine]));
    end
  endtask

  // Decide whether this cycle counts: every cycle from the turn's first cycle with the engine
  // ready for the Doppler engine, and with no other head's job left unreported for the angle
  // engine
  function automatic bit counted_now(bit ready, int h);
    if (turn_counted > 0) return 1'b1;
    if (engine == DOPPLER) return ready;
    return empty_q || (front_head_q == h);
  endfunction

  // Ready of the next cycle, low while the engine has no room or is stalled
  task automatic plan_ready();
    int room;
    room = (engine == DOPPLER) ? ROOM_DOPPLER : ROOM_ANGLE;
    ready_set = (job_left.size() < room) && !((cycle + 1 >= stall_begin) && (cycle + 1 < stall_end));
  endtask

  // Record a turn at its start, and check it at its end
  task automatic watch_turn(bit ready);
    int h;
    bit counted;
    h = turn_now();
    if (cycle == turn_start) begin
      turn_head        = h;
      turn_load        = timer_now();
      turn_budget      = budget_now();
      turn_first_ready = -1;
      turn_counted     = 0;
      turn_inherited   = 0;
      turn_granted     = 1'b0;
      turn_stalled     = 1'b0;
      turn_enabled     = head_enable[h] || enable_at_end[h];
      turn_shared      = (member_at_end & ~(NUM_HEADS'(1) << h)) != '0;

      // Stall the engine inside the chosen heads' turns
      foreach (stall_heads[i]) begin
        if ((stall_heads[i] == h) && head_member[h]) begin
          stall_begin = cycle + stall_offset;
          stall_end   = cycle + stall_offset + stall_length;
        end
      end

      // Print the other heads' turn starts for the comparison with the baseline run
      if ((subject >= 0) && (h != subject) && head_member[h] && (compared < COMPARED_TURNS)
          && (admit_cycle >= 0) && (cycle >= admit_cycle)) begin
        compared++;
        $display("TURN_START %0d %0d %0d", h, cycle, counted_total);
      end
    end
    counted = counted_now(ready, h);
    if (counted) begin
      turn_counted++;
      counted_total++;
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
      // A turn's first dispatch after its first GRACE counted cycles fits in the cycles left
      if (turn_shared && !turn_granted && (turn_counted - int'(counted) >= GRACE)) begin
        check((timer_now() >= int'(job_cost[engine][h]) + 2)
              && (timer_now() >= ((engine == ANGLE) ? ANGLE_CHARGE_MIN : 2)), $sformatf(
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
    member_at_end = head_member;
  endtask

  task automatic end_turn(int h);
    int length;
    int overdraw;
    length   = cycle - turn_start + 1;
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
    // A turn is loaded with the whole quantum whatever the debt, and lasts exactly that many
    // counted cycles
    check(turn_counted == turn_load,
          $sformatf("turn of head %0d (enable %0b) lasts %0d cycles, %0d of them counted, loaded with %0d",
                    h, head_enable[h], length, turn_counted, turn_load));
    check(turn_load == quantum_now(h), $sformatf("turn of head %0d loaded with %0d, quantum %0d",
                                                 h, turn_load, quantum_now(h)));
    check((turn_budget >= 0) && (turn_budget <= turn_load), $sformatf(
          "turn of head %0d loaded with budget %0d and timer %0d", h, turn_budget, turn_load));

    // A head out of RUN owes nothing, so its turns are loaded with the whole budget
    if (!turn_enabled) begin
      check(turn_budget == turn_load, $sformatf(
            "turn of head %0d out of RUN loaded with budget %0d, timer %0d", h, turn_budget,
            turn_load));
    end
    turn_count[h]++;
    if ((h == subject) && (admit_cycle >= 0) && (cycle >= admit_cycle)) begin
      subject_turns++;
    end
    if ((join_at >= 0) && (h == 0) && (turn_start > join_at) && (joined_budget < 0)) begin
      joined_budget = turn_budget;
    end
    if (turn_stalled) stalled_turns[h]++;
    if (length < turn_min[h]) turn_min[h] = length;
    if (length > turn_max[h]) turn_max[h] = length;
    if (length - turn_counted > prefix_max[h]) prefix_max[h] = length - turn_counted;

    // The head's work left in the engine after a shared turn is at most the charged overdraw,
    // once the work that the engine held at the turn's first counted cycle is done, plus the two
    // cycles of a dispatch into an idle engine
    if ((engine == DOPPLER) && head_enable[h] && turn_shared) begin
      check(work_left(h) <= overdraw + turn_inherited + 2,
            $sformatf("head %0d leaves %0d cycles of work after its turn, overdraw %0d, %0d cycles of work held at its first counted cycle",
                      h, work_left(h), overdraw, turn_inherited));
    end
  endtask

  // Change head states at the chosen points of a case
  task automatic drive_case();
    // Head 1's first tile becomes admitted admit_at counted cycles into its turn, or before the
    // turn starts for the baseline
    if ((admit_at >= 0) && (admit_cycle < 0) && (turn_count[1] >= ADMIT_TURN - 1)) begin
      if ((admit_at == 0) && turn_over_now() && (turn_now() == 0)) begin
        admit_cycle = cycle + 1;
      end
      if ((admit_at > 0) && (turn_now() == 1) && (turn_first_ready >= 0)
          && (timer_now() == quantum_now(1) - admit_at + 1)) begin
        admit_cycle = cycle + 1;
      end
      if (admit_cycle >= 0) begin
        wanted_set[DOPPLER][1] = 1'b1;
        admit_timer = (admit_at == 0) ? quantum_now(1) : timer_now() - 1;
        $display("tb_sched_turns: cycle %0d, head 1's first tile admitted with %0d cycles left in its turn",
                 admit_cycle, admit_timer);
      end
    end

    // The baseline of the short tiles offers head 1 one tile per turn, from the turn's start to
    // its first dispatch
    if ((test_name == "short_tiles_base") && (admit_cycle >= 0) && (cycle >= admit_cycle)) begin
      if (turn_over_now() && (turn_now() == 0)) wanted_set[DOPPLER][1] = 1'b1;
      if (decide_grant[DOPPLER] && (decide_head[DOPPLER] == 2'd1)) wanted_set[DOPPLER][1] = 1'b0;
    end

    // Head 0 alone, with one tile per turn in the baseline and every tile in the debt case,
    // joined by head 1 at a fixed cycle
    if ((join_at >= 0) && (cycle + 1 < join_at) && (test_name == "join_base")) begin
      if (turn_over_now()) wanted_set[DOPPLER][0] = 1'b1;
      if (decide_grant[DOPPLER]) wanted_set[DOPPLER][0] = 1'b0;
    end
    if ((join_at >= 0) && (cycle + 1 == join_at)) begin
      member_set[1] = 1'b1;
      enable_set[1] = 1'b1;
      wanted_set[DOPPLER] = 4'b0011;
      admit_cycle = join_at;
      $display("tb_sched_turns: cycle %0d, head 1 joins head 0, whose running turn has budget %0d left",
               join_at, budget_now());
    end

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
      // The only member halts in the cycle after its third oversized dispatch, which its lone
      // turns do not charge to their budget
      if (decide_grant[ANGLE] && (grants[1] >= 3) && enable_set[1]) begin
        enable_set[1] = 1'b0;
        $display("tb_sched_turns: cycle %0d, head 1 halts with budget %0d", cycle + 1,
                 budget_now());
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
    wanted_set   = '1;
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
      "admit_base", "admit_100", "admit_4097": begin
        // Head 1 at Doppler weight 2 offers no tile until its first tile is admitted
        engine                 = DOPPLER;
        subject                = 1;
        weight[DOPPLER][1]     = 8'd2;
        wanted_set[DOPPLER][1] = 1'b0;
        admit_at               = (test_name == "admit_100") ? 100
                               : (test_name == "admit_4097") ? 4097 : 0;
      end
      "short_tiles", "short_tiles_base": begin
        // Head 1 at Doppler weight 1 with tiles of 3,072 cycles, charged 3,074
        engine                 = DOPPLER;
        subject                = 1;
        wanted_set[DOPPLER][1] = 1'b0;
        job_cost[DOPPLER][1]   = COST_W'(SHORT_TILE_COST);
        admit_at               = 0;
      end
      "join_debt", "join_base": begin
        // Head 0 alone until head 1 joins
        engine     = DOPPLER;
        subject    = 0;
        member_set = 4'b0001;
        enable_set = 4'b0001;
        wanted_set[DOPPLER] = (test_name == "join_base") ? 4'b0000 : 4'b0001;
        join_at    = 60000;
      end
      "halted_enable_write": begin
        engine       = DOPPLER;
        // The stall falls inside the turn: every tile is charged a whole quantum, so the engine
        // keeps a tile buffer free and the turn starts to count at once
        stall_heads  = '{3};
        stall_offset = 1000;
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
      "admit_base", "admit_100", "admit_4097": begin
        check(admit_cycle >= 0, "head 1's first tile was never admitted");
        check(compared == COMPARED_TURNS, $sformatf("only %0d turns of the other heads printed",
                                                    compared));
        // Every turn of head 1 after the admission takes two tiles
        check(grants[1] >= 2 * (subject_turns - 1), $sformatf(
              "head 1 dispatched %0d tiles in %0d turns from the admission on", grants[1],
              subject_turns));
      end
      "short_tiles", "short_tiles_base": begin
        check(compared == COMPARED_TURNS, $sformatf("only %0d turns of the other heads printed",
                                                    compared));
        if (test_name == "short_tiles") begin
          // Four tiles in every three turns, 4,096 engine cycles per turn
          check((grants[1] * 3 >= (subject_turns - 1) * 4) && (grants[1] * 3 <= (subject_turns + 2) * 4),
                $sformatf("head 1 dispatched %0d short tiles in %0d turns", grants[1], subject_turns));
        end else begin
          check(grants[1] <= subject_turns + 1, $sformatf(
                "head 1 dispatched %0d short tiles in %0d turns", grants[1], subject_turns));
        end
      end
      "join_debt", "join_base": begin
        check(compared == COMPARED_TURNS, $sformatf("only %0d turns of head 1 printed", compared));
        check(joined_budget == DOPPLER_BASE, $sformatf(
              "head 0's first shared turn loaded with budget %0d", joined_budget));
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
      check((turn_now() == 0) && (timer_now() == quantum_now(0)),
            $sformatf("after the join the round is at head %0d with %0d cycles", turn_now(),
                      timer_now()));
      joins_checked++;
    end

    // A head that rejoins starts its first turn with its whole quantum
    if ((test_name == "cut_idle") && (cycle == turn_start) && (turn_now() == 1) && (passes[1] >= 4)
        && head_member[1] && !rejoin_checked) begin
      rejoin_checked = 1'b1;
      check(timer_now() == quantum_now(1),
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
    wanted_set      = '0;
    empty_q         = 1'b1;
    front_head_q    = -1;
    report_valid    = 1'b0;
    report_head     = '0;
    report_delta    = '0;
    counted_total   = 0;
    admit_at        = -1;
    admit_cycle     = -1;
    admit_timer     = 0;
    join_at         = -1;
    subject         = -1;
    subject_turns   = 0;
    joined_budget   = -1;
    compared        = 0;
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
    member_at_end   = '0;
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
      count_jobs();
      plan_ready();
      drive_case();
      cycle++;
      if ((cycle % 100000) == 0) $display("tb_sched_turns: cycle %0d, %0d errors", cycle, errors);
    end
    report();
    $finish;
  end

endmodule
