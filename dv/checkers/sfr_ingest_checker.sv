// Ingest checker

module sfr_ingest_checker
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      dispatch_empty,
  input logic [HEAD_W-1:0]         dispatch_head,
  input logic [NUM_HEADS-1:0]      purge,
  input logic [1:0]                pipe_rd_en,
  input logic [1:0][HEAD_W-1:0]    pipe_rd_head,
  input logic [NUM_HEADS-1:0]      input_done
);

  logic [NUM_HEADS-1:0] purge_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_q <= '0;
    end else begin
      purge_q <= purge;
    end
  end

  // A dispatch finds a buffered channel-chirp unless the head is being purged
  a_dispatch_has_entry : assert property (@(posedge clk) disable iff (!rst_n)
    dispatch_empty |-> purge[dispatch_head] || purge_q[dispatch_head]);

  // A head is read by one pipe at a time
  a_one_reader : assert property (@(posedge clk) disable iff (!rst_n)
    (pipe_rd_en == 2'b11) |-> (pipe_rd_head[0] != pipe_rd_head[1]));

  c_input_done : cover property (@(posedge clk) disable iff (!rst_n)
    input_done != '0);

endmodule

bind sfr_ingest sfr_ingest_checker #(
  .NUM_HEADS (NUM_HEADS)
) u_sfr_ingest_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .dispatch_empty (dispatch_empty),
  .dispatch_head  (dispatch_head),
  .purge          (sched_head_purge),
  .pipe_rd_en     (pipe_rd_en),
  .pipe_rd_head   (pipe_rd_head),
  .input_done     (ingest_sched_input_done)
);
