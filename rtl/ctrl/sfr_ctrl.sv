// Control and safety

module sfr_ctrl
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                                               clk,
  input  logic                                               rst_n,
  input  logic                                               pclk,
  input  logic                                               presetn,
  input  logic                                               psel,
  input  logic                                               penable,
  input  logic                                               pwrite,
  input  logic [APB_ADDR_W-1:0]                              paddr,
  input  logic [APB_DATA_W-1:0]                              pwdata,
  input  logic [3:0]                                         pstrb,
  input  logic [2:0]                                         pprot,
  output logic                                               pready,
  output logic [APB_DATA_W-1:0]                              prdata,
  output logic                                               pslverr,
  output sfr_cfg_t        [NUM_HEADS-1:0]                    ctrl_cfg_next,
  output sfr_sup_cfg_t                                       ctrl_sup,
  output sfr_ring_cfg_t   [NUM_HEADS-1:0]                    ctrl_ring,
  output logic            [NUM_HEADS-1:0]                    ctrl_head_run,
  output logic            [NUM_HEADS-1:0]                    ctrl_sched_abort,
  output logic                                               ctrl_tbl_wr_valid,
  output sfr_tbl_wr_t                                        ctrl_tbl_wr,
  input  logic            [NUM_HEADS-1:0]                    ingest_frame_start,
  input  logic            [NUM_HEADS-1:0]                    ingest_frame_accept,
  input  sfr_cfg_t        [NUM_HEADS-1:0][NUM_SLOTS-1:0]     sched_snap,
  input  sfr_slot_state_e [NUM_HEADS-1:0][NUM_SLOTS-1:0]     sched_slot_state,
  input  logic            [NUM_HEADS-1:0]                    sched_ctrl_drained,
  input  sfr_sched_stat_t [NUM_HEADS-1:0]                    sched_ctrl_stat,
  input  logic            [1:0]                              range_sat_valid,
  input  sfr_sat_evt_t    [1:0]                              range_sat,
  input  logic                                               doppler_sat_valid,
  input  sfr_sat_evt_t                                       doppler_sat,
  input  logic                                               angle_sat_valid,
  input  sfr_sat_evt_t                                       angle_sat,
  input  logic            [NUM_HEADS-1:0][31:0]              output_ctrl_wr_ptr,
  input  sfr_head_evt_t   [NUM_HEADS-1:0]                    unit_ctrl_evt,
  output logic            [NUM_HEADS-1:0]                    irq_head,
  output logic                                               irq_safety
);
  assign pready = 1'b1; assign prdata = '0; assign pslverr = 1'b0;
  assign ctrl_cfg_next = '0; assign ctrl_sup = '0; assign ctrl_ring = '0; assign ctrl_head_run = '0;
  assign ctrl_sched_abort = '0; assign ctrl_tbl_wr_valid = 1'b0; assign ctrl_tbl_wr = '0;
  assign irq_head = '0; assign irq_safety = 1'b0;
endmodule
