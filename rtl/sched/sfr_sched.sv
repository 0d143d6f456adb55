// Scheduler

module sfr_sched
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                                                     clk,
  input  logic                                                     rst_n,
  input  sfr_cfg_t        [NUM_HEADS-1:0]                          ctrl_cfg_next,
  input  sfr_sup_cfg_t                                             ctrl_sup,
  input  logic            [NUM_HEADS-1:0]                          ctrl_head_run,
  input  logic            [NUM_HEADS-1:0]                          ctrl_sched_abort,
  output sfr_cfg_t        [NUM_HEADS-1:0][NUM_SLOTS-1:0]           sched_snap,
  output logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  output logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0][FRAME_W-1:0] sched_slot_frame,
  output sfr_slot_state_e [NUM_HEADS-1:0][NUM_SLOTS-1:0]           sched_slot_state,
  output logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           sched_slot_sat,
  output logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           sched_slot_late,
  output logic            [NUM_HEADS-1:0]                          sched_head_purge,
  output logic            [NUM_HEADS-1:0]                          sched_ctrl_drained,
  output sfr_sched_stat_t [NUM_HEADS-1:0]                          sched_ctrl_stat,
  output sfr_head_evt_t   [NUM_HEADS-1:0]                          sched_ctrl_evt,
  output logic            [NUM_HEADS-1:0]                          sched_ingest_slot_free,
  output logic            [NUM_HEADS-1:0]                          sched_ingest_slot,
  input  logic            [NUM_HEADS-1:0]                          ingest_sched_frame_start,
  input  logic            [NUM_HEADS-1:0]                          ingest_sched_frame_accept,
  input  logic            [NUM_HEADS-1:0]                          ingest_sched_frame_end,
  input  logic            [NUM_HEADS-1:0]                          ingest_sched_frame_drop,
  input  logic            [NUM_HEADS-1:0]                          ingest_sched_cc_ready,
  input  logic            [1:0]                                    ingest_sched_pipe_ready,
  input  logic            [NUM_HEADS-1:0]                          ingest_sched_input_done,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           ingest_sched_busy,
  output logic                                                     sched_range_valid,
  output sfr_range_dispatch_t                                      sched_range_dispatch,
  input  logic            [1:0]                                    range_sched_done_valid,
  input  logic            [1:0][HEAD_W-1:0]                        range_sched_done_head,
  input  logic            [1:0]                                    range_sat_valid,
  input  sfr_sat_evt_t    [1:0]                                    range_sat,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           range_sched_busy,
  input  logic            [NUM_HEADS-1:0]                          cube_sched_room,
  input  logic                                                     cube_sched_written_valid,
  input  sfr_tag_t                                                 cube_sched_written,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           cube_sched_busy,
  output logic                                                     sched_doppler_valid,
  output sfr_doppler_job_t                                         sched_doppler_job,
  input  logic                                                     doppler_sched_ready,
  input  logic                                                     doppler_sched_fence_valid,
  input  sfr_doppler_job_t                                         doppler_sched_fence,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           doppler_sched_busy,
  input  logic                                                     doppler_sat_valid,
  input  sfr_sat_evt_t                                             doppler_sat,
  input  logic            [NUM_HEADS-1:0]                          detect_sched_line_room,
  input  logic            [NUM_HEADS-1:0]                          detect_sched_cell_valid,
  input  sfr_cell_t       [NUM_HEADS-1:0]                          detect_sched_cell,
  output logic                                                     sched_detect_pop_valid,
  output logic            [HEAD_W-1:0]                             sched_detect_pop_head,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           detect_sched_busy,
  input  logic                                                     angle_sched_ready,
  input  logic                                                     angle_sched_frame_done_valid,
  input  sfr_tag_t                                                 angle_sched_frame_done,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           angle_sched_busy,
  input  logic                                                     angle_sat_valid,
  input  sfr_sat_evt_t                                             angle_sat,
  input  logic            [NUM_HEADS-1:0]                          output_sched_room,
  input  logic                                                     output_sched_summary_valid,
  input  sfr_tag_t                                                 output_sched_summary,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           output_sched_busy,
  input  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           fabric_sched_busy
);
  assign sched_snap = '0; assign sched_slot_epoch = '0; assign sched_slot_frame = '0;
  assign sched_slot_state = '{default: '{default: SLOT_FREE}};
  assign sched_slot_sat = '0; assign sched_slot_late = '0; assign sched_head_purge = '0;
  assign sched_ctrl_drained = '0; assign sched_ctrl_stat = '0; assign sched_ctrl_evt = '0;
  assign sched_ingest_slot_free = '0; assign sched_ingest_slot = '0;
  assign sched_range_valid = 1'b0; assign sched_range_dispatch = '0;
  assign sched_doppler_valid = 1'b0; assign sched_doppler_job = '0;
  assign sched_detect_pop_valid = 1'b0; assign sched_detect_pop_head = '0;
endmodule
