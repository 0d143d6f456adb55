// Doppler tile reader checker

module sfr_doppler_reader_checker
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input logic                                clk,
  input logic                                rst_n,
  input logic                                fabric_doppler_rdat_valid,
  input sfr_mem_rdat_t                       fabric_doppler_rdat,
  input logic                                active_q,
  input logic [HEAD_W-1:0]                   tile_head,
  input logic                                take,
  input logic                                owed_head,
  input logic                                give_up,
  input logic                                abandon,
  input logic [NUM_HEADS-1:0][BEATS_W-1:0]   discard_q,
  input logic [BEATS_W-1:0]                  issued_q,
  input logic [BEATS_W-1:0]                  received_q
);

  localparam int TILE_BEATS_MAX = TILE_SAMPLES / SAMPLES_PER_BEAT;
  localparam int DISCARD_MAX = (1 << BEATS_W) - 1;

  // Every beat is either owed to an abandoned tile or data of the tile being read
  a_beat_owner : assert property (@(posedge clk) disable iff (!rst_n)
    fabric_doppler_rdat_valid |-> owed_head
      || (take && fabric_doppler_rdat.head == tile_head));

  a_give_up_abandoned : assert property (@(posedge clk) disable iff (!rst_n)
    give_up |-> active_q && abandon);

  // A tile owes at most its own beats, and the count never wraps
  a_owed_in_tile : assert property (@(posedge clk) disable iff (!rst_n)
    give_up |-> 32'(issued_q - received_q) <= TILE_BEATS_MAX);

  a_owed_fits : assert property (@(posedge clk) disable iff (!rst_n)
    give_up |-> 32'(discard_q[tile_head]) + 32'(issued_q - received_q) <= DISCARD_MAX);

  c_give_up_owed : cover property (@(posedge clk) disable iff (!rst_n)
    give_up && $past(active_q) && fabric_doppler_rdat_valid);

  c_discard_beat : cover property (@(posedge clk) disable iff (!rst_n)
    fabric_doppler_rdat_valid && owed_head);

  c_discard_while_reading : cover property (@(posedge clk) disable iff (!rst_n)
    fabric_doppler_rdat_valid && owed_head && active_q);

endmodule

bind sfr_doppler_reader sfr_doppler_reader_checker #(
  .NUM_HEADS(NUM_HEADS)
) u_sfr_doppler_reader_checker (
  .clk                       (clk),
  .rst_n                     (rst_n),
  .fabric_doppler_rdat_valid (fabric_doppler_rdat_valid),
  .fabric_doppler_rdat       (fabric_doppler_rdat),
  .active_q                  (active_q),
  .tile_head                 (tile_q.tag.head),
  .take                      (take),
  .owed_head                 (owed_head),
  .give_up                   (give_up),
  .abandon                   (abandon),
  .discard_q                 (discard_q),
  .issued_q                  (issued_q),
  .received_q                (received_q)
);
