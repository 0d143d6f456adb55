// Point output assertions

module sfr_output_checker
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS   = NUM_HEADS_MAX,
  parameter int CPL_COUNT_W = 4
) (
  input logic                                          clk,
  input logic                                          rst_n,
  input logic                                          angle_output_valid,
  input logic                                          angle_output_ready,
  input sfr_rec_msg_t                                  angle_output_msg,
  input logic                                          output_fabric_req_valid,
  input logic                                          output_fabric_req_ready,
  input sfr_mem_req_t                                  output_fabric_req,
  input logic                                          output_fabric_wdat_valid,
  input logic                                          output_fabric_wdat_ready,
  input sfr_mem_wdat_t                                 output_fabric_wdat,
  input logic                                          fabric_output_bresp_valid,
  input sfr_mem_bresp_t                                fabric_output_bresp,
  input logic                                          output_sched_summary_valid,
  input logic [NUM_HEADS-1:0][$clog2(RECORD_STAGE_DEPTH):0] stage_pack_count,
  input logic [NUM_HEADS-1:0][$clog2(RECORD_STAGE_DEPTH)+1:0] stage_reserve,
  input logic                                          pack_stage_consume,
  input logic [((NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1)-1:0] pack_stage_head,
  input logic                                          pack_wdata_write,
  input logic [1:0]                                    pack_wdata_half,
  input logic                                          pack_wdata_last,
  input logic [3:0]                                    wdata_write_beat,
  input logic                                          wdata_pack_room,
  input logic [NUM_HEADS-1:0]                          cpl_fifo_valid,
  input logic [NUM_HEADS-1:0]                          cpl_marker,
  input logic [NUM_HEADS-1:0][CPL_COUNT_W-1:0]         cpl_fifo_count
);

  default clocking cb @(posedge clk);
  endclocking

  // Assertions sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Handshakes toward the fabric hold while stalled
  a_req_hold:  assert property (output_fabric_req_valid && !output_fabric_req_ready
                                |=> output_fabric_req_valid && $stable(output_fabric_req));
  a_wdat_hold: assert property (output_fabric_wdat_valid && !output_fabric_wdat_ready
                                |=> output_fabric_wdat_valid && $stable(output_fabric_wdat));

  // Ring bursts are aligned, within a page and at most 16 beats
  a_req_page: assert property (output_fabric_req_valid
                               |-> (output_fabric_req.addr[4:0] == '0)
                                   && ((32'(output_fabric_req.addr[11:5]) + 32'(output_fabric_req.len)) <= 127));

  // Only a burst's first beat has an empty lower half and only its last an empty
  // upper half, because the beat buffer keeps just those two enables per burst
  a_half_low:  assert property (pack_wdata_write && (wdata_write_beat != '0) |-> pack_wdata_half[0]);
  a_half_high: assert property (pack_wdata_write && !pack_wdata_last |-> pack_wdata_half[1]);

  // Staging and reservations never exceed the staging depth
  for (genvar head = 0; head < NUM_HEADS; head++) begin : g_head
    a_stage_depth:   assert property (32'(stage_pack_count[head]) <= RECORD_STAGE_DEPTH);
    a_reserve_depth: assert property (32'(stage_reserve[head]) <= RECORD_STAGE_DEPTH);
    a_reserve_cover: assert property (stage_reserve[head] >= (($clog2(RECORD_STAGE_DEPTH)+2)'(stage_pack_count[head])));
  end

  // Consume only what is staged
  a_consume_staged: assert property (pack_stage_consume |-> (stage_pack_count[pack_stage_head] != '0));

  // A write response always finds a burst at the front, never a dropped summary
  // A dropped summary is the last entry of its queue, so it is at the front only when alone
  a_bresp_expected: assert property (fabric_output_bresp_valid
                                     |-> cpl_fifo_valid[fabric_output_bresp.head]
                                         && !(cpl_marker[fabric_output_bresp.head]
                                              && (cpl_fifo_count[fabric_output_bresp.head] == CPL_COUNT_W'(1))));

  logic unused_ok;
  assign unused_ok = ^{angle_output_valid, angle_output_ready, angle_output_msg, fabric_output_bresp.err,
                       output_sched_summary_valid, pack_wdata_write, wdata_pack_room};

endmodule

bind sfr_output sfr_output_checker #(
  .NUM_HEADS (NUM_HEADS)
) u_sfr_output_checker (
  .clk                        (clk),
  .rst_n                      (rst_n),
  .angle_output_valid         (angle_output_valid),
  .angle_output_ready         (angle_output_ready),
  .angle_output_msg           (angle_output_msg),
  .output_fabric_req_valid    (output_fabric_req_valid),
  .output_fabric_req_ready    (output_fabric_req_ready),
  .output_fabric_req          (output_fabric_req),
  .output_fabric_wdat_valid   (output_fabric_wdat_valid),
  .output_fabric_wdat_ready   (output_fabric_wdat_ready),
  .output_fabric_wdat         (output_fabric_wdat),
  .fabric_output_bresp_valid  (fabric_output_bresp_valid),
  .fabric_output_bresp        (fabric_output_bresp),
  .output_sched_summary_valid (output_sched_summary_valid),
  .stage_pack_count           (stage_pack_count),
  .stage_reserve              (u_stage.reserve_q),
  .pack_stage_consume         (pack_stage_consume),
  .pack_stage_head            (pack_stage_head),
  .pack_wdata_write           (pack_wdata_write),
  .pack_wdata_half            (pack_wdata_half),
  .pack_wdata_last            (pack_wdata_last),
  .wdata_write_beat           (u_wdata.write_beat_q),
  .wdata_pack_room            (wdata_pack_room),
  .cpl_fifo_valid             (u_cpl.fifo_valid),
  .cpl_marker                 (u_cpl.marker_q),
  .cpl_fifo_count             (u_cpl.fifo_count)
);
