// Cube writer

module sfr_cube_writer
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS      = NUM_HEADS_MAX,
  parameter int RANGE_FFT_SIZE = RANGE_FFT_MAX,
  parameter int RX_NUM         = RX_MAX
) (
  input  logic                                                   clk,
  input  logic                                                   rst_n,
  input  logic           [1:0]                                   range_cube_valid,
  input  sfr_range_out_t [1:0]                                   range_cube_beat,
  input  sfr_cfg_t       [NUM_HEADS-1:0][NUM_SLOTS-1:0]          sched_snap,
  input  logic           [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic           [NUM_HEADS-1:0]                         sched_head_purge,
  input  logic                                                   sched_range_valid,
  input  sfr_range_dispatch_t                                    sched_range_dispatch,
  output logic           [NUM_HEADS-1:0]                         cube_sched_room,
  output logic                                                   cube_sched_written_valid,
  output sfr_tag_t                                               cube_sched_written,
  output logic           [NUM_HEADS-1:0][NUM_SLOTS-1:0]          cube_sched_busy,
  output logic                                                   cube_fabric_req_valid,
  input  logic                                                   cube_fabric_req_ready,
  output sfr_mem_req_t                                           cube_fabric_req,
  output logic                                                   cube_fabric_wdat_valid,
  input  logic                                                   cube_fabric_wdat_ready,
  output sfr_mem_wdat_t                                          cube_fabric_wdat,
  input  logic                                                   fabric_cube_bresp_valid,
  input  sfr_mem_bresp_t                                         fabric_cube_bresp
);
  assign cube_sched_room = '0; assign cube_sched_written_valid = 1'b0; assign cube_sched_written = '0;
  assign cube_sched_busy = '0; assign cube_fabric_req_valid = 1'b0; assign cube_fabric_req = '0;
  assign cube_fabric_wdat_valid = 1'b0; assign cube_fabric_wdat = '0;
endmodule
