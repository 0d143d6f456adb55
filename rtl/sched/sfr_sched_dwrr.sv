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
  localparam int DEBT_MAX        = (1 << (DEBT_W - 1)) - 1;
  localparam int ROOM_W          = DEFICIT_W + 1;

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
    typedef logic signed [DEBT_W-1:0] debt_t;
    typedef logic signed [DEBT_W:0]   debt_wide_t;

    // Turn timer, dispatch budget, debt per head and the skip of a turn whose head owes a quantum
    logic signed [ROOM_W-1:0]                   timer_next;
    logic signed [ROOM_W-1:0]                   timer_after;
    logic signed [ROOM_W-1:0]                   budget_next;
    logic signed [ROOM_W-1:0]                   budget_after;
    logic                                       worked_next;
    logic                                       skip_next;
    debt_t      [NUM_HEADS-1:0]                 debt_q;
    debt_t      [NUM_HEADS-1:0]                 debt_next;
    debt_wide_t [NUM_HEADS-1:0]                 debt_sum;
    logic                                       turn_solo;
    logic [TURN_W-1:0]                          start_head;
    logic signed [DEBT_W:0]                     start_debt;
    logic signed [DEBT_W:0]                     start_quantum;
    logic signed [DEBT_W:0]                     start_owed;

    assign turn_solo = (head_member == (NUM_HEADS'(1) << turn_q));

    // Count the cycle when the engine is ready, or every cycle once the head has dispatched
    assign turn_counted = engine_ready || worked_q;

    // Running turn: dispatch while budget is left, run the timer down in counted cycles
    always_comb begin
      grant        = 1'b0;
      turn_over    = 1'b0;
      timer_after  = timer_q;
      budget_after = budget_q;
      if (!turn_enable || skip_q) begin
        turn_over = 1'b1;
      end else begin
        if (decide && engine_ready && turn_run && turn_ready && (budget_q > 0)) begin
          grant        = 1'b1;
          budget_after = budget_q - ROOM_W'(turn_cost) - ROOM_W'(DISPATCH_CYCLES);
        end
        if (turn_counted) begin
          timer_after = timer_q - 1'b1;
        end
        turn_over = (timer_after <= 0);
      end
    end

    // Debt after the ending turn's overdraw, then the start rule of the next turn
    always_comb begin
      advance    = turn_over && !(turn_enable && turn_solo);
      start_head = advance ? turn_next : turn_q;
      for (int h = 0; h < NUM_HEADS; h++) begin
        debt_sum[h] = debt_wide_t'(debt_q[h]);
        if (turn_over && (budget_after < 0) && (TURN_W'(h) == turn_q)) begin
          debt_sum[h] = debt_sum[h] - (DEBT_W + 1)'(budget_after);
        end
      end
      start_debt    = debt_sum[start_head];
      start_quantum = debt_wide_t'(quantum_s3[start_head]);
      start_owed    = (start_debt > 0) ? start_debt : '0;
      timer_next    = timer_after;
      budget_next   = budget_after;
      worked_next   = worked_q || grant;
      skip_next     = 1'b0;
      if (turn_over) begin
        worked_next = 1'b0;
        if (head_member[start_head] && (start_debt >= start_quantum)) begin
          skip_next            = 1'b1;
          timer_next           = '0;
          budget_next          = '0;
          debt_sum[start_head] = start_debt - start_quantum;
        end else begin
          timer_next           = ROOM_W'(start_quantum - start_owed);
          budget_next          = ROOM_W'(start_quantum - start_owed);
          debt_sum[start_head] = '0;
        end
      end

      // Reports are added after the start rule, and a head that may not dispatch owes nothing
      for (int h = 0; h < NUM_HEADS; h++) begin
        logic signed [DEBT_W+1:0] total;
        total = (DEBT_W + 2)'(debt_sum[h]);
        if (settle_valid && (settle_head == HEAD_W'(h))) begin
          total = total + (DEBT_W + 2)'(settle_delta);
        end
        if (!head_enable[h]) begin
          debt_next[h] = '0;
        end else if (total > (DEBT_W + 2)'(DEBT_MAX)) begin
          debt_next[h] = DEBT_W'(DEBT_MAX);
        end else if (total < -(DEBT_W + 2)'(DEBT_MAX)) begin
          debt_next[h] = -DEBT_W'(DEBT_MAX);
        end else begin
          debt_next[h] = DEBT_W'(total);
        end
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
