// Weighted round robin for one engine class

module sfr_sched_dwrr
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX,
  parameter int COST_W    = 16,
  parameter int DEFICIT_W = 24,
  parameter int BASE      = 4096,
  parameter bit RESERVED  = 1'b1,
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

  // A dispatch holds the engine for two cycles beyond its cost: the decision and the valid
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

  // Next head in the round
  always_comb begin
    if (turn_q == TURN_W'(NUM_HEADS - 1)) begin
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

    // Turn timer, dispatch budget, debt per head and the skip of a turn whose head owes a quantum
    logic signed [ROOM_W-1:0]                   timer_next;
    logic signed [ROOM_W-1:0]                   timer_after;
    logic signed [ROOM_W-1:0]                   budget_next;
    logic signed [ROOM_W-1:0]                   budget_after;
    logic                                       worked_next;
    logic                                       skip_next;
    debt_t      [NUM_HEADS-1:0]                 debt_q;
    debt_t      [NUM_HEADS-1:0]                 debt_next;
    logic                                       turn_solo;
    logic                                       start_other;
    logic                                       timer_low;
    logic                                       timer_out;
    sum_t                                       cost_sum;

    /* verilator lint_off UNUSEDSIGNAL */
    // The top bits of the start values are spare, the sums never reach them
    // Early operands, from registers only
    sum_t       [NUM_HEADS-1:0]                 settle_sum;
    sum_t       [NUM_HEADS-1:0]                 keep_sum;
    sum_t       [NUM_HEADS-1:0]                 owe_sum;
    sum_t       [NUM_HEADS-1:0]                 owe_settle_sum;
    sum_t       [NUM_HEADS-1:0]                 fresh_sum;
    logic       [NUM_HEADS-1:0]                 fresh_skip;
    sum_t                                       turn_debt;
    sum_t                                       turn_settle;
    sum_t                                       turn_quantum;
    logic                                       turn_member;
    sum_t                                       drawn_debt;
    sum_t                                       drawn_owe;
    sum_t                                       drawn_fresh;
    logic                                       drawn_skip;
    sum_t                                       spent_base;
    sum_t                                       spent_settle;
    sum_t                                       spent_owe;
    sum_t                                       spent_owe_settle;
    sum_t                                       spent_room;
    sum_t                                       budget_spent;

    // Late operands, one add of the job cost each
    sum_t                                       cost_budget;
    sum_t                                       cost_debt;
    sum_t                                       cost_owe;
    sum_t                                       cost_room;
    logic                                       cost_over;
    logic                                       cost_skip;
    sum_t                                       cost_fresh;
    debt_t                                      cost_debt_held;
    debt_t                                      cost_owe_held;

    // Turn head debt and start values by overdraw kind
    logic                                       over_cost;
    logic                                       over_held;
    logic                                       turn_starts;
    debt_t                                      turn_total;
    logic                                       turn_skip;
    sum_t                                       turn_fresh;
    logic                                       start_skip;
    logic signed [ROOM_W-1:0]                   start_fresh;
    /* verilator lint_on UNUSEDSIGNAL */

    // Saturate the sum of an early operand and the job cost, comparing the cost against the
    // operand's limits so that the bound checks run beside the add instead of after it
    function automatic debt_t saturate_cost(sum_t operand, sum_t cost);
      debt_t total;
      total = DEBT_W'(operand + cost);
      if (cost > (SUM_W'(DEBT_MAX) - operand)) begin
        return DEBT_W'(DEBT_MAX);
      end else if (cost < (-SUM_W'(DEBT_MAX) - operand)) begin
        return -DEBT_W'(DEBT_MAX);
      end else begin
        return total;
      end
    endfunction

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

    // Count the cycle when the engine is ready, or every cycle once the head has dispatched
    assign turn_counted = engine_ready || worked_q;

    // Compare the timer ahead of the count so that engine_ready only selects
    assign timer_low   = (timer_q <= 1);
    assign timer_out   = (timer_q <= 0);
    assign timer_after = turn_counted ? (timer_q - 1'b1) : timer_q;

    // Running turn: dispatch while budget is left, run the timer down in counted cycles
    always_comb begin
      grant     = 1'b0;
      turn_over = 1'b1;
      if (turn_enable && !skip_q) begin
        grant     = decide && engine_ready && turn_run && turn_ready && (budget_q > 0);
        turn_over = turn_counted ? timer_low : timer_out;
      end
    end

    assign advance    = turn_over && !(turn_enable && turn_solo);
    // A turn that advances starts another head, unless the round has only one
    assign start_other = advance && (turn_next != turn_q);

    // Form every head's own debt and start values from registers
    always_comb begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        sum_t quantum;
        sum_t debt;
        quantum           = SUM_W'(quantum_s3[h]);
        debt              = SUM_W'(debt_q[h]);
        settle_sum[h]     = (settle_valid && (settle_head == HEAD_W'(h))) ? sum_t'(settle_delta) : sum_t'(0);
        keep_sum[h]       = debt + settle_sum[h];
        owe_sum[h]        = debt - quantum;
        owe_settle_sum[h] = owe_sum[h] + settle_sum[h];
        fresh_sum[h]      = quantum - ((debt > 0) ? debt : sum_t'(0));
        fresh_skip[h]     = head_member[h] && (owe_sum[h] >= 0);
      end
    end

    // Take the turn head's operands ahead of the job cost
    assign turn_debt    = SUM_W'(debt_q[turn_q]);
    assign turn_settle  = settle_sum[turn_q];
    assign turn_quantum = SUM_W'(quantum_s3[turn_q]);
    assign turn_member  = head_member[turn_q];

    // Overdraw held from an earlier dispatch, budget_q below zero
    assign drawn_debt  = turn_debt - SUM_W'(budget_q);
    assign drawn_owe   = drawn_debt - turn_quantum;
    assign drawn_fresh = turn_quantum - ((drawn_debt > 0) ? drawn_debt : sum_t'(0));
    assign drawn_skip  = turn_member && (drawn_owe >= 0);

    // Overdraw by this cycle's dispatch, all but the job cost
    assign budget_spent     = SUM_W'(budget_q) - SUM_W'(DISPATCH_CYCLES);
    assign spent_base       = turn_debt - budget_spent;
    assign spent_settle     = spent_base + turn_settle;
    assign spent_owe        = spent_base - turn_quantum;
    assign spent_owe_settle = spent_owe + turn_settle;
    assign spent_room       = turn_quantum - spent_base;

    // Add the job cost to each operand in parallel
    assign cost_sum         = SUM_W'(turn_cost);
    assign cost_budget      = budget_spent - cost_sum;
    assign cost_debt        = spent_base + cost_sum;
    assign cost_owe         = spent_owe + cost_sum;
    assign cost_room        = spent_room - cost_sum;
    assign cost_over        = (cost_budget < 0);
    assign cost_skip        = turn_member && (cost_owe >= 0);
    assign cost_fresh       = (cost_debt > 0) ? cost_room : turn_quantum;
    assign cost_debt_held   = saturate_cost(spent_settle, cost_sum);
    assign cost_owe_held    = saturate_cost(spent_owe_settle, cost_sum);

    assign budget_after = grant ? ROOM_W'(cost_budget) : budget_q;

    // Pick the turn head's debt by the kind of overdraw at the turn end
    assign over_cost   = turn_over && grant && cost_over;
    assign over_held   = turn_over && !grant && (budget_q < 0);
    assign turn_starts = turn_over && !start_other;

    always_comb begin
      if (over_cost) begin
        turn_skip  = cost_skip;
        turn_fresh = cost_fresh;
        if (!turn_starts) begin
          turn_total = cost_debt_held;
        end else if (cost_skip) begin
          turn_total = cost_owe_held;
        end else begin
          turn_total = saturate(turn_settle);
        end
      end else if (over_held) begin
        turn_skip  = drawn_skip;
        turn_fresh = drawn_fresh;
        if (!turn_starts) begin
          turn_total = saturate(drawn_debt + turn_settle);
        end else if (drawn_skip) begin
          turn_total = saturate(drawn_owe + turn_settle);
        end else begin
          turn_total = saturate(turn_settle);
        end
      end else begin
        turn_skip  = fresh_skip[turn_q];
        turn_fresh = fresh_sum[turn_q];
        if (!turn_starts) begin
          turn_total = saturate(keep_sum[turn_q]);
        end else if (fresh_skip[turn_q]) begin
          turn_total = saturate(owe_settle_sum[turn_q]);
        end else begin
          turn_total = saturate(turn_settle);
        end
      end
    end

    // Start values of the next turn
    always_comb begin
      if (start_other) begin
        start_skip  = fresh_skip[turn_next];
        start_fresh = ROOM_W'(fresh_sum[turn_next]);
      end else begin
        start_skip  = turn_skip;
        start_fresh = ROOM_W'(turn_fresh);
      end
      timer_next  = timer_after;
      budget_next = budget_after;
      worked_next = worked_q || grant;
      skip_next   = 1'b0;
      if (turn_over) begin
        worked_next = 1'b0;
        skip_next   = start_skip;
        timer_next  = start_skip ? '0 : start_fresh;
        budget_next = start_skip ? '0 : start_fresh;
      end
    end

    // Reports are added with the start rule, and a head that may not dispatch owes nothing
    always_comb begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        debt_t total;
        if (TURN_W'(h) == turn_q) begin
          total = turn_total;
        end else if (start_other && (turn_next == TURN_W'(h))) begin
          total = saturate(fresh_skip[h] ? owe_settle_sum[h] : settle_sum[h]);
        end else begin
          total = saturate(keep_sum[h]);
        end
        debt_next[h] = head_enable[h] ? total : '0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timer_q  <= '0;
        budget_q <= '0;
        worked_q <= 1'b0;
        skip_q   <= 1'b0;
        debt_q   <= '0;
      end else begin
        timer_q  <= timer_next;
        budget_q <= budget_next;
        worked_q <= worked_next;
        skip_q   <= skip_next;
        debt_q   <= debt_next;
      end
    end

    assign debt_out = debt_q;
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
