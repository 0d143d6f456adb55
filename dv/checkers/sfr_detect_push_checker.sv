// Detection point limit assertions

module sfr_detect_push_checker
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input logic                                  clk,
  input logic                                  rst_n,
  input logic                                  cfar_push_valid,
  input logic [HEAD_W-1:0]                     cell_head,
  input logic                                  pick_push_valid,
  input logic [HEAD_W-1:0]                     pick_push_head,
  input logic [NUM_HEADS-1:0][QUEUE_CNT_W-1:0] resv_q,
  input logic                                  frame_first,
  input logic [NUM_HEADS-1:0]                  sched_head_purge,
  input logic [NUM_HEADS-1:0]                  marker_q,
  input logic [NUM_HEADS-1:0][POINT_CNT_W-1:0] excess_q
);

  default clocking cb @(posedge clk);
  endclocking

  // Assertions sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Every cell from the datapath finds its row's reservation, which is made a cycle after the pick
  a_cell_reserved: assert property (
    cfar_push_valid |-> resv_q[cell_head] != '0
                        || (pick_push_valid && pick_push_head == cell_head));

  // Excess count of each head
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head
    logic excess_clear;
    assign excess_clear = sched_head_purge[h] || marker_q[h]
                       || (cfar_push_valid && cell_head == HEAD_W'(h) && frame_first);

    // A frame's excess count never returns to zero before the frame's marker, a frame start or
    // a purge clears it, so it holds at all ones instead of wrapping
    a_excess_no_wrap: assert property (
      excess_q[h] != '0 && !excess_clear |=> excess_q[h] != '0);

    c_excess_saturated: cover property (excess_q[h] == '1);
  end

endmodule

bind sfr_detect_push sfr_detect_push_checker #(
  .NUM_HEADS (NUM_HEADS)
) u_sfr_detect_push_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .cfar_push_valid  (cfar_push_valid),
  .cell_head        (cell_head),
  .pick_push_valid  (pick_push_valid),
  .pick_push_head   (pick_push_head),
  .resv_q           (resv_q),
  .frame_first      (frame_first),
  .sched_head_purge (sched_head_purge),
  .marker_q         (marker_q),
  .excess_q         (excess_q)
);
