// Detection assertions

module sfr_detect_checker
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input logic                                  clk,
  input logic                                  rst_n,
  input logic                                  doppler_detect_valid,
  input logic                                  doppler_detect_ready,
  input sfr_nci_t                              doppler_detect_nci,
  input logic [NUM_HEADS-1:0]                  detect_sched_cell_valid,
  input sfr_cell_t [NUM_HEADS-1:0]             detect_sched_cell,
  input logic                                  sched_detect_pop_valid,
  input logic [HEAD_W-1:0]                     sched_detect_pop_head,
  input logic                                  detect_angle_valid,
  input sfr_cell_t                             detect_angle_cell,
  input logic [NUM_HEADS-1:0]                  push_queue_valid,
  input logic [NUM_HEADS-1:0][QUEUE_CNT_W-1:0] queue_push_fill,
  input logic                                  cfar_push_valid,
  input sfr_detect_ctx_t                       cfar_push_ctx
);

  default clocking cb @(posedge clk);
  endclocking

  // Assertions sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Input handshake holds while valid waits for ready
  property p_nci_hold;
    doppler_detect_valid && !doppler_detect_ready |=>
        doppler_detect_valid && $stable(doppler_detect_nci);
  endproperty
  a_nci_hold: assert property (p_nci_hold);

  // No transfer is accepted while in reset. The first edge is skipped because a simulator
  // applies the asynchronous reset only on its edge.
  a_ready_reset: assert property (disable iff (1'b0)
    !rst_n ##1 !rst_n |-> !doppler_detect_ready);

  // Pops only of a shown cell, never the same head twice in a row
  a_pop_valid: assert property (
    sched_detect_pop_valid |-> detect_sched_cell_valid[sched_detect_pop_head]);

  a_pop_spacing: assert property (sched_detect_pop_valid |=>
      !(sched_detect_pop_valid && sched_detect_pop_head == $past(sched_detect_pop_head)));

  // The popped cell appears exactly one cycle later
  a_angle_timing: assert property (detect_angle_valid == $past(sched_detect_pop_valid));

  sfr_cell_t popped_q;

  always_ff @(posedge clk) begin
    popped_q <= detect_sched_cell[sched_detect_pop_head];
  end

  a_angle_cell: assert property (sched_detect_pop_valid |=> detect_angle_cell == popped_q);

  // Shown cells belong to their own head
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head
    a_cell_head: assert property (
      detect_sched_cell_valid[h] |-> detect_sched_cell[h].tag.head == HEAD_W'(h));

    // Queues never overflow
    a_queue_room: assert property (
      push_queue_valid[h] |-> 32'(queue_push_fill[h]) < CELL_QUEUE_DEPTH);
  end

  // A frame ends on the last cell of a row
  a_frame_end: assert property (
    cfar_push_valid && cfar_push_ctx.frame_end |-> cfar_push_ctx.row_end);

  logic unused_ok;
  assign unused_ok = ^cfar_push_ctx;

endmodule

bind sfr_detect sfr_detect_checker #(
  .NUM_HEADS (NUM_HEADS)
) u_sfr_detect_checker (
  .clk                     (clk),
  .rst_n                   (rst_n),
  .doppler_detect_valid    (doppler_detect_valid),
  .doppler_detect_ready    (doppler_detect_ready),
  .doppler_detect_nci      (doppler_detect_nci),
  .detect_sched_cell_valid (detect_sched_cell_valid),
  .detect_sched_cell       (detect_sched_cell),
  .sched_detect_pop_valid  (sched_detect_pop_valid),
  .sched_detect_pop_head   (sched_detect_pop_head),
  .detect_angle_valid      (detect_angle_valid),
  .detect_angle_cell       (detect_angle_cell),
  .push_queue_valid        (push_queue_valid),
  .queue_push_fill         (queue_push_fill),
  .cfar_push_valid         (cfar_push_valid),
  .cfar_push_ctx           (cfar_push_ctx)
);
