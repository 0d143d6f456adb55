// Angle elevation checker

module sfr_angle_elevation_checker (
  input logic clk,
  input logic rst_n,
  input logic side_push,
  input logic side_in_ready,
  input logic side_pop,
  input logic side_valid,
  input logic bypass_push,
  input logic bypass_in_ready,
  input logic bypass_pop,
  input logic bypass_valid
);

  // Item and bypass queues never overflow or underflow
  a_side_room : assert property (@(posedge clk) disable iff (!rst_n)
    side_push |-> side_in_ready);

  a_side_order : assert property (@(posedge clk) disable iff (!rst_n)
    side_pop |-> side_valid);

  a_bypass_room : assert property (@(posedge clk) disable iff (!rst_n)
    bypass_push |-> bypass_in_ready);

  a_bypass_order : assert property (@(posedge clk) disable iff (!rst_n)
    bypass_pop |-> bypass_valid);

endmodule

bind sfr_angle_elevation sfr_angle_elevation_checker u_sfr_angle_elevation_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .side_push       (feed && (beat_q == '0)),
  .side_in_ready   (side_in_ready),
  .side_pop        (side_pop),
  .side_valid      (side_valid),
  .bypass_push     (feed && bypass_q),
  .bypass_in_ready (bypass_in_ready),
  .bypass_pop      (bypass_pop),
  .bypass_valid    (bypass_valid)
);
