// Detection

module sfr_detect
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS  = NUM_HEADS_MAX,
  parameter int POINTS_NUM = POINTS_MAX
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  sfr_cfg_t      [NUM_HEADS-1:0][NUM_SLOTS-1:0]         sched_snap,
  input  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic          [NUM_HEADS-1:0]                        sched_head_purge,
  input  logic                                                 sched_doppler_valid,
  input  sfr_doppler_job_t                                     sched_doppler_job,
  input  logic                                                 doppler_detect_valid,
  output logic                                                 doppler_detect_ready,
  input  sfr_nci_t                                             doppler_detect_nci,
  output logic          [NUM_HEADS-1:0]                        detect_sched_line_room,
  output logic          [NUM_HEADS-1:0]                        detect_sched_cell_valid,
  output sfr_cell_t     [NUM_HEADS-1:0]                        detect_sched_cell,
  input  logic                                                 sched_detect_pop_valid,
  input  logic          [HEAD_W-1:0]                           sched_detect_pop_head,
  output logic                                                 detect_angle_valid,
  output sfr_cell_t                                            detect_angle_cell,
  output logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0]         detect_sched_busy,
  output sfr_head_evt_t [NUM_HEADS-1:0]                        detect_ctrl_evt
);
  assign doppler_detect_ready = 1'b0; assign detect_sched_line_room = '0; assign detect_sched_cell_valid = '0;
  assign detect_sched_cell = '0; assign detect_angle_valid = 1'b0; assign detect_angle_cell = '0;
  assign detect_sched_busy = '0; assign detect_ctrl_evt = '0;
endmodule
