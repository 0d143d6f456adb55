// Per-ID slot order of outstanding transactions

module sfr_fabric_order #(
  parameter int            NUM_IDS = 16,
  parameter int            DEPTH   = 32,
  parameter logic [15:0]   ID_USED = 16'hFFFF,
  localparam int           ID_W    = $clog2(NUM_IDS),
  localparam int           COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic                              clk,
  input  logic                              rst_n,

  input  logic                              push_valid,
  input  logic [ID_W-1:0]                   push_id,
  input  logic                              push_slot,

  input  logic                              pop_valid,
  input  logic [ID_W-1:0]                   pop_id,

  output logic [NUM_IDS-1:0]                front_slot,
  output logic [NUM_IDS-1:0][COUNT_W-1:0]   count
);

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id
    if (ID_USED[id]) begin : g_used
      logic [COUNT_W-1:0] count_q;
      logic [DEPTH-1:0]   slot_q;
      logic               push_here;
      logic               pop_here;
      logic [COUNT_W-1:0] tail;
      logic [DEPTH-1:0]   slot_next;

      assign push_here = push_valid && (push_id == ID_W'(id));
      assign pop_here  = pop_valid && (pop_id == ID_W'(id)) && (count_q != '0);
      assign tail      = count_q - COUNT_W'(pop_here);

      // Shift out the front, place the new entry behind the last one
      always_comb begin
        slot_next = pop_here ? (slot_q >> 1) : slot_q;
        for (int entry = 0; entry < DEPTH; entry++) begin
          if (push_here && (tail == COUNT_W'(entry))) begin
            slot_next[entry] = push_slot;
          end
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
        end else if (push_here || pop_here) begin
          count_q <= count_q + COUNT_W'(push_here) - COUNT_W'(pop_here);
        end
      end

      always_ff @(posedge clk) begin
        if (push_here || pop_here) begin
          slot_q <= slot_next;
        end
      end

      assign front_slot[id] = slot_q[0];
      assign count[id]      = count_q;
    end else begin : g_unused
      assign front_slot[id] = 1'b0;
      assign count[id]      = '0;
    end
  end

endmodule
