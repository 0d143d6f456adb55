// Sensor ingest

module sfr_ingest
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS      = NUM_HEADS_MAX,
  parameter int RANGE_FFT_SIZE = RANGE_FFT_MAX
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  logic        [NUM_HEADS-1:0][127:0]                   s_axis_tdata,
  input  logic        [NUM_HEADS-1:0][3:0]                     s_axis_tuser,
  input  logic        [NUM_HEADS-1:0]                          s_axis_tlast,
  input  logic        [NUM_HEADS-1:0]                          s_axis_tvalid,
  output logic        [NUM_HEADS-1:0]                          s_axis_tready,
  input  sfr_cfg_t    [NUM_HEADS-1:0]                          ctrl_cfg_next,
  input  logic        [NUM_HEADS-1:0]                          ctrl_head_run,
  input  logic                                                 ctrl_tbl_wr_valid,
  input  sfr_tbl_wr_t                                          ctrl_tbl_wr,
  input  sfr_cfg_t    [NUM_HEADS-1:0][NUM_SLOTS-1:0]           sched_snap,
  input  logic        [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic        [NUM_HEADS-1:0]                          sched_head_purge,
  input  logic        [NUM_HEADS-1:0]                          sched_ingest_slot_free,
  input  logic        [NUM_HEADS-1:0]                          sched_ingest_slot,
  output logic        [NUM_HEADS-1:0]                          ingest_sched_frame_start,
  output logic        [NUM_HEADS-1:0]                          ingest_sched_frame_accept,
  output logic        [NUM_HEADS-1:0]                          ingest_sched_frame_end,
  output logic        [NUM_HEADS-1:0]                          ingest_sched_frame_drop,
  output logic        [NUM_HEADS-1:0]                          ingest_sched_cc_ready,
  output logic        [1:0]                                    ingest_sched_pipe_ready,
  output logic        [NUM_HEADS-1:0]                          ingest_sched_input_done,
  output logic        [NUM_HEADS-1:0][NUM_SLOTS-1:0]           ingest_sched_busy,
  input  logic                                                 sched_range_valid,
  input  sfr_range_dispatch_t                                  sched_range_dispatch,
  output logic        [1:0]                                    ingest_range_valid,
  output sfr_range_in_t [1:0]                                  ingest_range_beat,
  output sfr_head_evt_t [NUM_HEADS-1:0]                        ingest_ctrl_evt
);
  assign s_axis_tready = '0; assign ingest_sched_frame_start = '0; assign ingest_sched_frame_accept = '0;
  assign ingest_sched_frame_end = '0; assign ingest_sched_frame_drop = '0; assign ingest_sched_cc_ready = '0;
  assign ingest_sched_pipe_ready = '0; assign ingest_sched_input_done = '0; assign ingest_sched_busy = '0;
  assign ingest_range_valid = '0; assign ingest_range_beat = '0; assign ingest_ctrl_evt = '0;
endmodule
