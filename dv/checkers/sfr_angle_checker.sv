// Angle engine checker

module sfr_angle_checker
  import sfr_pkg::*;
  import sfr_angle_pkg::*;
#(
  parameter int NUM_HEADS    = NUM_HEADS_MAX,
  parameter int ITEM_COUNT_W = 6
) (
  input logic                                                  clk,
  input logic                                                  rst_n,
  input logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0]      sched_slot_epoch,
  input logic                                                  detect_angle_valid,
  input logic                                                  queue_in_ready,
  input logic                                                  angle_output_valid,
  input logic                                                  angle_output_ready,
  input sfr_rec_msg_t                                          angle_output_msg,
  input logic                                                  angle_fabric_req_valid,
  input logic                                                  angle_fabric_req_ready,
  input sfr_mem_req_t                                          angle_fabric_req,
  input logic                                                  interp_top_valid,
  input logic                                                  output_in_ready,
  input logic [OUT_COUNT_W-1:0]                                credit_used_q,
  input logic [OUT_COUNT_W-1:0]                                output_count,
  input logic                                                  angle_sched_frame_done_valid,
  input logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]                   angle_sched_busy,
  input logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][ITEM_COUNT_W-1:0] items_q
);

  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;

  logic output_take;
  assign output_take = angle_output_valid && angle_output_ready;

  // Handshakes hold while valid and not ready
  a_output_hold : assert property (@(posedge clk) disable iff (!rst_n)
    angle_output_valid && !angle_output_ready |=> angle_output_valid && $stable(angle_output_msg));

  a_request_hold : assert property (@(posedge clk) disable iff (!rst_n)
    angle_fabric_req_valid && !angle_fabric_req_ready |=> angle_fabric_req_valid && $stable(angle_fabric_req));

  // Gathers are whole beats in bursts that stay inside one 4 KB page
  a_request_aligned : assert property (@(posedge clk) disable iff (!rst_n)
    angle_fabric_req_valid |-> angle_fabric_req.addr[$clog2(BEAT_BYTES)-1:0] == '0);

  a_request_page : assert property (@(posedge clk) disable iff (!rst_n)
    angle_fabric_req_valid |-> 32'(angle_fabric_req.addr[11:$clog2(BEAT_BYTES)]) + 32'(angle_fabric_req.len)
                               < 32'(PAGE_BEATS));

  // A request is raised only for an item whose epoch was current in the cycle before
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] epoch_q;
  logic                                             request_held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q        <= '0;
      request_held_q <= 1'b0;
    end else begin
      epoch_q        <= sched_slot_epoch;
      request_held_q <= angle_fabric_req_valid && !angle_fabric_req_ready;
    end
  end

  a_request_current : assert property (@(posedge clk) disable iff (!rst_n)
    angle_fabric_req_valid && !request_held_q
    |-> angle_fabric_req.tag.epoch == epoch_q[angle_fabric_req.tag.head][angle_fabric_req.tag.slot]);

  // Cells arrive only while the input queue has room, never in two cycles running
  a_input_room : assert property (@(posedge clk) disable iff (!rst_n)
    detect_angle_valid |-> queue_in_ready);

  a_input_spacing : assert property (@(posedge clk) disable iff (!rst_n)
    detect_angle_valid |=> !detect_angle_valid);

  // The output queue always has the place its item reserved
  a_output_room : assert property (@(posedge clk) disable iff (!rst_n)
    interp_top_valid |-> output_in_ready);

  a_credit_bound : assert property (@(posedge clk) disable iff (!rst_n)
    credit_used_q <= OUT_COUNT_W'(OUT_DEPTH) && output_count <= credit_used_q);

  // Frame done follows a taken marker by one cycle
  a_frame_done : assert property (@(posedge clk) disable iff (!rst_n)
    angle_sched_frame_done_valid |-> $past(output_take && angle_output_msg.frame_end));

  // Busy matches the items held per slot, and a message always has its item counted
  for (genvar head = 0; head < NUM_HEADS; head++) begin : g_head
    for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
      a_busy : assert property (@(posedge clk) disable iff (!rst_n)
        angle_sched_busy[head][slot] == (items_q[head][slot] != '0));

      a_no_orphan : assert property (@(posedge clk) disable iff (!rst_n)
        output_take && (angle_output_msg.tag.head == HEAD_W'(head)) && (angle_output_msg.tag.slot == 1'(slot))
        |-> items_q[head][slot] != '0);
    end
  end

endmodule

bind sfr_angle sfr_angle_checker #(
  .NUM_HEADS    (NUM_HEADS),
  .ITEM_COUNT_W (ITEM_COUNT_W)
) u_sfr_angle_checker (
  .clk                          (clk),
  .rst_n                        (rst_n),
  .sched_slot_epoch             (sched_slot_epoch),
  .detect_angle_valid           (detect_angle_valid),
  .queue_in_ready               (queue_in_ready),
  .angle_output_valid           (angle_output_valid),
  .angle_output_ready           (angle_output_ready),
  .angle_output_msg             (angle_output_msg),
  .angle_fabric_req_valid       (angle_fabric_req_valid),
  .angle_fabric_req_ready       (angle_fabric_req_ready),
  .angle_fabric_req             (angle_fabric_req),
  .interp_top_valid             (interp_top_valid),
  .output_in_ready              (output_in_ready),
  .credit_used_q                (credit_used_q),
  .output_count                 (output_count),
  .angle_sched_frame_done_valid (angle_sched_frame_done_valid),
  .angle_sched_busy             (angle_sched_busy),
  .items_q                      (items_q)
);
