// Weighted round robin for one engine class

module sfr_sched_dwrr
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX,
  parameter int COST_W    = 16,
  parameter int DEFICIT_W = 24,
  parameter int BASE      = 4096,
  parameter bit RESERVED  = 1'b1,
  parameter bit SHARED_CHARGE_DISPATCH = 1'b0,
  parameter int CHARGE_MIN = 2,
  parameter int GRACE      = 1024,
  parameter bit COUNT_FROM_READY = 1'b1,
  localparam int TURN_W   = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1,
  localparam int DEBT_W   = 24,
  localparam int CHARGE_W = COST_W + 1,
  localparam int GRACE_W  = $clog2(GRACE + 1)
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic [NUM_HEADS-1:0]                head_member,
  input  logic [NUM_HEADS-1:0]                head_enable,
  input  logic [NUM_HEADS-1:0]                job_ready,
  input  logic [NUM_HEADS-1:0][COST_W-1:0]    job_cost,
  input  logic [NUM_HEADS-1:0][7:0]           weight,
  input  logic                                engine_ready,
  input  logic                                count_ready,
  input  logic                                settle_valid,
  input  logic [HEAD_W-1:0]                   settle_head,
  input  logic signed [DEBT_W-1:0]            settle_delta,
  output logic signed [NUM_HEADS-1:0][DEBT_W-1:0] debt_out,
  output logic                                decide_grant,
  output logic [CHARGE_W-1:0]                 decide_charge,
  output logic [TURN_W-1:0]                   decide_head,
  output logic                                grant_valid_q,
  output logic [HEAD_W-1:0]                   grant_head_q,
  output logic [COST_W-1:0]                   grant_cost_q
);

  // A dispatch takes two cycles of the turn, the decision and the valid, so a turn fits a job
  // only with two cycles left beyond its cost. The budget is charged the cost alone, because a
  // backlogged engine overlaps both cycles with earlier work, and at least CHARGE_MIN, because no
  // head dispatches faster than the engine takes its jobs. With SHARED_CHARGE_DISPATCH a turn
  // that starts with another member charges the cost and the two cycles, so a full-size job
  // spends a whole base quantum and the turn never overdraws by a second one.
  localparam int DISPATCH_CYCLES = 2;
  localparam int DEBT_MAX = (1 << (DEBT_W - 1)) - 1;
  localparam int ROOM_W = DEFICIT_W + 1;

  typedef logic signed [DEBT_W-1:0] debt_t;

  logic [TURN_W-1:0]                   turn_q;
  logic [TURN_W-1:0]                   turn_next;
  logic [NUM_HEADS-1:0][7:0]           weight_s1;
  logic [NUM_HEADS-1:0][DEFICIT_W-1:0] product_s2;
  logic [NUM_HEADS-1:0][DEFICIT_W-1:0] quantum_s3;
  logic                                decide;
  logic                                grant;
  logic                                advance;
  logic [DEFICIT_W-1:0]                turn_cost;
  logic                                turn_enable;
  logic                                turn_ready;
  logic                                turn_run;
  /* verilator lint_off UNUSEDSIGNAL */
  // The work-conserving variant leaves these to the bound checker alone
  logic                                turn_over;
  logic                                turn_counted;
  logic                                start_other;
  logic signed [ROOM_W-1:0]            timer_q;
  logic signed [ROOM_W-1:0]            budget_q;
  logic                                worked_q;
  logic                                dispatched_q;
  logic                                shared_q;
  logic [GRACE_W-1:0]                  grace_q;
  debt_t       [NUM_HEADS-1:0]         debt_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Quantum per head, a zero weight counts as one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_s1  <= '0;
      product_s2 <= '0;
      quantum_s3 <= '0;
    end else begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        weight_s1[h]  <= (weight[h] == 8'd0) ? 8'd1 : weight[h];
        product_s2[h] <= DEFICIT_W'(weight_s1[h]) * DEFICIT_W'(BASE);
        quantum_s3[h] <= product_s2[h];
      end
    end
  end

  assign turn_cost   = DEFICIT_W'(job_cost[turn_q]);
  assign turn_enable = head_member[turn_q];
  assign turn_run    = head_enable[turn_q];
  assign turn_ready  = job_ready[turn_q];

  // No decision while a grant is on the output, so grants are at least two cycles apart
  assign decide = !grant_valid_q;

  // Next head in the round, which rests at head 0 while it has no member
  // Resting keeps the phase of the first turns after an enable independent of the cycle of
  // the enable, so that heads enabled together always start with the lowest member's turn.
  always_comb begin
    if (head_member == '0) begin
      turn_next = '0;
    end else if (turn_q == TURN_W'(NUM_HEADS - 1)) begin
      turn_next = '0;
    end else begin
      turn_next = turn_q + 1'b1;
    end
  end

  if (RESERVED) begin : g_timed
    // Wide enough that no sum below wraps
    localparam int SUM_W = DEBT_W + 3;

    typedef logic signed [SUM_W-1:0] sum_t;
    typedef logic signed [ROOM_W-1:0] room_t;

    logic signed [ROOM_W-1:0]   timer_next;
    logic signed [ROOM_W-1:0]   timer_after;
    logic signed [ROOM_W-1:0]   budget_next;
    logic signed [ROOM_W-1:0]   budget_after;
    logic signed [ROOM_W-1:0]   budget_idle;
    logic                       worked_next;
    logic                       dispatched_next;
    logic                       shared_next;
    logic [GRACE_W-1:0]         grace_next;
    debt_t      [NUM_HEADS-1:0] debt_next;
    logic                       turn_solo;
    logic                       restart;
    logic [TURN_W-1:0]          start_head;
    logic                       timer_low;
    logic                       timer_out;
    logic                       budget_at_timer;
    logic                       cost_fits;

    // Debt terms of every head, from registers
    sum_t       [NUM_HEADS-1:0] report_delta;
    sum_t       [NUM_HEADS-1:0] debt_kept;
    room_t      [NUM_HEADS-1:0] start_budget;
    sum_t       [NUM_HEADS-1:0] start_debt;

    // Turn head terms, from registers
    sum_t                       turn_debt;
    sum_t                       turn_report;
    sum_t                       turn_quantum;
    sum_t                       end_debt;
    sum_t                       end_over;
    room_t                      restart_budget;
    sum_t                       restart_debt;
    debt_t                      turn_debt_next;

    // Dispatch terms with the job cost
    sum_t                       cost_sum;
    sum_t                       timer_room;
    logic signed [ROOM_W-1:0]   budget_room;
    logic signed [ROOM_W-1:0]   budget_cost;
    logic signed [ROOM_W-1:0]   budget_min;
    logic signed [ROOM_W-1:0]   budget_full;
    logic                       cost_short;
    logic                       charge_full;
    logic signed [ROOM_W-1:0]   dispatch_budget;

    // Start values of the next turn
    logic signed [ROOM_W-1:0]   next_length;
    logic signed [ROOM_W-1:0]   next_budget;

    function automatic debt_t saturate(sum_t total);
      if (total > SUM_W'(DEBT_MAX)) begin
        return DEBT_W'(DEBT_MAX);
      end else if (total < -SUM_W'(DEBT_MAX)) begin
        return -DEBT_W'(DEBT_MAX);
      end else begin
        return DEBT_W'(total);
      end
    endfunction

    assign turn_solo = (head_member == (NUM_HEADS'(1) << turn_q));

    // Count from the turn's first cycle with the engine ready, or with count_ready, on
    assign turn_counted = (COUNT_FROM_READY ? engine_ready : count_ready) || worked_q;

    // Compare the timer ahead of the count so that count_ready only selects
    assign timer_low   = (timer_q <= 1);
    assign timer_out   = (timer_q <= 0);
    assign timer_after = turn_counted ? (timer_q - 1'b1) : timer_q;

    // Take the turn head's terms
    assign turn_debt    = SUM_W'(debt_q[turn_q]);
    assign turn_report  = report_delta[turn_q];
    assign turn_quantum = SUM_W'(quantum_s3[turn_q]);

    // Check the job against the cycles left in the turn
    // A first dispatch after the turn's grace must fit in the turn, so that a job admitted late
    // does not overrun it by more than the grace. The job cost arrives late, through the turn
    // head's select and its admission, so it meets operands formed from registers alone, one
    // comparator before the grant and one subtractor before the budget.
    assign cost_sum   = SUM_W'(turn_cost);
    assign timer_room = SUM_W'(timer_q) - SUM_W'(DISPATCH_CYCLES);
    assign cost_fits  = ((cost_sum <= timer_room) && (timer_q >= ROOM_W'(CHARGE_MIN)))
                        || dispatched_q || (grace_q != '0);

    // Charge the budget max(cost, CHARGE_MIN), or cost + 2 in a shared turn, with every
    // difference formed beside the compare
    assign cost_short      = (turn_cost < DEFICIT_W'(CHARGE_MIN));
    assign budget_room     = budget_q - ROOM_W'(DISPATCH_CYCLES);
    assign budget_min      = budget_q - ROOM_W'(CHARGE_MIN);
    assign budget_cost     = budget_q - ROOM_W'(turn_cost);
    assign budget_full     = budget_room - ROOM_W'(turn_cost);
    assign charge_full     = SHARED_CHARGE_DISPATCH && shared_q;
    assign dispatch_budget = charge_full ? budget_full : (cost_short ? budget_min : budget_cost);

    always_comb begin
      if (charge_full) begin
        decide_charge = CHARGE_W'(job_cost[turn_q]) + CHARGE_W'(DISPATCH_CYCLES);
      end else if (cost_short) begin
        decide_charge = CHARGE_W'(CHARGE_MIN);
      end else begin
        decide_charge = CHARGE_W'(job_cost[turn_q]);
      end
    end

    // Dispatch while budget and two cycles are left and the job fits, run the timer down in
    // counted cycles
    // A turn that is not shared moves no other head's turns, so its budget neither limits nor
    // takes its dispatches and the head keeps its engine fed.
    always_comb begin
      grant     = 1'b0;
      turn_over = 1'b1;
      if (turn_enable) begin
        grant     = decide && engine_ready && turn_run && turn_ready && (timer_room >= 0)
                 && (!shared_q || ((budget_q > 0) && cost_fits));
        turn_over = turn_counted ? timer_low : timer_out;
      end
    end

    assign advance     = turn_over && !(turn_enable && turn_solo);
    // A turn that advances starts another head, unless the round has only one
    assign start_other = advance && (turn_next != turn_q);
    assign restart     = turn_over && !start_other;
    assign start_head  = start_other ? turn_next : turn_q;

    // Keep the budget at or below the timer
    assign budget_at_timer = (budget_q >= timer_q);
    assign budget_idle     = (turn_counted && budget_at_timer) ? (timer_q - 1'b1) : budget_q;
    assign budget_after    = (grant && shared_q) ? dispatch_budget : budget_idle;

    // Form the start terms of every head: the budget is the quantum less the debt, or nothing
    // once the debt reaches the quantum, and the debt keeps what is left over
    always_comb begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        sum_t quantum;
        sum_t debt;
        sum_t over;
        quantum         = SUM_W'(quantum_s3[h]);
        debt            = SUM_W'(debt_q[h]);
        over            = debt - quantum;
        report_delta[h] = (settle_valid && (settle_head == HEAD_W'(h))) ? sum_t'(settle_delta)
                                                                         : sum_t'(0);
        debt_kept[h]    = debt + report_delta[h];
        start_budget[h] = (over >= 0) ? room_t'(0)
                        : ROOM_W'(quantum - ((debt > 0) ? debt : sum_t'(0)));
        start_debt[h]   = ((over >= 0) ? over : sum_t'(0)) + report_delta[h];
      end
    end

    // Add the overdraw of the ending turn to the turn head's debt
    // A grant needs two cycles left, so it never falls in the last cycle of a turn and the
    // overdraw at the turn end is the registered budget alone.
    assign end_debt       = turn_debt - ((budget_q < 0) ? SUM_W'(budget_q) : sum_t'(0));
    assign end_over       = end_debt - turn_quantum;
    assign restart_budget = (end_over >= 0) ? room_t'(0)
                          : ROOM_W'(turn_quantum - ((end_debt > 0) ? end_debt : sum_t'(0)));
    assign restart_debt   = ((end_over >= 0) ? end_over : sum_t'(0)) + turn_report;

    // A turn that was not shared drops the debt when another head follows
    always_comb begin
      if (!turn_over) begin
        turn_debt_next = saturate(debt_kept[turn_q]);
      end else if (restart) begin
        turn_debt_next = saturate(restart_debt);
      end else if (shared_q) begin
        turn_debt_next = saturate(end_debt + turn_report);
      end else begin
        turn_debt_next = saturate(turn_report);
      end
    end

    // Load the next turn at the turn end: the timer with the quantum whatever the debt
    // A head out of RUN owes nothing from its first cycle out of RUN, so its start values are
    // selected after the debt terms. The dispatch enable then passes only the last selects.
    always_comb begin
      if (start_other) begin
        next_length = ROOM_W'(quantum_s3[turn_next]);
        next_budget = head_enable[turn_next] ? start_budget[turn_next]
                                             : ROOM_W'(quantum_s3[turn_next]);
      end else begin
        next_length = ROOM_W'(quantum_s3[turn_q]);
        next_budget = turn_run ? restart_budget : ROOM_W'(quantum_s3[turn_q]);
      end
      timer_next      = timer_after;
      budget_next     = budget_after;
      worked_next     = turn_counted;
      dispatched_next = dispatched_q || grant;
      shared_next     = shared_q;
      grace_next      = (turn_counted && (grace_q != '0)) ? (grace_q - 1'b1) : grace_q;
      if (turn_over) begin
        worked_next     = 1'b0;
        dispatched_next = 1'b0;
        shared_next     = (head_member & ~(NUM_HEADS'(1) << start_head)) != '0;
        grace_next      = GRACE_W'(GRACE);
        timer_next      = next_length;
        budget_next     = next_budget;
      end
    end

    // Reports are added with the start rule, and a head that may not dispatch owes nothing
    always_comb begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        debt_t total;
        if (TURN_W'(h) == turn_q) begin
          total = turn_debt_next;
        end else if (start_other && (turn_next == TURN_W'(h))) begin
          total = saturate(start_debt[h]);
        end else begin
          total = saturate(debt_kept[h]);
        end
        debt_next[h] = head_enable[h] ? total : '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timer_q      <= '0;
        budget_q     <= '0;
        worked_q     <= 1'b0;
        dispatched_q <= 1'b0;
        shared_q     <= 1'b0;
        grace_q      <= '0;
        debt_q       <= '0;
      end else begin
        timer_q      <= timer_next;
        budget_q     <= budget_next;
        worked_q     <= worked_next;
        dispatched_q <= dispatched_next;
        shared_q     <= shared_next;
        grace_q      <= grace_next;
        debt_q       <= debt_next;
      end
    end

    // Show a head's debt as zero from its first cycle out of RUN
    always_comb begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        debt_out[h] = head_enable[h] ? debt_q[h] : '0;
      end
    end

    if (COUNT_FROM_READY) begin : g_count_ready
      logic unused_count_ok;
      assign unused_count_ok = count_ready;
    end
  end else begin : g_deficit
    logic [NUM_HEADS-1:0][DEFICIT_W-1:0] deficit_q;
    logic [NUM_HEADS-1:0][DEFICIT_W-1:0] deficit_next;
    logic [DEFICIT_W-1:0]                turn_deficit;

    assign turn_deficit = deficit_q[turn_q];

    // Work-conserving turn: a head without a job is passed at once
    always_comb begin
      grant        = 1'b0;
      advance      = 1'b0;
      deficit_next = deficit_q;
      if (decide) begin
        if (!turn_run || !turn_ready) begin
          deficit_next[turn_q] = '0;
          advance              = 1'b1;
        end else if (turn_deficit >= turn_cost) begin
          if (engine_ready) begin
            grant                = 1'b1;
            deficit_next[turn_q] = turn_deficit - turn_cost;
          end
        end else begin
          advance = 1'b1;
        end
      end
      if (advance) begin
        if (head_enable[turn_next]) begin
          deficit_next[turn_next] = deficit_q[turn_next] + quantum_s3[turn_next];
        end else begin
          deficit_next[turn_next] = '0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        deficit_q <= '0;
      end else begin
        deficit_q <= deficit_next;
      end
    end

    assign debt_out      = '0;
    assign debt_q        = '0;
    assign timer_q       = '0;
    assign budget_q      = '0;
    assign worked_q      = 1'b0;
    assign dispatched_q  = 1'b0;
    assign shared_q      = 1'b0;
    assign grace_q       = '0;
    assign turn_over     = advance;
    assign turn_counted  = 1'b0;
    assign start_other   = 1'b0;
    assign decide_charge = CHARGE_W'(turn_cost);

    logic unused_settle_ok;
    assign unused_settle_ok = ^{settle_valid, settle_head, settle_delta, turn_enable, head_member,
                                count_ready};
  end

  assign decide_grant = grant;
  assign decide_head  = turn_q;

  // Round position
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
    end else if (advance) begin
      turn_q <= turn_next;
    end
  end

  // Grant register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_valid_q <= 1'b0;
      grant_head_q  <= '0;
      grant_cost_q  <= '0;
    end else begin
      grant_valid_q <= grant;
      if (grant) begin
        grant_head_q <= HEAD_W'(turn_q);
        grant_cost_q <= job_cost[turn_q];
      end
    end
  end

endmodule
