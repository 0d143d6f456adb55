// Outstanding transactions of one pool per head

module sfr_fabric_cap
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS = NUM_HEADS_MAX,
  parameter int  CAP       = 4,
  localparam int COUNT_W   = $clog2(CAP + 1)
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic                              take_valid,
  input  logic [HEAD_W-1:0]                 take_head,
  input  logic                              drop_valid,
  input  logic [HEAD_W-1:0]                 drop_head,
  output logic [NUM_HEADS-1:0]              room,
  output logic [NUM_HEADS-1:0][COUNT_W-1:0] count
);

  logic [NUM_HEADS-1:0][COUNT_W-1:0] count_q;
  logic [NUM_HEADS-1:0][COUNT_W-1:0] count_next;
  logic [NUM_HEADS-1:0]              room_q;

  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      count_next[head] = count_q[head]
                       + COUNT_W'(take_valid && (take_head == HEAD_W'(head)))
                       - COUNT_W'(drop_valid && (drop_head == HEAD_W'(head)));
    end
  end

  // Register the room of each head, so no adder lies on the path to a grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      room_q  <= '1;
    end else begin
      count_q <= count_next;
      for (int head = 0; head < NUM_HEADS; head++) begin
        room_q[head] <= (count_next[head] < COUNT_W'(CAP));
      end
    end
  end

  assign room  = room_q;
  assign count = count_q;

endmodule
