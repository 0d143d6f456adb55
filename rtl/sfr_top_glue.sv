// Top-level glue

module sfr_top_glue
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                          clk,
  input  logic                          rst_n,
  output logic                          core_rst_n,

  // Per-head event pulses of the units
  input  sfr_head_evt_t [NUM_HEADS-1:0] ingest_ctrl_evt,
  input  sfr_head_evt_t [NUM_HEADS-1:0] detect_ctrl_evt,
  input  sfr_head_evt_t [NUM_HEADS-1:0] output_ctrl_evt,
  input  sfr_head_evt_t [NUM_HEADS-1:0] fabric_ctrl_evt,
  input  sfr_head_evt_t [NUM_HEADS-1:0] sched_ctrl_evt,
  output sfr_head_evt_t [NUM_HEADS-1:0] unit_ctrl_evt,

  // Fixed directions of the memory clients
  output logic                          cube_fabric_req_write,
  output logic                          output_fabric_req_write,
  output logic                          angle_fabric_req_write,
  output logic                          angle_fabric_wdat_valid,
  output sfr_mem_wdat_t                 angle_fabric_wdat,

  // Handshakes of client directions that do not exist
  input  logic                          fabric_cube_rdat_valid,
  input  logic                          fabric_output_rdat_valid,
  input  logic                          fabric_angle_bresp_valid,
  input  logic                          angle_fabric_wdat_ready
);

  // Release the core reset
  sfr_reset_sync u_core_reset_sync (
    .clk       (clk),
    .rst_n_in  (rst_n),
    .rst_n_out (core_rst_n)
  );

  // Merge per-head event pulses
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      unit_ctrl_evt[h] = ingest_ctrl_evt[h] | detect_ctrl_evt[h] | output_ctrl_evt[h]
                       | fabric_ctrl_evt[h] | sched_ctrl_evt[h];
    end
  end

  // Tie the client directions
  assign cube_fabric_req_write   = 1'b1;
  assign output_fabric_req_write = 1'b1;
  assign angle_fabric_req_write  = 1'b0;
  assign angle_fabric_wdat_valid = 1'b0;
  assign angle_fabric_wdat       = '0;

  logic unused_ok;
  assign unused_ok = ^{fabric_cube_rdat_valid, fabric_output_rdat_valid, fabric_angle_bresp_valid,
                       angle_fabric_wdat_ready};

endmodule
