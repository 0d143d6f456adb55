// Job buckets, one per head

module sfr_sched_bucket
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS = NUM_HEADS_MAX,
  parameter int  COST_W    = 18,
  localparam int LEVEL_W   = 30
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic [NUM_HEADS-1:0]              bucket_enable,
  input  logic [NUM_HEADS-1:0][15:0]        bucket_rate,
  input  logic [NUM_HEADS-1:0][23:0]        bucket_depth,
  input  logic [NUM_HEADS-1:0][COST_W-1:0]  doppler_bytes,
  input  logic [NUM_HEADS-1:0][COST_W-1:0]  angle_bytes,
  input  logic                              doppler_debit,
  input  logic [HEAD_W-1:0]                 doppler_debit_head,
  input  logic                              angle_debit,
  input  logic [HEAD_W-1:0]                 angle_debit_head,
  output logic [NUM_HEADS-1:0]              doppler_covered,
  output logic [NUM_HEADS-1:0]              angle_covered
);

  typedef logic signed [LEVEL_W-1:0] level_t;

  // Levels in sixteenths of a byte, signed because both engines may debit one head at once
  level_t [NUM_HEADS-1:0] level_q;

  // Settings, registered so that the settings inputs pass no adder before a flop
  logic   [NUM_HEADS-1:0] enable_q;
  level_t [NUM_HEADS-1:0] rate_q;
  level_t [NUM_HEADS-1:0] depth_q;
  level_t [NUM_HEADS-1:0] headroom_q;

  // Register the settings, and the depth less one refill for the saturation compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q   <= '0;
      rate_q     <= '0;
      depth_q    <= '0;
      headroom_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        enable_q[h]   <= bucket_enable[h];
        rate_q[h]     <= $signed(LEVEL_W'(bucket_rate[h]));
        depth_q[h]    <= $signed(LEVEL_W'({bucket_depth[h], 4'd0}));
        headroom_q[h] <= $signed(LEVEL_W'({bucket_depth[h], 4'd0})) - $signed(LEVEL_W'(bucket_rate[h]));
      end
    end
  end

  // Admission against the level registered at the start of the cycle
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      doppler_covered[h] = !enable_q[h]
                        || (level_q[h] >= $signed(LEVEL_W'({doppler_bytes[h], 4'd0})));
      angle_covered[h]   = !enable_q[h]
                        || (level_q[h] >= $signed(LEVEL_W'({angle_bytes[h], 4'd0})));
    end
  end

  // Refill, debit at the decision, saturate at the depth
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        level_t doppler_cost;
        level_t angle_cost;
        level_t [3:0] drawn;
        level_t [3:0] refilled;
        logic [3:0] full;
        logic [1:0] debit;

        // Compare the debited level against the depth less the refill, so the late decisions
        // pass one adder before the select
        doppler_cost = $signed(LEVEL_W'({doppler_bytes[h], 4'd0}));
        angle_cost   = $signed(LEVEL_W'({angle_bytes[h], 4'd0}));
        drawn[0]     = level_q[h];
        drawn[1]     = level_q[h] - doppler_cost;
        drawn[2]     = level_q[h] - angle_cost;
        drawn[3]     = drawn[1] - angle_cost;
        for (int k = 0; k < 4; k++) begin
          full[k]     = drawn[k] > headroom_q[h];
          refilled[k] = drawn[k] + rate_q[h];
        end

        debit[0] = doppler_debit && (doppler_debit_head == HEAD_W'(h));
        debit[1] = angle_debit && (angle_debit_head == HEAD_W'(h));
        if (!enable_q[h] || full[debit]) begin
          level_q[h] <= depth_q[h];
        end else begin
          level_q[h] <= refilled[debit];
        end
      end
    end
  end

endmodule
