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
  input logic [NUM_HEADS-1:0][QUEUE_CNT_W-1:0] resv_q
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

endmodule

bind sfr_detect_push sfr_detect_push_checker #(
  .NUM_HEADS (NUM_HEADS)
) u_sfr_detect_push_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .cfar_push_valid (cfar_push_valid),
  .cell_head       (cell_head),
  .pick_push_valid (pick_push_valid),
  .pick_push_head  (pick_push_head),
  .resv_q          (resv_q)
);
