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
  localparam int TURN_W   = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1,
  localparam int DEBT_W   = 24
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic [NUM_HEADS-1:0]                head_member,
  input  logic [NUM_HEADS-1:0]                head_enable,
  input  logic [NUM_HEADS-1:0]                job_ready,
  input  logic [NUM_HEADS-1:0][COST_W-1:0]    job_cost,
  input  logic [NUM_HEADS-1:0][7:0]           weight,
  input  logic                                engine_ready,
  input  logic                                settle_valid,
  input  logic [HEAD_W-1:0]                   settle_head,
  input  logic signed [DEBT_W-1:0]            settle_delta,
  output logic signed [NUM_HEADS-1:0][DEBT_W-1:0] debt_out,
  output logic                                decide_grant,
  output logic [TURN_W-1:0]                   decide_head,
  output logic                                grant_valid_q,
  output logic [HEAD_W-1:0]                   grant_head_q,
  output logic [COST_W-1:0]                   grant_cost_q
);

  // A dispatch takes two cycles of the turn, the decision and the valid, so a turn fits a job
  // only with two cycles left beyond its cost. The budget is charged the cost alone, because a
  // backlogged engine overlaps both cycles with earlier work, and at least the two cycles, because
  // no head dispatches faster. With SHARED_CHARGE_DISPATCH a round of two members or more charges
  // the cost and the two cycles, so a full-size job spends a whole base quantum and the turn
  // never overdraws by a second one.
  localparam int DISPATCH_CYCLES = 2;
  localparam int DEBT_MAX = (1 << (DEBT_W - 1)) - 1;
  localparam int ROOM_W = DEFICIT_W + 1;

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
  logic signed [ROOM_W-1:0]            timer_q;
  logic signed [ROOM_W-1:0]            budget_q;
  logic                                worked_q;
  logic                                skip_q;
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

    typedef logic signed [DEBT_W-1:0] debt_t;
    typedef logic signed [SUM_W-1:0] sum_t;

    logic signed [ROOM_W-1:0]   timer_next;
    logic signed [ROOM_W-1:0]   timer_after;
    logic signed [ROOM_W-1:0]   budget_next;
    logic signed [ROOM_W-1:0]   budget_after;
    logic signed [ROOM_W-1:0]   budget_idle;
    logic                       worked_next;
    logic                       dispatched_q;
    logic                       dispatched_next;
    logic                       skip_next;
    debt_t      [NUM_HEADS-1:0] debt_q;
    debt_t      [NUM_HEADS-1:0] debt_next;
    logic                       turn_solo;
    logic                       start_other;
    logic                       restart;
    logic                       timer_low;
    logic                       timer_out;
    logic                       budget_at_timer;
    logic                       cost_fits;

    // Debt terms of every head, from registers
    sum_t       [NUM_HEADS-1:0] report_delta;
    sum_t       [NUM_HEADS-1:0] debt_kept;
    sum_t       [NUM_HEADS-1:0] debt_skipped;
    sum_t       [NUM_HEADS-1:0] debt_skipped_kept;
    sum_t       [NUM_HEADS-1:0] start_length;
    logic       [NUM_HEADS-1:0] start_skip;

    // Turn head terms, from registers
    sum_t                       turn_debt;
    sum_t                       turn_report;
    sum_t                       turn_quantum;
    logic                       turn_member;
    sum_t                       end_debt;
    sum_t                       end_debt_skipped;
    logic signed [ROOM_W-1:0]   restart_length;
    logic                       restart_skip;
    debt_t                      turn_debt_next;

    // Dispatch terms with the job cost
    sum_t                       cost_sum;
    sum_t                       timer_room;
    logic signed [ROOM_W-1:0]   budget_room;
    logic signed [ROOM_W-1:0]   budget_cost;
    logic                       cost_short;
    logic signed [ROOM_W-1:0]   budget_full;
    logic                       charge_full;
    logic signed [ROOM_W-1:0]   dispatch_budget;

    // Start values of the next turn
    logic                       next_skip;
    logic signed [ROOM_W-1:0]   next_length;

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

    // Count from the turn's first ready cycle on
    assign turn_counted = engine_ready || worked_q;

    // Compare the timer ahead of the count so that engine_ready only selects
    assign timer_low   = (timer_q <= 1);
    assign timer_out   = (timer_q <= 0);
    assign timer_after = turn_counted ? (timer_q - 1'b1) : timer_q;

    // Take the turn head's terms
    assign turn_debt    = SUM_W'(debt_q[turn_q]);
    assign turn_report  = report_delta[turn_q];
    assign turn_quantum = SUM_W'(quantum_s3[turn_q]);
    assign turn_member  = head_member[turn_q];

    // Check the job against the cycles left in the turn
    // A first dispatch after the turn's first counted cycle must fit in the turn, so that a job
    // admitted late does not overrun it. The job cost arrives late, through the turn head's
    // select and its admission, so it meets operands formed from registers alone, one
    // comparator before the grant and one subtractor before the budget.
    assign cost_sum    = SUM_W'(turn_cost);
    assign timer_room  = SUM_W'(timer_q) - SUM_W'(DISPATCH_CYCLES);
    assign cost_fits   = (cost_sum <= timer_room) || dispatched_q || !worked_q;

    // Charge the budget max(cost, 2), or cost + 2 in a shared round, with every difference
    // formed beside the compare
    assign cost_short      = (turn_cost < DEFICIT_W'(DISPATCH_CYCLES));
    assign budget_room     = budget_q - ROOM_W'(DISPATCH_CYCLES);
    assign budget_cost     = budget_q - ROOM_W'(turn_cost);
    assign budget_full     = budget_room - ROOM_W'(turn_cost);
    assign charge_full     = SHARED_CHARGE_DISPATCH && !turn_solo;
    assign dispatch_budget = charge_full ? budget_full : (cost_short ? budget_room : budget_cost);

    // Dispatch while budget and two cycles are left and the job fits, run the timer down in
    // counted cycles
    always_comb begin
      grant     = 1'b0;
      turn_over = 1'b1;
      if (turn_enable && !skip_q) begin
        grant     = decide && engine_ready && turn_run && turn_ready && (budget_q > 0)
                 && (timer_room >= 0) && cost_fits;
        turn_over = turn_counted ? timer_low : timer_out;
      end
    end

    assign advance     = turn_over && !(turn_enable && turn_solo);
    // A turn that advances starts another head, unless the round has only one
    assign start_other = advance && (turn_next != turn_q);
    assign restart     = turn_over && !start_other;

    // Keep the budget at or below the timer
    assign budget_at_timer = (budget_q >= timer_q);
    assign budget_idle     = (turn_counted && budget_at_timer) ? (timer_q - 1'b1) : budget_q;
    assign budget_after    = grant ? dispatch_budget : budget_idle;

    // Form the debt terms of every head
    always_comb begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        sum_t quantum;
        sum_t debt;
        quantum              = SUM_W'(quantum_s3[h]);
        debt                 = SUM_W'(debt_q[h]);
        report_delta[h]      = (settle_valid && (settle_head == HEAD_W'(h))) ? sum_t'(settle_delta)
                                                                              : sum_t'(0);
        debt_kept[h]         = debt + report_delta[h];
        debt_skipped[h]      = debt - quantum;
        debt_skipped_kept[h] = debt_skipped[h] + report_delta[h];
        start_length[h]      = quantum - ((debt > 0) ? debt : sum_t'(0));
        start_skip[h]        = head_member[h] && (debt_skipped[h] >= 0);
      end
    end

    // Add the overdraw of the ending turn to the turn head's debt
    // A grant needs two cycles left, so it never falls in the last cycle of a turn and the
    // overdraw at the turn end is the registered budget alone.
    assign end_debt         = turn_debt - ((budget_q < 0) ? SUM_W'(budget_q) : sum_t'(0));
    assign end_debt_skipped = end_debt - turn_quantum;
    assign restart_length   = ROOM_W'(turn_quantum - ((end_debt > 0) ? end_debt : sum_t'(0)));
    assign restart_skip     = turn_member && (end_debt_skipped >= 0);

    always_comb begin
      if (!turn_over) begin
        turn_debt_next = saturate(debt_kept[turn_q]);
      end else if (!restart) begin
        turn_debt_next = saturate(end_debt + turn_report);
      end else if (restart_skip) begin
        turn_debt_next = saturate(end_debt_skipped + turn_report);
      end else begin
        turn_debt_next = saturate(turn_report);
      end
    end

    // Load the next turn at the turn end
    // A head out of RUN owes nothing from its first cycle out of RUN, so its start values are
    // selected after the debt terms. The dispatch enable then passes only the last selects.
    always_comb begin
      if (start_other) begin
        next_skip   = head_enable[turn_next] && start_skip[turn_next];
        next_length = head_enable[turn_next] ? ROOM_W'(start_length[turn_next])
                                             : ROOM_W'(quantum_s3[turn_next]);
      end else begin
        next_skip   = turn_run && restart_skip;
        next_length = turn_run ? restart_length : ROOM_W'(quantum_s3[turn_q]);
      end
      timer_next  = timer_after;
      budget_next = budget_after;
      worked_next     = turn_counted;
      dispatched_next = dispatched_q || grant;
      skip_next       = 1'b0;
      if (turn_over) begin
        worked_next     = 1'b0;
        dispatched_next = 1'b0;
        skip_next   = next_skip;
        timer_next  = next_skip ? '0 : next_length;
        budget_next = next_skip ? '0 : next_length;
      end
    end

    // Reports are added with the start rule, and a head that may not dispatch owes nothing
    always_comb begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        debt_t total;
        if (TURN_W'(h) == turn_q) begin
          total = turn_debt_next;
        end else if (start_other && (turn_next == TURN_W'(h))) begin
          total = saturate(start_skip[h] ? debt_skipped_kept[h] : report_delta[h]);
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
        skip_q       <= 1'b0;
        debt_q       <= '0;
      end else begin
        timer_q      <= timer_next;
        budget_q     <= budget_next;
        worked_q     <= worked_next;
        dispatched_q <= dispatched_next;
        skip_q       <= skip_next;
        debt_q       <= debt_next;
      end
    end

    // Show a head's debt as zero from its first cycle out of RUN
    always_comb begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        debt_out[h] = head_enable[h] ? debt_q[h] : '0;
      end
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

    assign debt_out     = '0;
    assign timer_q      = '0;
    assign budget_q     = '0;
    assign worked_q     = 1'b0;
    assign skip_q       = 1'b0;
    assign turn_over    = advance;
    assign turn_counted = 1'b0;

    logic unused_settle_ok;
    assign unused_settle_ok = ^{settle_valid, settle_head, settle_delta, turn_enable, head_member};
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
