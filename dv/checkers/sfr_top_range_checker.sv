// Range order checker

module sfr_top_range_checker
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input logic                  clk,
  input logic                  rst_n,
  // The checker reads only the header and marker fields of the beats
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [1:0]            ingest_range_valid,
  input sfr_range_in_t [1:0]   ingest_range_beat,
  input logic [1:0]            range_cube_valid,
  input sfr_range_out_t [1:0]  range_cube_beat
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int PIPES   = 2;
  localparam int DEPTH   = 32;
  localparam int PTR_W   = $clog2(DEPTH);
  localparam int COUNT_W = PTR_W + 1;

  typedef struct packed {
    sfr_tag_t           tag;
    logic [CHIRP_W-1:0] chirp;
    logic [RX_W-1:0]    rx;
  } job_id_t;

  logic    [NUM_HEADS-1:0]                   input_open_q;
  logic    [NUM_HEADS-1:0]                   last_pipe_q;
  logic    [NUM_HEADS-1:0][PTR_W-1:0]        write_ptr_q;
  logic    [NUM_HEADS-1:0][PTR_W-1:0]        read_ptr_q;
  logic    [NUM_HEADS-1:0][COUNT_W-1:0]      count_q;
  job_id_t [NUM_HEADS-1:0][DEPTH-1:0]        order_q;

  logic    [NUM_HEADS-1:0][PIPES-1:0]        head_in;
  logic    [NUM_HEADS-1:0][PIPES-1:0]        head_start;
  logic    [NUM_HEADS-1:0][PIPES-1:0]        head_end;
  logic    [NUM_HEADS-1:0][PIPES-1:0]        head_out_first;
  job_id_t [PIPES-1:0]                       in_id;
  job_id_t [PIPES-1:0]                       out_id;
  job_id_t [NUM_HEADS-1:0]                   expected;

  // Decode the beats of both pipes by head
  always_comb begin
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      in_id[pipe].tag    = ingest_range_beat[pipe].hdr.tag;
      in_id[pipe].chirp  = ingest_range_beat[pipe].hdr.chirp;
      in_id[pipe].rx     = ingest_range_beat[pipe].hdr.rx;
      out_id[pipe].tag   = range_cube_beat[pipe].hdr.tag;
      out_id[pipe].chirp = range_cube_beat[pipe].hdr.chirp;
      out_id[pipe].rx    = range_cube_beat[pipe].hdr.rx;
    end
    for (int head = 0; head < NUM_HEADS; head++) begin
      for (int pipe = 0; pipe < PIPES; pipe++) begin
        head_in[head][pipe]        = ingest_range_valid[pipe]
                                  && (ingest_range_beat[pipe].hdr.tag.head == HEAD_W'(head));
        head_start[head][pipe]     = head_in[head][pipe] && ingest_range_beat[pipe].first;
        head_end[head][pipe]       = head_in[head][pipe] && ingest_range_beat[pipe].last;
        head_out_first[head][pipe] = range_cube_valid[pipe] && range_cube_beat[pipe].first
                                  && (range_cube_beat[pipe].hdr.tag.head == HEAD_W'(head));
      end
      expected[head] = order_q[head][read_ptr_q[head]];
    end
  end

  // Track each head's open input and the order its jobs entered the pipes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_open_q <= '0;
      last_pipe_q  <= '0;
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      count_q      <= '0;
    end else begin
      for (int head = 0; head < NUM_HEADS; head++) begin
        logic push;
        logic pop;
        push = |head_start[head];
        pop  = |head_out_first[head];
        if (|head_end[head]) begin
          input_open_q[head] <= 1'b0;
        end else if (push) begin
          input_open_q[head] <= 1'b1;
        end
        if (push) begin
          last_pipe_q[head] <= head_start[head][1];
          order_q[head][write_ptr_q[head]] <= head_start[head][1] ? in_id[1] : in_id[0];
          write_ptr_q[head] <= write_ptr_q[head] + 1'b1;
        end
        if (pop) begin
          read_ptr_q[head] <= read_ptr_q[head] + 1'b1;
        end
        count_q[head] <= count_q[head] + COUNT_W'(push) - COUNT_W'(pop);
      end
    end
  end

  for (genvar head = 0; head < NUM_HEADS; head++) begin : g_head
    // A head's input enters one pipe at a time, and its next job starts after the last beat
    a_input_one_pipe : assert property (@(posedge clk) disable iff (!rst_n)
      head_in[head] != 2'b11);

    a_input_serial : assert property (@(posedge clk) disable iff (!rst_n)
      |head_start[head] |-> !input_open_q[head]);

    // A head's jobs leave the pipes in the order they entered, whichever pipes they took
    a_output_known : assert property (@(posedge clk) disable iff (!rst_n)
      |head_out_first[head] |-> (count_q[head] != '0));

    a_output_order : assert property (@(posedge clk) disable iff (!rst_n)
      |head_out_first[head] |-> (head_out_first[head][1] ? out_id[1] : out_id[0]) == expected[head]);

    a_order_room : assert property (@(posedge clk) disable iff (!rst_n)
      |head_start[head] |-> (count_q[head] < COUNT_W'(DEPTH)) || (|head_out_first[head]));

    // A head's job takes the other pipe while its previous output is still inside
    c_pipe_switch : cover property (@(posedge clk) disable iff (!rst_n)
      (count_q[head] != '0) && head_start[head][!last_pipe_q[head]]);
  end

endmodule

bind sfr_top sfr_top_range_checker #(
  .NUM_HEADS (NUM_HEADS)
) u_sfr_top_range_checker (
  .clk                (clk),
  .rst_n              (core_rst_n),
  .ingest_range_valid (ingest_range_valid),
  .ingest_range_beat  (ingest_range_beat),
  .range_cube_valid   (range_cube_valid),
  .range_cube_beat    (range_cube_beat)
);
