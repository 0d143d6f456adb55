// Deficit-weighted round robin for one engine class

module sfr_sched_dwrr
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX,
  parameter int COST_W    = 16,
  parameter int DEFICIT_W = 24,
  parameter int BASE_LOG2 = 12,
  parameter bit RESERVED  = 1'b1,
  localparam int TURN_W   = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic [NUM_HEADS-1:0]                head_enable,
  input  logic [NUM_HEADS-1:0]                job_ready,
  input  logic [NUM_HEADS-1:0][COST_W-1:0]    job_cost,
  input  logic [NUM_HEADS-1:0][7:0]           weight,
  input  logic                                engine_ready,
  output logic                                decide_grant,
  output logic [TURN_W-1:0]                   decide_head,
  output logic                                grant_valid_q,
  output logic [HEAD_W-1:0]                   grant_head_q,
  output logic [COST_W-1:0]                   grant_cost_q
);

  logic [TURN_W-1:0]                   turn_q;
  logic [TURN_W-1:0]                   turn_next;
  logic [NUM_HEADS-1:0][DEFICIT_W-1:0] deficit_q;
  logic [NUM_HEADS-1:0][DEFICIT_W-1:0] deficit_next;
  logic [NUM_HEADS-1:0][DEFICIT_W-1:0] quantum;
  logic                                decide;
  logic                                grant;
  logic                                advance;
  logic [DEFICIT_W-1:0]                turn_deficit;
  logic [DEFICIT_W-1:0]                turn_cost;
  logic                                turn_enable;
  logic                                turn_ready;

  // Quantum per head, a zero weight counts as one
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      if (weight[h] == 8'd0) begin
        quantum[h] = DEFICIT_W'(1) << BASE_LOG2;
      end else begin
        quantum[h] = DEFICIT_W'(weight[h]) << BASE_LOG2;
      end
    end
  end

  assign turn_deficit = deficit_q[turn_q];
  assign turn_cost    = DEFICIT_W'(job_cost[turn_q]);
  assign turn_enable  = head_enable[turn_q];
  assign turn_ready   = job_ready[turn_q];

  // No decision while a grant is on the output, so grants are at least two cycles apart
  assign decide = !grant_valid_q;

  // Turn decision
  always_comb begin
    grant        = 1'b0;
    advance      = 1'b0;
    deficit_next = deficit_q;
    if (decide) begin
      if (!turn_enable) begin
        deficit_next[turn_q] = '0;
        advance              = 1'b1;
      end else if (turn_ready) begin
        if (turn_deficit >= turn_cost) begin
          if (engine_ready) begin
            grant                = 1'b1;
            deficit_next[turn_q] = turn_deficit - turn_cost;
          end
        end else begin
          advance = 1'b1;
        end
      end else if (!RESERVED) begin
        deficit_next[turn_q] = '0;
        advance              = 1'b1;
      end else if (engine_ready) begin
        // Burn the idle share one cycle at a time instead of lending it
        if (turn_deficit <= DEFICIT_W'(1)) begin
          deficit_next[turn_q] = '0;
          advance              = 1'b1;
        end else begin
          deficit_next[turn_q] = turn_deficit - 1'b1;
        end
      end
    end

    turn_next = turn_q;
    if (advance) begin
      if (turn_q == TURN_W'(NUM_HEADS - 1)) begin
        turn_next = '0;
      end else begin
        turn_next = turn_q + 1'b1;
      end
      if (head_enable[turn_next]) begin
        deficit_next[turn_next] = deficit_q[turn_next] + quantum[turn_next];
      end else begin
        deficit_next[turn_next] = '0;
      end
    end
  end

  assign decide_grant = grant;
  assign decide_head  = turn_q;

  // Round state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q    <= '0;
      deficit_q <= '0;
    end else begin
      turn_q    <= turn_next;
      deficit_q <= deficit_next;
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
