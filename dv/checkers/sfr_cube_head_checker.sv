// Cube writer chirp buffer checker

module sfr_cube_head_checker (
  input logic       clk,
  input logic       rst_n,
  input logic       head_conflict,
  input logic [1:0] burst_start,
  input logic [1:0] burst_end,
  input logic [1:0] pending_zero,
  input logic [1:0] buffer_free,
  input logic [7:0] bank_wr_en
);

  // A live channel-chirp always finds its chirp buffer ready for it
  a_no_conflict : assert property (@(posedge clk) disable iff (!rst_n)
    !head_conflict);

  // Bursts are read only out of a held buffer, and never more often than generated
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    a_start_held : assert property (@(posedge clk) disable iff (!rst_n)
      burst_start[buffer] |-> !buffer_free[buffer]);

    a_end_pending : assert property (@(posedge clk) disable iff (!rst_n)
      burst_end[buffer] && !burst_start[buffer] |-> !pending_zero[buffer]);
  end

  // Four lanes land in four distinct banks
  a_four_banks : assert property (@(posedge clk) disable iff (!rst_n)
    (bank_wr_en == '0) || ($countones(bank_wr_en) == 4));

endmodule

bind sfr_cube_head sfr_cube_head_checker u_sfr_cube_head_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .head_conflict (head_conflict),
  .burst_start   ({burst_start && burst_start_buffer, burst_start && !burst_start_buffer}),
  .burst_end     ({burst_end && burst_end_buffer, burst_end && !burst_end_buffer}),
  .pending_zero  ({pending_q[1] == '0, pending_q[0] == '0}),
  .buffer_free   ({state_q[1] == BUF_FREE, state_q[0] == BUF_FREE}),
  .bank_wr_en    (bank_wr_en_s6)
);
