// Cube writer chirp buffer checker

module sfr_cube_head_checker
  import sfr_cube_pkg::*;
(
  input logic                  clk,
  input logic                  rst_n,
  input logic                  head_conflict,
  input logic                  burst_start,
  input logic [CUBE_SLOT_W-1:0] burst_start_buffer,
  input logic                  burst_end,
  input logic [CUBE_SLOT_W-1:0] burst_end_buffer,
  input logic [CUBE_SLOTS-1:0] pending_zero,
  input logic [CUBE_SLOTS-1:0] buffer_free,
  input logic [CUBE_SLOTS-1:0] slot_used,
  input logic [2:0]            reserved,
  input logic [7:0]            bank_wr_en
);

  // A live channel-chirp always finds its chirp buffer ready for it
  a_no_conflict : assert property (@(posedge clk) disable iff (!rst_n)
    !head_conflict);

  // Bursts are read only out of a held buffer, and never more often than generated
  for (genvar buffer = 0; buffer < CUBE_SLOTS; buffer++) begin : g_buffer
    a_start_held : assert property (@(posedge clk) disable iff (!rst_n)
      burst_start && (burst_start_buffer == CUBE_SLOT_W'(buffer)) |-> !buffer_free[buffer]);

    a_end_pending : assert property (@(posedge clk) disable iff (!rst_n)
      burst_end && (burst_end_buffer == CUBE_SLOT_W'(buffer))
      && !(burst_start && (burst_start_buffer == CUBE_SLOT_W'(buffer))) |-> !pending_zero[buffer]);
  end

  // Slots held and reserved never exceed the slots there are
  a_slots_bound : assert property (@(posedge clk) disable iff (!rst_n)
    ($countones(slot_used) + 32'(reserved)) <= CUBE_SLOTS);

  // Four lanes land in four distinct banks
  a_four_banks : assert property (@(posedge clk) disable iff (!rst_n)
    (bank_wr_en == '0) || ($countones(bank_wr_en) == 4));

  c_three_chirps : cover property (@(posedge clk) disable iff (!rst_n)
    ($countones(slot_used) + 32'(reserved)) >= 3);

endmodule

bind sfr_cube_head sfr_cube_head_checker u_sfr_cube_head_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .head_conflict      (head_conflict),
  .burst_start        (burst_start),
  .burst_start_buffer (burst_start_buffer),
  .burst_end          (burst_end),
  .burst_end_buffer   (burst_end_buffer),
  .pending_zero       ({pending_q[3] == '0, pending_q[2] == '0, pending_q[1] == '0, pending_q[0] == '0}),
  .buffer_free        ({state_q[3] == BUF_FREE, state_q[2] == BUF_FREE, state_q[1] == BUF_FREE,
                        state_q[0] == BUF_FREE}),
  .slot_used          (slot_used),
  .reserved           (reserved_q),
  .bank_wr_en         (bank_wr_en_s6)
);
