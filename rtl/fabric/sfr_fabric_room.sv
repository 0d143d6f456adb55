// Held requests and client room of one pool per head

module sfr_fabric_room
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS  = NUM_HEADS_MAX,
  parameter int  NUM_TAKERS = 2,
  parameter int  CAP        = 4,
  localparam int HELD_W     = $clog2(CAP + 3 * NUM_TAKERS + 1),
  localparam int FREE_W     = HELD_W + 2
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic [NUM_HEADS-1:0]                  head_stopped,
  input  logic [NUM_TAKERS-1:0]                 take_valid,
  input  logic [NUM_TAKERS-1:0][HEAD_W-1:0]     take_head,
  input  logic [NUM_TAKERS-1:0]                 wait_valid,
  input  logic [NUM_TAKERS-1:0][HEAD_W-1:0]     wait_head,
  input  logic                                  want_valid,
  input  logic [HEAD_W-1:0]                     want_head,
  input  logic                                  refuse_valid,
  input  logic [HEAD_W-1:0]                     refuse_head,
  input  logic                                  retire_valid,
  input  logic [HEAD_W-1:0]                     retire_head,
  output logic [NUM_TAKERS-1:0][NUM_HEADS-1:0]  room,
  output logic [NUM_HEADS-1:0][HELD_W-1:0]      held
);

  logic [NUM_HEADS-1:0][HELD_W-1:0]     held_q;
  logic [NUM_HEADS-1:0][HELD_W-1:0]     held_next;
  logic [NUM_TAKERS-1:0][NUM_HEADS-1:0] room_q;
  logic [NUM_TAKERS-1:0][NUM_HEADS-1:0] room_next;
  logic [NUM_TAKERS-1:0][NUM_HEADS-1:0] waiting;
  logic [NUM_HEADS-1:0]                 wanted;

  // Held count after this cycle's takes, refusals and retirements
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      held_next[head] = held_q[head]
                      - HELD_W'(refuse_valid && (refuse_head == HEAD_W'(head)))
                      - HELD_W'(retire_valid && (retire_head == HEAD_W'(head)));
      for (int taker = 0; taker < NUM_TAKERS; taker++) begin
        held_next[head] = held_next[head] + HELD_W'(take_valid[taker] && (take_head[taker] == HEAD_W'(head)));
        waiting[taker][head] = wait_valid[taker] && (wait_head[taker] == HEAD_W'(head));
      end
      wanted[head] = want_valid && (want_head == HEAD_W'(head));
    end
  end

  // Keep the room of a waiting request and hand the free units to the others. The last unit goes
  // to the second taker while it offers a request of the head without room, else to the first.
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      logic signed [FREE_W-1:0] free;
      free = FREE_W'(CAP) - FREE_W'(held_next[head]);
      for (int taker = 0; taker < NUM_TAKERS; taker++) begin
        free = free - FREE_W'(waiting[taker][head]);
      end
      for (int taker = 0; taker < NUM_TAKERS; taker++) begin
        room_next[taker][head] = waiting[taker][head] || (free >= FREE_W'(2))
                              || ((free == FREE_W'(1)) && ((NUM_TAKERS == 1) || (wanted[head] == (taker == 1))));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      room_q <= '1;
    end else begin
      held_q <= held_next;
      room_q <= room_next;
    end
  end

  // A stopped head's requests are taken at once and refused
  always_comb begin
    for (int taker = 0; taker < NUM_TAKERS; taker++) begin
      room[taker] = room_q[taker] | head_stopped;
    end
  end

  assign held = held_q;

endmodule
