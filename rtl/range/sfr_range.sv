// Two range FFT pipelines

module sfr_range
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS      = NUM_HEADS_MAX,
  parameter int RANGE_FFT_SIZE = RANGE_FFT_MAX
) (
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  logic           [1:0]                          ingest_range_valid,
  input  sfr_range_in_t  [1:0]                          ingest_range_beat,
  output logic           [1:0]                          range_cube_valid,
  output sfr_range_out_t [1:0]                          range_cube_beat,
  output logic           [1:0]                          range_sched_done_valid,
  output logic           [1:0][HEAD_W-1:0]              range_sched_done_head,
  output logic           [1:0]                          range_sat_valid,
  output sfr_sat_evt_t   [1:0]                          range_sat,
  output logic           [NUM_HEADS-1:0][NUM_SLOTS-1:0] range_sched_busy
);
  assign range_cube_valid = '0; assign range_cube_beat = '0; assign range_sched_done_valid = '0;
  assign range_sched_done_head = '0; assign range_sat_valid = '0; assign range_sat = '0; assign range_sched_busy = '0;
endmodule
