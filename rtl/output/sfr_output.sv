// Point output

module sfr_output
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  sfr_ring_cfg_t [NUM_HEADS-1:0]                        ctrl_ring,
  input  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0]         sched_slot_sat,
  input  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0]         sched_slot_late,
  input  logic          [NUM_HEADS-1:0]                        sched_head_purge,
  input  logic                                                 sched_detect_pop_valid,
  input  logic          [HEAD_W-1:0]                           sched_detect_pop_head,
  input  logic                                                 angle_output_valid,
  output logic                                                 angle_output_ready,
  input  sfr_rec_msg_t                                         angle_output_msg,
  output logic          [NUM_HEADS-1:0]                        output_sched_room,
  output logic                                                 output_sched_summary_valid,
  output sfr_tag_t                                             output_sched_summary,
  output logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0]         output_sched_busy,
  output logic          [NUM_HEADS-1:0][31:0]                  output_ctrl_wr_ptr,
  output sfr_head_evt_t [NUM_HEADS-1:0]                        output_ctrl_evt,
  output logic                                                 output_fabric_req_valid,
  input  logic                                                 output_fabric_req_ready,
  output sfr_mem_req_t                                         output_fabric_req,
  output logic                                                 output_fabric_wdat_valid,
  input  logic                                                 output_fabric_wdat_ready,
  output sfr_mem_wdat_t                                        output_fabric_wdat,
  input  logic                                                 fabric_output_bresp_valid,
  input  sfr_mem_bresp_t                                       fabric_output_bresp
);
  assign angle_output_ready = 1'b0; assign output_sched_room = '0; assign output_sched_summary_valid = 1'b0;
  assign output_sched_summary = '0; assign output_sched_busy = '0; assign output_ctrl_wr_ptr = '0;
  assign output_ctrl_evt = '0; assign output_fabric_req_valid = 1'b0; assign output_fabric_req = '0;
  assign output_fabric_wdat_valid = 1'b0; assign output_fabric_wdat = '0;
endmodule
