// Weighted round robin for one engine class

module sfr_sched_dwrr
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX,
  parameter int COST_W    = 16,
  parameter int DEFICIT_W = 24,
  parameter int BASE      = 4096,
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

  // A dispatch holds the engine for two cycles beyond its cost: the decision and the valid
  localparam int DISPATCH_CYCLES = 2;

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

    // Time left in the turn, and the same less the dispatch cycles as a signed copy
    logic [DEFICIT_W-1:0]     turn_left_q;
    logic [DEFICIT_W-1:0]     turn_left_next;
    logic signed [ROOM_W-1:0] turn_room_q;
    logic signed [ROOM_W-1:0] turn_room_next;
    logic signed [ROOM_W-1:0] room_after;
    logic signed [ROOM_W-1:0] room_reload;
    logic                     turn_fits;
    logic                     turn_solo;
    logic                     turn_over;

    // Compare against the room so the dispatch cycles need no adder in the path
    assign room_after  = turn_room_q - ROOM_W'(turn_cost);
    assign turn_fits   = !room_after[ROOM_W-1];
    assign turn_solo   = (head_enable == (NUM_HEADS'(1) << turn_q));

    // Turn timer
    always_comb begin
      grant          = 1'b0;
      turn_over      = 1'b0;
      turn_left_next = turn_left_q;
      turn_room_next = turn_room_q;
      if (!turn_enable) begin
        turn_over = 1'b1;
      end else if (decide && engine_ready) begin
        if (turn_ready && (turn_fits || turn_solo)) begin
          grant          = 1'b1;
          turn_left_next = DEFICIT_W'(room_after);
          turn_room_next = room_after - ROOM_W'(DISPATCH_CYCLES);
          turn_over      = !turn_fits || (turn_room_q == ROOM_W'(turn_cost));
        end else begin
          // Idle time is charged to the turn, so a quiet head still uses its full share
          turn_left_next = turn_left_q - 1'b1;
          turn_room_next = turn_room_q - 1'b1;
          turn_over      = (turn_left_q <= DEFICIT_W'(1));
        end
      end

      // A lone head starts its next turn at once instead of passing the others
      advance     = 1'b0;
      room_reload = '0;
      if (turn_over) begin
        if (turn_enable && turn_solo) begin
          turn_left_next = quantum_s3[turn_q];
          room_reload    = ROOM_W'(quantum_s3[turn_q]);
        end else begin
          advance        = 1'b1;
          turn_left_next = quantum_s3[turn_next];
          room_reload    = ROOM_W'(quantum_s3[turn_next]);
        end
        turn_room_next = room_reload - ROOM_W'(DISPATCH_CYCLES);
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        turn_left_q <= '0;
        turn_room_q <= -ROOM_W'(DISPATCH_CYCLES);
      end else begin
        turn_left_q <= turn_left_next;
        turn_room_q <= turn_room_next;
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
