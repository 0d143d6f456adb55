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
  output logic           [NUM_HEADS-1:0][NUM_SLOTS-1:0] range_sched_busy,
  input  sfr_ecc_ctl_t                                  ctrl_range_ecc,
  output sfr_ecc_evt_t                                  range_ctrl_ecc
);

  localparam int PIPES = 2;

  localparam int STAGES = $clog2(RANGE_FFT_SIZE) - 2;

  logic [PIPES-1:0][NUM_HEADS-1:0][NUM_SLOTS-1:0] pipe_busy;
  sfr_ecc_evt_t [PIPES*STAGES-1:0]                delay_ecc;

  for (genvar pipe = 0; pipe < PIPES; pipe++) begin : g_pipe
    sfr_range_pipe #(
      .NUM_HEADS      (NUM_HEADS),
      .RANGE_FFT_SIZE (RANGE_FFT_SIZE)
    ) u_pipe (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ingest_pipe_valid     (ingest_range_valid[pipe]),
      .ingest_pipe_beat      (ingest_range_beat[pipe]),
      .pipe_cube_valid       (range_cube_valid[pipe]),
      .pipe_cube_beat        (range_cube_beat[pipe]),
      .pipe_sched_done_valid (range_sched_done_valid[pipe]),
      .pipe_sched_done_head  (range_sched_done_head[pipe]),
      .pipe_sat_valid        (range_sat_valid[pipe]),
      .pipe_sat              (range_sat[pipe]),
      .pipe_sched_busy       (pipe_busy[pipe]),
      .ctrl_pipe_ecc         (ctrl_range_ecc),
      .pipe_ctrl_ecc         (delay_ecc[pipe*STAGES +: STAGES])
    );
  end

  // Merge the FFT delay line reports
  sfr_ram_ecc_merge #(
    .NUM_INPUTS(PIPES * STAGES)
  ) u_delay_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (delay_ecc),
    .merge_ctrl_event (range_ctrl_ecc)
  );

  // Both pipelines' busy bits are registered, so their union is too
  assign range_sched_busy = pipe_busy[0] | pipe_busy[1];

endmodule
