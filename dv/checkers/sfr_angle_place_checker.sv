// Angle placement checker

module sfr_angle_place_checker
  import sfr_pkg::*;
  import sfr_angle_pkg::*;
(
  input logic                 clk,
  input logic                 rst_n,
  input logic                 write_valid_s7,
  input logic                 write_in_ready,
  input logic                 start,
  input logic                 meta_in_ready,
  input logic                 meta_pop,
  input logic                 meta_valid,
  input logic                 grid_in_ready,
  input logic                 do_write0,
  input logic                 do_write1,
  input logic                 write_bank,
  input logic [1:0]           bank_free_q,
  input logic                 azimuth_place_rd_en,
  input logic                 azimuth_place_rd_bank,
  input logic                 azimuth_place_release_valid,
  input logic                 azimuth_place_release_bank,
  input logic                 place_gather_rd_en,
  input logic [GATHER_SLOT_W-1:0] place_gather_rd_slot,
  input logic [GATHER_SLOTS-1:0]  gather_place_slot_full
);

  // Queues never overflow or underflow
  a_write_room : assert property (@(posedge clk) disable iff (!rst_n)
    write_valid_s7 |-> write_in_ready);

  a_meta_room : assert property (@(posedge clk) disable iff (!rst_n)
    start |-> meta_in_ready);

  a_meta_order : assert property (@(posedge clk) disable iff (!rst_n)
    meta_pop |-> meta_valid && grid_in_ready);

  // Grid banks: placement writes only its own, the feeder reads and releases only placed ones
  a_write_owned : assert property (@(posedge clk) disable iff (!rst_n)
    do_write0 || do_write1 |-> !bank_free_q[write_bank]);

  a_read_owned : assert property (@(posedge clk) disable iff (!rst_n)
    azimuth_place_rd_en |-> !bank_free_q[azimuth_place_rd_bank]);

  a_release_owned : assert property (@(posedge clk) disable iff (!rst_n)
    azimuth_place_release_valid |-> !bank_free_q[azimuth_place_release_bank]);

  // Gathered data is read only once all of it has arrived
  a_read_full : assert property (@(posedge clk) disable iff (!rst_n)
    place_gather_rd_en |-> gather_place_slot_full[place_gather_rd_slot]);

endmodule

bind sfr_angle_place sfr_angle_place_checker u_sfr_angle_place_checker (
  .clk                         (clk),
  .rst_n                       (rst_n),
  .write_valid_s7              (write_valid_s7),
  .write_in_ready              (write_in_ready),
  .start                       (start),
  .meta_in_ready               (meta_in_ready),
  .meta_pop                    (meta_pop),
  .meta_valid                  (meta_valid),
  .grid_in_ready               (grid_in_ready),
  .do_write0                   (do_write0),
  .do_write1                   (do_write1),
  .write_bank                  (write_head.bank),
  .bank_free_q                 (bank_free_q),
  .azimuth_place_rd_en         (azimuth_place_rd_en),
  .azimuth_place_rd_bank       (azimuth_place_rd_bank),
  .azimuth_place_release_valid (azimuth_place_release_valid),
  .azimuth_place_release_bank  (azimuth_place_release_bank),
  .place_gather_rd_en          (place_gather_rd_en),
  .place_gather_rd_slot        (place_gather_rd_slot),
  .gather_place_slot_full      (gather_place_slot_full)
);
