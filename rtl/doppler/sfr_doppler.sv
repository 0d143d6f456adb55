// Doppler engine

module sfr_doppler
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS        = NUM_HEADS_MAX,
  parameter int DOPPLER_FFT_SIZE = DOPPLER_FFT_MAX,
  parameter int TILE_SIZE        = TILE_SAMPLES
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  logic                                                 ctrl_tbl_wr_valid,
  input  sfr_tbl_wr_t                                          ctrl_tbl_wr,
  input  sfr_cfg_t     [NUM_HEADS-1:0][NUM_SLOTS-1:0]          sched_snap,
  input  logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic         [NUM_HEADS-1:0]                         sched_head_purge,
  input  logic                                                 sched_doppler_valid,
  input  sfr_doppler_job_t                                     sched_doppler_job,
  output logic                                                 doppler_sched_ready,
  output logic                                                 doppler_sched_fence_valid,
  output sfr_doppler_job_t                                     doppler_sched_fence,
  output logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0]          doppler_sched_busy,
  output logic                                                 doppler_sat_valid,
  output sfr_sat_evt_t                                         doppler_sat,
  output logic                                                 doppler_detect_valid,
  input  logic                                                 doppler_detect_ready,
  output sfr_nci_t                                             doppler_detect_nci,
  output logic                                                 doppler_fabric_req_valid,
  input  logic                                                 doppler_fabric_req_ready,
  output logic                                                 doppler_fabric_req_write,
  output sfr_mem_req_t                                         doppler_fabric_req,
  output logic                                                 doppler_fabric_wdat_valid,
  input  logic                                                 doppler_fabric_wdat_ready,
  output sfr_mem_wdat_t                                        doppler_fabric_wdat,
  input  logic                                                 fabric_doppler_rdat_valid,
  input  sfr_mem_rdat_t                                        fabric_doppler_rdat,
  input  logic                                                 fabric_doppler_bresp_valid,
  input  sfr_mem_bresp_t                                       fabric_doppler_bresp
);
  assign doppler_sched_ready = 1'b0; assign doppler_sched_fence_valid = 1'b0; assign doppler_sched_fence = '0;
  assign doppler_sched_busy = '0; assign doppler_sat_valid = 1'b0; assign doppler_sat = '0;
  assign doppler_detect_valid = 1'b0; assign doppler_detect_nci = '0; assign doppler_fabric_req_valid = 1'b0;
  assign doppler_fabric_req_write = 1'b0; assign doppler_fabric_req = '0; assign doppler_fabric_wdat_valid = 1'b0;
  assign doppler_fabric_wdat = '0;
endmodule
