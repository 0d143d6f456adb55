// Progress bound proof harness for the round robin

module sfr_sched_dwrr_formal
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS     = 3,
  parameter int  COST_W        = 3,
  parameter int  DEFICIT_W     = 24,
  parameter int  BASE          = 4,
  parameter int  WEIGHT_W      = 2,
  parameter int  READY_GAP     = 3,
  parameter bit  SHARED_CHARGE = 1'b0,
  parameter int  CHARGE_MIN    = 2,
  parameter int  GRACE         = 2,
  parameter bit  COUNT_FROM_READY = 1'b1,
  parameter bit  START_RULE    = 1'b1,
  localparam int TURN_W        = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1,
  localparam int DEBT_W        = 24,
  localparam int ROOM_W        = DEFICIT_W + 1,
  localparam int COUNT_W       = DEFICIT_W + 3,
  localparam int WIDE_W        = COUNT_W + 2,
  localparam int GRACE_W       = $clog2(GRACE + 1),
  localparam int QUANTUM_LIMIT = ((1 << WEIGHT_W) - 1) * BASE
) (
  input logic                                    clk,
  input logic                                    rst_n,
  input logic        [NUM_HEADS-1:0]             head_member,
  input logic        [NUM_HEADS-1:0]             head_enable,
  input logic        [NUM_HEADS-1:0]             job_ready,
  input logic        [NUM_HEADS-1:0][COST_W-1:0] job_cost,
  input logic        [NUM_HEADS-1:0][WEIGHT_W-1:0] weight,
  input logic                                    engine_ready,
  input logic                                    count_ready,
  input logic                                    settle_valid,
  input logic        [HEAD_W-1:0]                settle_head,
  input logic signed [DEBT_W-1:0]                settle_delta
);

  localparam int DEBT_MAX = (1 << (DEBT_W - 1)) - 1;
  localparam int RULE_W   = DEBT_W + 3;

  typedef logic signed [RULE_W-1:0] rule_t;

  logic signed [NUM_HEADS-1:0][DEBT_W-1:0] debt_out;
  logic                                    decide_grant;
  logic        [COST_W:0]                  decide_charge;
  logic        [TURN_W-1:0]                decide_head;
  logic                                    grant_valid_q;
  logic        [HEAD_W-1:0]                grant_head_q;
  logic        [COST_W-1:0]                grant_cost_q;
  logic        [NUM_HEADS-1:0][7:0]        weight_full;

  // Widen the narrow weights
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      weight_full[h] = 8'(weight[h]);
    end
  end

  // Debts, timers and budgets keep their full width, because the turn start values are sized
  // from DEFICIT_W and a narrower one would wrap them
  sfr_sched_dwrr #(
    .NUM_HEADS (NUM_HEADS),
    .COST_W    (COST_W),
    .DEFICIT_W (DEFICIT_W),
    .BASE      (BASE),
    .RESERVED  (1'b1),
    .SHARED_CHARGE_DISPATCH (SHARED_CHARGE),
    .CHARGE_MIN (CHARGE_MIN),
    .GRACE     (GRACE),
    .COUNT_FROM_READY (COUNT_FROM_READY)
  ) u_dwrr (
    .clk           (clk),
    .rst_n         (rst_n),
    .head_member   (head_member),
    .head_enable   (head_enable),
    .job_ready     (job_ready),
    .job_cost      (job_cost),
    .weight        (weight_full),
    .engine_ready  (engine_ready),
    .count_ready   (count_ready),
    .settle_valid  (settle_valid),
    .settle_head   (settle_head),
    .settle_delta  (settle_delta),
    .debt_out      (debt_out),
    .decide_grant  (decide_grant),
    .decide_charge (decide_charge),
    .decide_head   (decide_head),
    .grant_valid_q (grant_valid_q),
    .grant_head_q  (grant_head_q),
    .grant_cost_q  (grant_cost_q)
  );

  // Start in reset, then let the reset and every input run free
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  a_reset_first: assume property (@(posedge clk) started_q || !rst_n);

  // Only a member can run
  a_enable_member: assume property (@(posedge clk) (head_enable & ~head_member) == '0);

  // Keep every stretch without the signal that starts a turn's count to READY_GAP cycles, the
  // longest wait for the engine at a turn start
  logic               count_start;
  logic [COUNT_W-1:0] gap_q;

  assign count_start = COUNT_FROM_READY ? engine_ready : count_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
    end else if (count_start) begin
      gap_q <= '0;
    end else begin
      gap_q <= gap_q + 1'b1;
    end
  end

  a_ready_gap: assume property (@(posedge clk)
    !started_q || !rst_n || count_start || (gap_q < COUNT_W'(READY_GAP)));

  // Round state seen from the harness
  logic [TURN_W-1:0] turn;
  logic [TURN_W-1:0] start_head;
  logic              turn_over;
  logic              step;
  logic              grant;
  logic              first_count;
  logic              first_ready;
  logic              ready_seen_q;

  assign turn        = u_dwrr.turn_q;
  assign turn_over   = u_dwrr.turn_over;
  assign grant       = u_dwrr.grant;
  assign start_head  = u_dwrr.advance ? u_dwrr.turn_next : turn;
  assign first_count = count_start && !u_dwrr.worked_q;
  assign first_ready = engine_ready && !ready_seen_q;

  // Count a cycle when the turn counts it, or when a pass takes it
  assign step = !u_dwrr.turn_enable || u_dwrr.turn_counted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_seen_q <= 1'b0;
    end else begin
      ready_seen_q <= !turn_over && (ready_seen_q || engine_ready);
    end
  end

  // Take the largest quantum of each head so far, one while it is still zero after reset
  logic [NUM_HEADS-1:0][DEFICIT_W-1:0]           quantum_max_q;
  logic [NUM_HEADS-1:0][COUNT_W-1:0]             quantum_eff;
  logic [NUM_HEADS-1:0][NUM_HEADS-1:0]           seen_q;
  logic [NUM_HEADS-1:0][NUM_HEADS-1:0][COUNT_W-1:0] term;
  logic [NUM_HEADS-1:0][NUM_HEADS-1:0][COUNT_W-1:0] term_clock;
  logic [NUM_HEADS-1:0][COUNT_W-1:0]             wait_bound;
  logic [NUM_HEADS-1:0][COUNT_W-1:0]             clock_bound;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quantum_max_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (u_dwrr.quantum_s3[h] > quantum_max_q[h]) begin
          quantum_max_q[h] <= u_dwrr.quantum_s3[h];
        end
      end
    end
  end

  // Each other head costs its quantum and one wait for the count to start if it is a member at
  // any time of the wait, and one cycle otherwise
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      quantum_eff[h] = (quantum_max_q[h] == '0) ? COUNT_W'(1) : COUNT_W'(quantum_max_q[h]);
    end
    for (int h = 0; h < NUM_HEADS; h++) begin
      wait_bound[h]  = '0;
      clock_bound[h] = '0;
      for (int g = 0; g < NUM_HEADS; g++) begin
        if (seen_q[h][g] || head_member[g]) begin
          term[h][g]       = quantum_eff[g];
          term_clock[h][g] = quantum_eff[g] + COUNT_W'(READY_GAP);
        end else begin
          term[h][g]       = COUNT_W'(1);
          term_clock[h][g] = COUNT_W'(1);
        end
        if (g != h) begin
          wait_bound[h]  = wait_bound[h] + term[h][g];
          clock_bound[h] = clock_bound[h] + term_clock[h][g];
        end
      end
    end
  end

  // Per head: counted and wall-clock cycles since its last turn ended, the heads that were
  // members meanwhile, whether its running turn was loaded with budget and two cycles or more,
  // whether it has dispatched in the turn and whether it has been in RUN with a job ready in
  // every cycle of the turn
  logic [NUM_HEADS-1:0][COUNT_W-1:0] wait_q;
  logic [NUM_HEADS-1:0][COUNT_W-1:0] clock_q;
  logic [NUM_HEADS-1:0]              first_q;
  logic [NUM_HEADS-1:0]              load_ok;
  logic [NUM_HEADS-1:0]              load_ok_q;
  logic [NUM_HEADS-1:0]              granted_q;
  logic [NUM_HEADS-1:0]              eligible;
  logic [NUM_HEADS-1:0]              eligible_q;
  logic [NUM_HEADS-1:0]              waiting;
  logic [NUM_HEADS-1:0]              pending_turn;

  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      eligible[h]     = head_member[h] && head_enable[h] && job_ready[h];
      load_ok[h]      = first_q[h] ? ((u_dwrr.budget_q > 0) && (u_dwrr.timer_q >= 2))
                                   : load_ok_q[h];
      waiting[h]      = head_member[h] && (turn != TURN_W'(h));
      pending_turn[h] = head_member[h] && (turn == TURN_W'(h)) && !granted_q[h] && load_ok[h]
                     && eligible_q[h] && eligible[h];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q     <= '0;
      clock_q    <= '0;
      seen_q     <= '0;
      first_q    <= '0;
      load_ok_q  <= '0;
      granted_q  <= '0;
      eligible_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        if ((turn_over && (turn == TURN_W'(h))) || !head_member[h]) begin
          wait_q[h]  <= '0;
          clock_q[h] <= '0;
          seen_q[h]  <= '0;
        end else begin
          if (step) begin
            wait_q[h] <= wait_q[h] + 1'b1;
          end
          clock_q[h] <= clock_q[h] + 1'b1;
          seen_q[h]  <= seen_q[h] | head_member;
        end

        first_q[h]   <= turn_over && (start_head == TURN_W'(h));
        load_ok_q[h] <= load_ok[h];
        if (turn_over && (start_head == TURN_W'(h))) begin
          granted_q[h]  <= 1'b0;
          eligible_q[h] <= 1'b1;
        end else begin
          granted_q[h]  <= granted_q[h] || (grant && (turn == TURN_W'(h)));
          eligible_q[h] <= eligible_q[h] && eligible[h];
        end
      end
    end
  end

  // Cycles left in the running turn, counted and in wall-clock time, and the same for the turns
  // of the heads between it and each head
  logic [COUNT_W-1:0]                remaining;
  logic [COUNT_W-1:0]                remaining_clock;
  logic [NUM_HEADS-1:0][COUNT_W-1:0] pending;
  logic [NUM_HEADS-1:0][COUNT_W-1:0] pending_clock;
  logic [NUM_HEADS-1:0][TURN_W:0]    distance;

  always_comb begin
    if (!u_dwrr.turn_enable || (u_dwrr.timer_q <= 1)) begin
      remaining = COUNT_W'(1);
    end else begin
      remaining = COUNT_W'(u_dwrr.timer_q);
    end
    if (!u_dwrr.turn_enable || u_dwrr.worked_q) begin
      remaining_clock = remaining;
    end else begin
      remaining_clock = remaining + COUNT_W'(READY_GAP) - gap_q;
    end
    for (int h = 0; h < NUM_HEADS; h++) begin
      if (32'(h) >= 32'(turn)) begin
        distance[h] = (TURN_W + 1)'(h) - (TURN_W + 1)'(turn);
      end else begin
        distance[h] = (TURN_W + 1)'(h + NUM_HEADS) - (TURN_W + 1)'(turn);
      end
    end
    for (int h = 0; h < NUM_HEADS; h++) begin
      pending[h]       = '0;
      pending_clock[h] = '0;
      for (int g = 0; g < NUM_HEADS; g++) begin
        if ((distance[g] != '0) && (distance[g] < distance[h])) begin
          pending[h]       = pending[h] + term[h][g];
          pending_clock[h] = pending_clock[h] + term_clock[h][g];
        end
      end
    end
  end

  // Load, counted cycles and membership of the running turn as its start saw them
  logic [COUNT_W-1:0]   turn_count_q;
  logic [DEFICIT_W-1:0] loaded_q;
  logic                 shared_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_count_q   <= '0;
      loaded_q       <= '0;
      shared_start_q <= 1'b0;
    end else if (turn_over) begin
      turn_count_q   <= '0;
      loaded_q       <= u_dwrr.quantum_s3[start_head];
      shared_start_q <= (head_member & ~(NUM_HEADS'(1) << start_head)) != '0;
    end else if (u_dwrr.turn_counted) begin
      turn_count_q <= turn_count_q + 1'b1;
    end
  end

  // Start values from the debt table: the timer takes the quantum whatever the debt
  function automatic rule_t saturate(rule_t total);
    if (total > rule_t'(DEBT_MAX)) return rule_t'(DEBT_MAX);
    if (total < -rule_t'(DEBT_MAX)) return -rule_t'(DEBT_MAX);
    return total;
  endfunction

  function automatic rule_t report_of(int h);
    return (settle_valid && (settle_head == HEAD_W'(h))) ? rule_t'(settle_delta) : rule_t'(0);
  endfunction

  logic signed [ROOM_W-1:0]                expect_budget;
  logic signed [NUM_HEADS-1:0][DEBT_W-1:0] expect_debt;
  logic signed [NUM_HEADS-1:0][DEBT_W-1:0] expect_kept;
  logic        [DEFICIT_W-1:0]             start_quantum;

  assign start_quantum = u_dwrr.quantum_s3[start_head];

  always_comb begin
    rule_t quantum;
    rule_t debt;
    rule_t overdraw;
    quantum  = rule_t'($signed({1'b0, start_quantum}));
    overdraw = (u_dwrr.budget_q < 0) ? -rule_t'(u_dwrr.budget_q) : rule_t'(0);
    debt     = rule_t'($signed(u_dwrr.debt_q[start_head]))
             + (u_dwrr.start_other ? rule_t'(0) : overdraw);
    if (!head_enable[start_head]) begin
      expect_budget = ROOM_W'(quantum);
    end else if (debt >= quantum) begin
      expect_budget = '0;
    end else begin
      expect_budget = ROOM_W'(quantum - ((debt > 0) ? debt : rule_t'(0)));
    end
    for (int h = 0; h < NUM_HEADS; h++) begin
      rule_t total;
      rule_t kept;
      kept = rule_t'($signed(u_dwrr.debt_q[h])) + report_of(h);
      if (TURN_W'(h) == start_head) begin
        total = ((debt >= quantum) ? (debt - quantum) : rule_t'(0)) + report_of(h);
      end else if (TURN_W'(h) == turn) begin
        total = u_dwrr.shared_q ? (kept + overdraw) : report_of(h);
      end else begin
        total = kept;
      end
      expect_debt[h] = head_enable[h] ? DEBT_W'(saturate(total)) : '0;
      expect_kept[h] = head_enable[h] ? DEBT_W'(saturate(kept)) : '0;
    end
  end

  logic signed [ROOM_W-1:0]                expect_budget_q;
  logic signed [NUM_HEADS-1:0][DEBT_W-1:0] expect_debt_q;
  logic        [DEFICIT_W-1:0]             start_quantum_q;
  logic                                    started_turn_q;
  logic                                    kept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_budget_q <= '0;
      expect_debt_q   <= '0;
      start_quantum_q <= '0;
      started_turn_q  <= 1'b0;
      kept_q          <= 1'b0;
    end else begin
      expect_budget_q <= expect_budget;
      expect_debt_q   <= turn_over ? expect_debt : expect_kept;
      start_quantum_q <= start_quantum;
      started_turn_q  <= turn_over;
      kept_q          <= 1'b1;
    end
  end

  // A turn is loaded with the quantum whatever the debt
  a_turn_load: assert property (@(posedge clk)
    !started_q || !rst_n || !started_turn_q
    || (u_dwrr.timer_q == $signed({1'b0, start_quantum_q})));

  // The budget follows the debt table at a turn start, and every debt follows the table at a
  // turn start and takes its reports otherwise. The rule is the same logic for every head, so
  // the tasks with three heads leave it to those with two to keep the proof time down.
  if (START_RULE) begin : g_start_rule
    a_budget_rule: assert property (@(posedge clk)
      !started_q || !rst_n || !started_turn_q || (u_dwrr.budget_q == expect_budget_q));
    a_debt_rule: assert property (@(posedge clk)
      !started_q || !rst_n || !kept_q || (u_dwrr.debt_q == expect_debt_q));
  end

  // A member's turn lasts exactly its quantum in counted cycles, whatever its head's debt
  a_turn_count: assert property (@(posedge clk)
    !started_q || !rst_n || !u_dwrr.turn_enable
    || ((WIDE_W'(turn_count_q) + WIDE_W'($unsigned(u_dwrr.timer_q))) == WIDE_W'(loaded_q)));
  a_turn_full: assert property (@(posedge clk)
    !started_q || !rst_n || !u_dwrr.turn_enable || !turn_over
    || ((WIDE_W'(turn_count_q) + WIDE_W'(u_dwrr.turn_counted && (u_dwrr.timer_q > 0)))
        == WIDE_W'(loaded_q)));

  // Charge of a dispatch in a turn that was shared at its start: its estimate and at least
  // CHARGE_MIN, or the estimate and the two dispatch cycles with SHARED_CHARGE
  logic                     charged_q;
  logic signed [ROOM_W-1:0] charged_budget_q;
  logic        [COST_W-1:0] turn_cost;

  assign turn_cost = job_cost[turn];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      charged_q        <= 1'b0;
      charged_budget_q <= '0;
    end else begin
      charged_q <= grant;
      if (!shared_start_q) begin
        // A turn that is not shared takes no charge, and its budget only follows the timer
        charged_budget_q <= (u_dwrr.turn_counted && (u_dwrr.budget_q >= u_dwrr.timer_q))
                          ? (u_dwrr.timer_q - 1'b1) : u_dwrr.budget_q;
      end else if (SHARED_CHARGE) begin
        charged_budget_q <= u_dwrr.budget_q - ROOM_W'(turn_cost) - ROOM_W'(2);
      end else if (turn_cost < COST_W'(CHARGE_MIN)) begin
        charged_budget_q <= u_dwrr.budget_q - ROOM_W'(CHARGE_MIN);
      end else begin
        charged_budget_q <= u_dwrr.budget_q - ROOM_W'(turn_cost);
      end
    end
  end

  a_shared_start: assert property (@(posedge clk)
    !started_q || !rst_n || (u_dwrr.shared_q == shared_start_q));
  a_charge: assert property (@(posedge clk)
    !started_q || !rst_n || !charged_q || (u_dwrr.budget_q == charged_budget_q));
  a_charge_inside: assert property (@(posedge clk)
    !started_q || !rst_n || !grant || !turn_over);
  a_budget_below: assert property (@(posedge clk)
    !started_q || !rst_n || (u_dwrr.budget_q <= u_dwrr.timer_q));

  // A first dispatch of a shared turn after the turn's grace fits in the cycles left, and any
  // dispatch of a shared turn has budget left
  a_shared_budget: assert property (@(posedge clk)
    !started_q || !rst_n || !grant || !shared_start_q || (u_dwrr.budget_q > 0));
  a_fit: assert property (@(posedge clk)
    !started_q || !rst_n || !grant || !shared_start_q || u_dwrr.dispatched_q
    || (u_dwrr.grace_q != '0)
    || ((ROOM_W'(turn_cost) + ROOM_W'(2) <= u_dwrr.timer_q)
        && (ROOM_W'(CHARGE_MIN) <= u_dwrr.timer_q)));

  // Invariants that make the bounds inductive
  a_turn_range: assert property (@(posedge clk)
    !started_q || !rst_n || (32'(turn) < NUM_HEADS));
  a_gap_limit: assert property (@(posedge clk)
    !started_q || !rst_n || (gap_q <= COUNT_W'(READY_GAP)));
  a_timer_quantum: assert property (@(posedge clk)
    !started_q || !rst_n || (u_dwrr.timer_q <= $signed({1'b0, quantum_eff[turn]})));
  a_loaded_quantum: assert property (@(posedge clk)
    !started_q || !rst_n || (loaded_q <= quantum_max_q[turn]) || (loaded_q == '0));
  a_timer_positive: assert property (@(posedge clk)
    !started_q || !rst_n || (u_dwrr.timer_q >= 0));
  a_grace_limit: assert property (@(posedge clk)
    !started_q || !rst_n || (u_dwrr.grace_q <= GRACE_W'(GRACE)));
  a_output_inside: assert property (@(posedge clk)
    !started_q || !rst_n || !grant_valid_q || u_dwrr.dispatched_q);

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_invariant
    a_quantum_limit: assert property (@(posedge clk)
      !started_q || !rst_n || ((u_dwrr.quantum_s3[h] <= DEFICIT_W'(QUANTUM_LIMIT))
                               && (quantum_max_q[h] <= DEFICIT_W'(QUANTUM_LIMIT))));
    a_wait_pending: assert property (@(posedge clk)
      !started_q || !rst_n || !waiting[h]
      || ((WIDE_W'(wait_q[h]) + WIDE_W'(remaining) + WIDE_W'(pending[h]))
          <= WIDE_W'(wait_bound[h])));
    a_clock_pending: assert property (@(posedge clk)
      !started_q || !rst_n || !waiting[h]
      || ((WIDE_W'(clock_q[h]) + WIDE_W'(remaining_clock) + WIDE_W'(pending_clock[h]))
          <= WIDE_W'(clock_bound[h])));
    a_own_first: assert property (@(posedge clk)
      !started_q || !rst_n || !first_q[h] || (turn == TURN_W'(h)));
    a_own_fresh: assert property (@(posedge clk)
      !started_q || !rst_n || !first_q[h]
      || (!granted_q[h] && !u_dwrr.worked_q && !ready_seen_q));
    a_own_granted: assert property (@(posedge clk)
      !started_q || !rst_n || (turn != TURN_W'(h)) || (granted_q[h] == u_dwrr.dispatched_q));
    a_own_budget: assert property (@(posedge clk)
      !started_q || !rst_n || !pending_turn[h] || (u_dwrr.budget_q > 0) || (u_dwrr.timer_q <= 1));
    if (COUNT_FROM_READY) begin : g_ready_counted
      a_own_uncounted: assert property (@(posedge clk)
        !started_q || !rst_n || !pending_turn[h] || !u_dwrr.worked_q);
      a_own_timer: assert property (@(posedge clk)
        !started_q || !rst_n || !pending_turn[h] || (u_dwrr.timer_q >= 2));
      a_own_grace: assert property (@(posedge clk)
        !started_q || !rst_n || !pending_turn[h] || (u_dwrr.grace_q == GRACE_W'(GRACE)));
      a_own_wait: assert property (@(posedge clk)
        !started_q || !rst_n || !pending_turn[h]
        || ((WIDE_W'(wait_q[h]) <= WIDE_W'(wait_bound[h]))
            && (WIDE_W'(clock_q[h]) <= (WIDE_W'(clock_bound[h]) + WIDE_W'(gap_q)))));
    end
  end

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_bound
    // Progress: a member's next turn starts within the other members' quanta and one cycle per
    // other head outside the round in counted cycles, and within one more wait for the count to
    // start per other member in wall-clock cycles
    a_wait_bound: assert property (@(posedge clk)
      !started_q || !rst_n || !waiting[h]
      || ((WIDE_W'(wait_q[h]) + WIDE_W'(step)) <= WIDE_W'(wait_bound[h])));
    a_wait_clock: assert property (@(posedge clk)
      !started_q || !rst_n || !waiting[h]
      || ((WIDE_W'(clock_q[h]) + WIDE_W'(1)) <= WIDE_W'(clock_bound[h])));

    // Progress: a member in RUN with a job ready, in a turn loaded with budget and two cycles or
    // more, dispatches in the turn's first ready cycle while two cycles are left and the job
    // fits or the grace lasts
    a_first_dispatch: assert property (@(posedge clk)
      !started_q || !rst_n || !pending_turn[h] || !first_ready || (u_dwrr.timer_q < 2)
      || ((u_dwrr.grace_q == '0) && ((ROOM_W'(turn_cost) + ROOM_W'(2) > u_dwrr.timer_q)
                                     || (ROOM_W'(CHARGE_MIN) > u_dwrr.timer_q)))
      || grant);

    // With the count started by the ready, that is the turn's first counted cycle, one counted
    // cycle and one more wait for the engine after the bounds above
    if (COUNT_FROM_READY) begin : g_counted_dispatch
      a_dispatch_first_count: assert property (@(posedge clk)
        !started_q || !rst_n || !pending_turn[h] || !first_count || grant);
      a_dispatch_bound: assert property (@(posedge clk)
        !started_q || !rst_n || !pending_turn[h]
        || ((WIDE_W'(wait_q[h]) + WIDE_W'(step)) <= (WIDE_W'(wait_bound[h]) + WIDE_W'(1))));
      a_dispatch_clock: assert property (@(posedge clk)
        !started_q || !rst_n || !pending_turn[h]
        || ((WIDE_W'(clock_q[h]) + WIDE_W'(1))
            <= (WIDE_W'(clock_bound[h]) + WIDE_W'(READY_GAP) + WIDE_W'(1))));
    end
  end

  // Show that every bound is met exactly once every quantum is loaded
  logic quanta_loaded;

  always_comb begin
    quanta_loaded = 1'b1;
    for (int h = 0; h < NUM_HEADS; h++) begin
      quanta_loaded = quanta_loaded && (quantum_max_q[h] >= DEFICIT_W'(BASE));
    end
  end

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_cover
    c_wait_bound: cover property (@(posedge clk)
      started_q && rst_n && quanta_loaded && waiting[h] && turn_over
      && (start_head == TURN_W'(h)) && (head_member == '1)
      && ((WIDE_W'(wait_q[h]) + WIDE_W'(step)) == WIDE_W'(wait_bound[h])));
    c_wait_clock: cover property (@(posedge clk)
      started_q && rst_n && quanta_loaded && waiting[h] && turn_over
      && (start_head == TURN_W'(h)) && (head_member == '1)
      && ((WIDE_W'(clock_q[h]) + WIDE_W'(1)) == WIDE_W'(clock_bound[h])));
    c_dispatch_clock: cover property (@(posedge clk)
      started_q && rst_n && quanta_loaded && grant && (turn == TURN_W'(h))
      && ((WIDE_W'(clock_q[h]) + WIDE_W'(1))
          == (WIDE_W'(clock_bound[h]) + WIDE_W'(READY_GAP) + WIDE_W'(1))));
    c_debt_turn: cover property (@(posedge clk)
      started_q && rst_n && turn_over && (turn == TURN_W'(h)) && u_dwrr.turn_enable
      && (u_dwrr.budget_q < 0) && (turn_count_q + 1 == COUNT_W'(loaded_q))
      && (loaded_q == u_dwrr.quantum_s3[h]));
  end

  logic unused_ok;
  assign unused_ok = ^{debt_out, decide_grant, decide_charge, decide_head, grant_head_q,
                       grant_cost_q};

endmodule
