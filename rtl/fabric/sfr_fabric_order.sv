// Per-ID order and response timers of outstanding transactions

module sfr_fabric_order
  import sfr_pkg::*;
#(
  parameter int          NUM_IDS = 16,
  parameter int          DEPTH   = 16,
  parameter logic [15:0] ID_USED = 16'hFFFF,
  parameter bit          READ    = 1'b0,
  localparam int         ID_W    = $clog2(NUM_IDS),
  localparam int         COUNT_W = $clog2(DEPTH + 1),
  localparam int         INDEX_W = $clog2(DEPTH)
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic [RESP_LIMIT_W-1:0]           limit,

  input  logic                              push_valid,
  input  logic [ID_W-1:0]                   push_id,
  input  logic                              push_slot,
  input  logic [3:0]                        push_len,

  input  logic                              pop_valid,
  input  logic [ID_W-1:0]                   pop_id,
  input  logic                              beat_valid,
  input  logic                              claim_valid,
  input  logic [ID_W-1:0]                   claim_id,

  output logic [NUM_IDS-1:0]                front_slot,
  output logic [NUM_IDS-1:0][COUNT_W-1:0]   count,
  output logic [NUM_IDS-1:0]                answered,
  output logic [NUM_IDS-1:0]                unanswered,
  output logic [NUM_IDS-1:0][3:0]           next_len,
  output logic [NUM_IDS-1:0][3:0]           next_beat,
  output logic [NUM_IDS-1:0]                fire
);

  for (genvar id = 0; id < NUM_IDS; id++) begin : g_id
    if (ID_USED[id]) begin : g_used
      logic [COUNT_W-1:0]      count_q;
      logic [COUNT_W-1:0]      answered_q;
      logic [DEPTH-1:0]        slot_q;
      logic [RESP_LIMIT_W-1:0] timer_q;
      logic                    fire_q;
      logic                    push_here;
      logic                    pop_here;
      logic                    claim_here;
      logic                    load;
      logic [COUNT_W-1:0]      tail;
      logic [DEPTH-1:0]        slot_next;

      assign push_here  = push_valid && (push_id == ID_W'(id));
      assign pop_here   = pop_valid && (pop_id == ID_W'(id)) && (count_q != '0);
      assign claim_here = claim_valid && (claim_id == ID_W'(id));
      assign tail       = count_q - COUNT_W'(pop_here);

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
          count_q    <= '0;
          answered_q <= '0;
        end else begin
          if (push_here || pop_here) begin
            count_q <= count_q + COUNT_W'(push_here) - COUNT_W'(pop_here);
          end
          if (claim_here || (pop_here && (answered_q != '0))) begin
            answered_q <= answered_q + COUNT_W'(claim_here)
                        - COUNT_W'(pop_here && (answered_q != '0));
          end
        end
      end

      always_ff @(posedge clk) begin
        if (push_here || pop_here) begin
          slot_q <= slot_next;
        end
      end

      // Time the front from its grant or from the completion ahead of it
      assign load = (push_here && (tail == '0)) || (pop_here && (tail != '0));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          timer_q <= '0;
          fire_q  <= 1'b0;
        end else begin
          if (load) begin
            timer_q <= limit;
          end else if ((count_q != '0) && (timer_q != '0)) begin
            timer_q <= timer_q - 1'b1;
          end
          fire_q <= (count_q != '0) && (answered_q == '0) && !pop_here
                 && (timer_q == RESP_LIMIT_W'(1));
        end
      end

      // Lengths of the entries and the beats of the front already delivered
      if (READ) begin : g_read
        logic [DEPTH-1:0][3:0] len_q;
        logic [DEPTH-1:0][3:0] len_next;
        logic [3:0]            front_beat_q;

        always_comb begin
          len_next = len_q;
          if (pop_here) begin
            for (int entry = 0; entry < DEPTH - 1; entry++) begin
              len_next[entry] = len_q[entry + 1];
            end
          end
          for (int entry = 0; entry < DEPTH; entry++) begin
            if (push_here && (tail == COUNT_W'(entry))) begin
              len_next[entry] = push_len;
            end
          end
        end

        always_ff @(posedge clk) begin
          if (push_here || pop_here) begin
            len_q <= len_next;
          end
        end

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            front_beat_q <= '0;
          end else if (pop_here) begin
            front_beat_q <= '0;
          end else if (beat_valid && (pop_id == ID_W'(id))) begin
            front_beat_q <= front_beat_q + 1'b1;
          end
        end

        assign next_len[id]  = len_q[answered_q[INDEX_W-1:0]];
        assign next_beat[id] = (answered_q == '0) ? front_beat_q : '0;
      end else begin : g_write
        logic unused_ok;
        assign unused_ok     = ^{push_len, beat_valid};
        assign next_len[id]  = '0;
        assign next_beat[id] = '0;
      end

      assign front_slot[id] = slot_q[0];
      assign count[id]      = count_q;
      assign answered[id]   = (answered_q != '0);
      assign unanswered[id] = (count_q != answered_q);
      assign fire[id]       = fire_q;
    end else begin : g_unused
      assign front_slot[id] = 1'b0;
      assign count[id]      = '0;
      assign answered[id]   = 1'b0;
      assign unanswered[id] = 1'b0;
      assign next_len[id]   = '0;
      assign next_beat[id]  = '0;
      assign fire[id]       = 1'b0;
    end
  end

endmodule
