// Doppler write-back beat queue checker

module sfr_doppler_beatq_checker #(
  parameter int DEPTH = 32
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic                        in_valid,
  input logic                        in_ready,
  input logic                        out_valid,
  input logic [$clog2(DEPTH+1)-1:0]  count,
  input logic [$clog2(DEPTH+1)-1:0]  stored,
  input logic                        prefetch_push,
  input logic                        prefetch_in_ready
);

  // The extraction pushes only with a credit
  a_push_room : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> in_ready);

  // Counts stay in range and cover everything held
  a_count_bound : assert property (@(posedge clk) disable iff (!rst_n)
    (32'(count) <= DEPTH) && (stored <= count));

  // Read data always finds room in the prefetch queue
  a_prefetch_room : assert property (@(posedge clk) disable iff (!rst_n)
    prefetch_push |-> prefetch_in_ready);

  // Only held beats are offered
  a_out_held : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> (count != '0));

  c_full : cover property (@(posedge clk) disable iff (!rst_n)
    !in_ready);

endmodule

bind sfr_doppler_beatq sfr_doppler_beatq_checker #(
  .DEPTH (DEPTH)
) u_sfr_doppler_beatq_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .in_valid          (in_valid),
  .in_ready          (in_ready),
  .out_valid         (out_valid),
  .count             (count),
  .stored            (stored_q),
  .prefetch_push     (read_pipe_q[1]),
  .prefetch_in_ready (prefetch_in_ready)
);
