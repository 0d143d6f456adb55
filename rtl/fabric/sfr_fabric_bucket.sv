// Stream buckets, one per head

module sfr_fabric_bucket
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS   = NUM_HEADS_MAX,
  parameter int  RESET_BYTES = 0,
  localparam int LEVEL_W     = 30
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic [NUM_HEADS-1:0]              bucket_enable,
  input  logic [NUM_HEADS-1:0][15:0]        bucket_rate,
  input  logic [NUM_HEADS-1:0][23:0]        bucket_depth,
  input  logic [NUM_HEADS-1:0]              cube_fabric_stream_take,
  input  logic [NUM_HEADS-1:0][3:0]         cube_fabric_stream_len,
  output logic [NUM_HEADS-1:0]              fabric_cube_stream_open
);

  typedef logic signed [LEVEL_W-1:0] level_t;

  // Levels in sixteenths of a byte, below zero by at most one burst
  level_t [NUM_HEADS-1:0] level_q;

  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      fabric_cube_stream_open[h] = !level_q[h][LEVEL_W-1];
    end
  end

  // Refill every cycle, debit 32 bytes per beat of a taken burst, saturate at the depth
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= {NUM_HEADS{LEVEL_W'(RESET_BYTES) << 4}};
    end else begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        level_t depth;
        level_t next;
        depth = $signed(LEVEL_W'({bucket_depth[h], 4'd0}));
        next  = level_q[h] + $signed(LEVEL_W'(bucket_rate[h]));
        if (cube_fabric_stream_take[h]) begin
          next = next - $signed(LEVEL_W'((32'(cube_fabric_stream_len[h]) + 32'd1) << 9));
        end
        if (!bucket_enable[h] || (next > depth)) begin
          level_q[h] <= depth;
        end else begin
          level_q[h] <= next;
        end
      end
    end
  end

endmodule
