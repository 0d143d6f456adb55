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
  assign turn_enable = head_enable[turn_q];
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
    localparam int ROOM_W = DEFICIT_W + 1;

    typedef logic signed [DEBT_W-1:0] debt_t;
    typedef logic signed [DEBT_W:0]   debt_wide_t;
    typedef logic signed [DEBT_W+1:0] total_t;

    // Turn timer, debt per head and the skip of a turn whose head owes a whole quantum
    logic signed [ROOM_W-1:0]                   timer_q;
    logic signed [ROOM_W-1:0]                   timer_next;
    logic signed [ROOM_W-1:0]                   timer_after;
    debt_t      [NUM_HEADS-1:0]                 debt_q;
    debt_t      [NUM_HEADS-1:0]                 debt_next;
    logic                                       skip_q;
    logic                                       skip_next;
    logic                                       turn_solo;
    logic                                       turn_over;
    logic                                       overdraw;

    assign turn_solo = (head_enable == (NUM_HEADS'(1) << turn_q));

    // Start rule of a turn: skip it while the head owes a whole quantum, otherwise
    // run for the quantum less the credit the head has earned
    typedef struct packed {
      logic                     skip;
      logic signed [ROOM_W-1:0] timer;
      debt_wide_t               rest;
    } start_t;

    function automatic start_t start_rule(input debt_wide_t debt, input debt_wide_t quantum,
                                          input logic enable);
      start_t     result;
      debt_wide_t credit;
      credit       = (debt < -quantum) ? -quantum : debt;
      result.skip  = enable && (debt >= quantum);
      result.timer = result.skip ? '0 : ROOM_W'(quantum - credit);
      result.rest  = result.skip ? debt - quantum : '0;
      return result;
    endfunction

    // Timer after a dispatch and after an idle cycle, formed side by side
    logic signed [ROOM_W-1:0] timer_grant;
    logic signed [ROOM_W-1:0] timer_idle;
    logic                     running;
    logic                     active;
    logic                     may_grant;
    logic                     over_after;

    assign timer_grant = timer_q - ROOM_W'(turn_cost) - ROOM_W'(DISPATCH_CYCLES);
    assign timer_idle  = timer_q - 1'b1;
    assign running     = turn_enable && !skip_q;
    assign active      = running && decide && engine_ready;

    always_comb begin
      may_grant = 1'b0;
      if (turn_ready && (timer_q > 0)) begin
        may_grant = 1'b1;
      end
    end

    // Running turn: dispatch with any time left, otherwise run down by one
    always_comb begin
      grant       = active && may_grant;
      overdraw    = grant && (timer_grant < 0);
      over_after  = may_grant ? (timer_grant <= 0) : (timer_idle <= 0);
      turn_over   = !running || (active && over_after);
      timer_after = !active ? timer_q : (may_grant ? timer_grant : timer_idle);
    end

    // Report of each head, added to whichever debt that head ends with
    total_t [NUM_HEADS-1:0] settle_add;

    always_comb begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        settle_add[h] = (settle_valid && (settle_head == HEAD_W'(h))) ? total_t'(settle_delta) : '0;
      end
    end

    // Start rules of the next head and of the same head, before the turn is known to end
    start_t start_next;
    start_t start_same;

    always_comb begin
      start_next = start_rule(debt_wide_t'(debt_q[turn_next]),
                              debt_wide_t'(quantum_s3[turn_next]), head_enable[turn_next]);
      start_same = start_rule(debt_wide_t'(debt_q[turn_q]),
                              debt_wide_t'(quantum_s3[turn_q]), head_enable[turn_q]);
    end

    // Same head after an overdraw. Every sum is formed from the timer's operands rather than
    // from the updated timer, so the dispatch cost passes one adder tree. The debt, timer and
    // quantum ranges keep these full-width sums from wrapping.
    total_t overdraw_debt;
    total_t overdraw_excess;
    total_t overdraw_floor;
    logic signed [ROOM_W-1:0] overdraw_room;
    total_t overdraw_quantum;
    total_t overdraw_settle;
    logic   overdraw_skip;

    assign overdraw_quantum = total_t'(quantum_s3[turn_q]);
    assign overdraw_settle  = settle_add[turn_q];
    assign overdraw_debt    = total_t'(debt_q[turn_q]) - total_t'(timer_q) + total_t'(turn_cost)
                            + total_t'(DISPATCH_CYCLES);
    assign overdraw_excess  = total_t'(debt_q[turn_q]) - total_t'(timer_q) + total_t'(turn_cost)
                            + total_t'(DISPATCH_CYCLES) - overdraw_quantum;
    assign overdraw_floor   = total_t'(debt_q[turn_q]) - total_t'(timer_q) + total_t'(turn_cost)
                            + total_t'(DISPATCH_CYCLES) + overdraw_quantum;
    assign overdraw_room    = ROOM_W'(overdraw_quantum - total_t'(debt_q[turn_q]) + total_t'(timer_q)
                                      - total_t'(turn_cost) - total_t'(DISPATCH_CYCLES));
    assign overdraw_skip    = head_enable[turn_q] && (overdraw_excess >= 0);

    // Debt of each head before the saturation: after the ending turn's overdraw, then the
    // start rule of the next turn, with the report added
    total_t [NUM_HEADS-1:0] total;

    always_comb begin
      logic same_start;
      advance    = turn_over && !(turn_enable && turn_solo);
      same_start = turn_over && !advance;
      timer_next = timer_after;
      skip_next  = 1'b0;
      if (turn_over) begin
        if (advance) begin
          timer_next = start_next.timer;
          skip_next  = start_next.skip;
        end else if (!overdraw) begin
          timer_next = start_same.timer;
          skip_next  = start_same.skip;
        end else begin
          skip_next  = overdraw_skip;
          if (overdraw_skip) begin
            timer_next = '0;
          end else if (overdraw_floor < 0) begin
            timer_next = ROOM_W'(overdraw_quantum + overdraw_quantum);
          end else begin
            timer_next = overdraw_room;
          end
        end
      end

      for (int h = 0; h < NUM_HEADS; h++) begin
        total[h] = total_t'(debt_q[h]) + settle_add[h];
        if (overdraw && (TURN_W'(h) == turn_q)) begin
          total[h] = overdraw_debt + overdraw_settle;
        end
        if (advance && (TURN_W'(h) == turn_next)) begin
          total[h] = total_t'(start_next.rest) + settle_add[h];
        end
        if (same_start && (TURN_W'(h) == turn_q)) begin
          if (!overdraw) begin
            total[h] = total_t'(start_same.rest) + settle_add[h];
          end else if (overdraw_skip) begin
            total[h] = overdraw_excess + overdraw_settle;
          end else begin
            total[h] = overdraw_settle;
          end
        end
      end

      // A head without a turn owes nothing
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (!head_enable[h]) begin
          debt_next[h] = '0;
        end else if (total[h] > total_t'(DEBT_MAX)) begin
          debt_next[h] = DEBT_W'(DEBT_MAX);
        end else if (total[h] < -total_t'(DEBT_MAX)) begin
          debt_next[h] = -DEBT_W'(DEBT_MAX);
        end else begin
          debt_next[h] = DEBT_W'(total[h]);
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        timer_q <= '0;
        debt_q  <= '0;
        skip_q  <= 1'b0;
      end else begin
        timer_q <= timer_next;
        debt_q  <= debt_next;
        skip_q  <= skip_next;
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
        if (!turn_enable || !turn_ready) begin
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

    assign debt_out = '0;

    logic unused_settle_ok;
    assign unused_settle_ok = ^{settle_valid, settle_head, settle_delta};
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
