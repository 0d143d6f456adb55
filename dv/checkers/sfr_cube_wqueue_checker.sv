// Cube writer write queue checker

module sfr_cube_wqueue_checker #(
  parameter int QUEUE_DEPTH = 64
) (
  input logic                             clk,
  input logic                             rst_n,
  input logic                             wdat_push,
  input logic [$clog2(QUEUE_DEPTH+1)-1:0] stored,
  input logic                             req_push,
  input logic                             req_in_ready,
  input logic                             prefetch_push,
  input logic                             prefetch_in_ready,
  input logic                             wdat_valid,
  input logic                             burst_valid
);

  // The data RAM, the request FIFO and the prefetch queue never overflow
  a_data_room : assert property (@(posedge clk) disable iff (!rst_n)
    wdat_push |-> (stored < ($clog2(QUEUE_DEPTH+1))'(QUEUE_DEPTH - 1)));

  a_req_room : assert property (@(posedge clk) disable iff (!rst_n)
    req_push |-> req_in_ready);

  a_prefetch_room : assert property (@(posedge clk) disable iff (!rst_n)
    prefetch_push |-> prefetch_in_ready);

  // Every beat offered belongs to an accepted burst whose length is known
  a_burst_known : assert property (@(posedge clk) disable iff (!rst_n)
    wdat_valid |-> burst_valid);

endmodule

bind sfr_cube_wqueue sfr_cube_wqueue_checker #(
  .QUEUE_DEPTH (QUEUE_DEPTH)
) u_sfr_cube_wqueue_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .wdat_push         (wdat_push),
  .stored            (stored_q),
  .req_push          (req_push),
  .req_in_ready      (req_in_ready),
  .prefetch_push     (read_pipe_q[1]),
  .prefetch_in_ready (prefetch_in_ready),
  .wdat_valid        (cube_fabric_wdat_valid),
  .burst_valid       (burst_valid)
);
