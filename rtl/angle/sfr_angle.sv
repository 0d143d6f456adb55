// Angle engine

module sfr_angle
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  logic                                                 ctrl_tbl_wr_valid,
  input  sfr_tbl_wr_t                                          ctrl_tbl_wr,
  input  sfr_cfg_t     [NUM_HEADS-1:0][NUM_SLOTS-1:0]          sched_snap,
  input  logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0][FRAME_W-1:0] sched_slot_frame,
  input  logic         [NUM_HEADS-1:0]                         sched_head_purge,
  input  logic                                                 detect_angle_valid,
  input  sfr_cell_t                                            detect_angle_cell,
  output logic                                                 angle_sched_ready,
  output logic                                                 angle_sched_frame_done_valid,
  output sfr_tag_t                                             angle_sched_frame_done,
  output logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0]          angle_sched_busy,
  output logic                                                 angle_sat_valid,
  output sfr_sat_evt_t                                         angle_sat,
  output logic                                                 angle_output_valid,
  input  logic                                                 angle_output_ready,
  output sfr_rec_msg_t                                         angle_output_msg,
  output logic                                                 angle_fabric_req_valid,
  input  logic                                                 angle_fabric_req_ready,
  output sfr_mem_req_t                                         angle_fabric_req,
  input  logic                                                 fabric_angle_rdat_valid,
  input  sfr_mem_rdat_t                                        fabric_angle_rdat
);
  assign angle_sched_ready = 1'b0; assign angle_sched_frame_done_valid = 1'b0; assign angle_sched_frame_done = '0;
  assign angle_sched_busy = '0; assign angle_sat_valid = 1'b0; assign angle_sat = '0;
  assign angle_output_valid = 1'b0; assign angle_output_msg = '0; assign angle_fabric_req_valid = 1'b0;
  assign angle_fabric_req = '0;
endmodule
