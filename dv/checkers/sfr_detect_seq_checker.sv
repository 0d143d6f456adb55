// Detection sequencer assertions

module sfr_detect_seq_checker
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
#(
  parameter int FEED_DEPTH  = 12,
  parameter int RANGE_DEPTH = 4,
  parameter int ROWQ_DEPTH  = 4
) (
  input logic        clk,
  input logic        rst_n,
  input logic        ret_feed,
  input logic        range_push,
  input logic        row_load,
  input logic [4:0]  feed_count,
  input logic [4:0]  range_count,
  input logic [4:0]  rowq_count,
  input logic        job_start,
  input logic        job_hazard,
  input logic        seq_cfar_feed_valid,
  input logic        seq_cfar_feed_ready,
  input logic        seq_cfar_range_valid,
  input logic        seq_cfar_range_ready
);

  default clocking cb @(posedge clk);
  endclocking

  // Assertions sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Hand-over FIFOs never overflow
  a_feed_room: assert property (ret_feed |-> 32'(feed_count) < FEED_DEPTH);
  a_range_room: assert property (range_push |-> 32'(range_count) < RANGE_DEPTH);
  a_rowq_room: assert property (row_load |-> 32'(rowq_count) < ROWQ_DEPTH);

  // Never underflow
  a_feed_pop: assert property (seq_cfar_feed_ready |-> seq_cfar_feed_valid);
  a_range_pop: assert property (seq_cfar_range_ready |-> seq_cfar_range_valid);

  // A training-sum word is never read while its update is pending
  a_sum_hazard: assert property (job_start |-> !job_hazard);

endmodule

bind sfr_detect_seq sfr_detect_seq_checker #(
  .FEED_DEPTH  (FEED_DEPTH),
  .RANGE_DEPTH (RANGE_DEPTH),
  .ROWQ_DEPTH  (ROWQ_DEPTH)
) u_sfr_detect_seq_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .ret_feed             (ret_feed),
  .range_push           (range_push_q),
  .row_load             (row_load),
  .feed_count           (5'(feed_count)),
  .range_count          (5'(range_count)),
  .rowq_count           (5'(rowq_count)),
  .job_start            (job_start),
  .job_hazard           (job_hazard),
  .seq_cfar_feed_valid  (seq_cfar_feed_valid),
  .seq_cfar_feed_ready  (seq_cfar_feed_ready),
  .seq_cfar_range_valid (seq_cfar_range_valid),
  .seq_cfar_range_ready (seq_cfar_range_ready)
);
