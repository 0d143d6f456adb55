// Radix-2^2 multipath delay-feedback FFT core

module sfr_fft
  import sfr_pkg::*;
#(
  parameter int MAX_LOG2 = 10,
  parameter int TAG_W    = 1
) (
  input  logic                      clk,
  input  logic                      rst_n,
  input  logic                      in_valid,
  input  logic                      in_first,
  input  logic                      in_last,
  input  logic [3:0]                in_log2,
  input  logic [MAX_LOG2-1:0]       in_scale,
  input  logic [TAG_W-1:0]          in_tag,
  input  sfr_cplx_fft_t [LANES-1:0] in_data,
  output logic                      out_valid,
  output logic                      out_first,
  output logic                      out_last,
  output logic [TAG_W-1:0]          out_tag,
  output sfr_cplx_fft_t [LANES-1:0] out_data,
  output logic [MAX_LOG2-1:0]       out_sat,
  input  sfr_ecc_ctl_t              ctrl_fft_ecc,
  output sfr_ecc_evt_t [MAX_LOG2-3:0] fft_ctrl_ecc
);

  localparam int BEAT_W = MAX_LOG2 - 2;
  localparam int PASS_W = TAG_W + 2;
  localparam int CROSS_SIDE_W = PASS_W + 4;

  // Cycles through one on-lane stage of span 2^span_log2
  function automatic int stage_latency(input int span_log2);
    return (2 ** (span_log2 - 2)) + (((span_log2 % 2) == 0) ? 6 : 2);
  endfunction

  function automatic int core_latency(input int max_log2);
    int total;
    total = 1 + 4 + 1;
    for (int span_log2 = 2; span_log2 < max_log2; span_log2++) begin
      total += stage_latency(span_log2);
    end
    return total;
  endfunction

  /* verilator lint_off UNUSEDPARAM */
  // Read by the instantiating unit to align its own sideband
  localparam int LATENCY = core_latency(MAX_LOG2);
  /* verilator lint_on UNUSEDPARAM */

  // Job registers
  logic [3:0]          job_log2_q;
  logic [MAX_LOG2-1:0] job_scale_q;
  logic [BEAT_W-1:0]   beat_next_q;
  logic [3:0]          beat_log2;
  logic [MAX_LOG2-1:0] beat_scale;
  logic [BEAT_W-1:0]   beat_index;
  logic [MAX_LOG2-1:0] beat_shift;

  // Stage chain, index span_log2 + 1 feeds the stage of span 2^span_log2
  logic                      chain_valid [2:MAX_LOG2];
  logic [BEAT_W-1:0]         chain_beat [2:MAX_LOG2];
  logic [3:0]                chain_log2 [2:MAX_LOG2];
  logic [MAX_LOG2-1:0]       chain_shift [2:MAX_LOG2];
  logic [PASS_W-1:0]         chain_pass [2:MAX_LOG2];
  sfr_cplx_fft_t [LANES-1:0] chain_data [2:MAX_LOG2];
  logic [MAX_LOG2-1:0]       chain_sat [2:MAX_LOG2];

  logic                      cross_valid;
  logic [CROSS_SIDE_W-1:0]   cross_side;
  sfr_cplx_fft_t [LANES-1:0] cross_data;
  logic [MAX_LOG2-1:0]       cross_sat;
  logic [3:0]                cross_log2;
  logic                      cross_first;
  logic                      cross_last;
  logic [TAG_W-1:0]          cross_tag;
  logic [MAX_LOG2-1:0]       job_sat_q;
  logic [MAX_LOG2-1:0]       job_sat;
  logic [MAX_LOG2-1:0]       stage_sat;

  logic                      out_valid_q;
  logic                      out_first_q;
  logic                      out_last_q;
  logic [TAG_W-1:0]          out_tag_q;
  sfr_cplx_fft_t [LANES-1:0] out_data_q;
  logic [MAX_LOG2-1:0]       out_sat_q;

  // Take size and scaling with the first beat
  assign beat_log2  = in_first ? in_log2 : job_log2_q;
  assign beat_scale = in_first ? in_scale : job_scale_q;
  assign beat_index = in_first ? '0 : beat_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_log2_q  <= 4'd2;
      job_scale_q <= '0;
      beat_next_q <= '0;
    end else if (in_valid) begin
      job_log2_q  <= beat_log2;
      job_scale_q <= beat_scale;
      beat_next_q <= beat_index + 1'b1;
    end
  end

  // Reorder the scale bits by hardware stage, which runs opposite to job stage
  always_comb begin
    beat_shift = '0;
    for (int span_log2 = 0; span_log2 < MAX_LOG2; span_log2++) begin
      for (int log2 = 2; log2 <= MAX_LOG2; log2++) begin
        if (span_log2 < log2 && beat_log2 == 4'(log2)) begin
          beat_shift[span_log2] = beat_scale[log2-1-span_log2];
        end
      end
    end
  end

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_valid[MAX_LOG2] <= 1'b0;
    end else begin
      chain_valid[MAX_LOG2] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    chain_beat[MAX_LOG2]  <= beat_index;
    chain_log2[MAX_LOG2]  <= beat_log2;
    chain_shift[MAX_LOG2] <= beat_shift;
    chain_pass[MAX_LOG2]  <= {in_first, in_last, in_tag};
    chain_data[MAX_LOG2]  <= in_data;
    chain_sat[MAX_LOG2]   <= '0;
  end

  // On-lane delay-feedback stages, spans 2^(MAX_LOG2-1) down to 4
  for (genvar span_log2 = MAX_LOG2 - 1; span_log2 >= 2; span_log2--) begin : g_stage
    sfr_fft_sdf #(
      .MAX_LOG2  (MAX_LOG2),
      .SPAN_LOG2 (span_log2),
      .PASS_W    (PASS_W)
    ) u_sdf (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (chain_valid[span_log2+1]),
      .in_beat      (chain_beat[span_log2+1]),
      .in_log2      (chain_log2[span_log2+1]),
      .in_shift     (chain_shift[span_log2+1]),
      .in_pass      (chain_pass[span_log2+1]),
      .in_data      (chain_data[span_log2+1]),
      .in_sat       (chain_sat[span_log2+1]),
      .out_valid    (chain_valid[span_log2]),
      .out_beat     (chain_beat[span_log2]),
      .out_log2     (chain_log2[span_log2]),
      .out_shift    (chain_shift[span_log2]),
      .out_pass     (chain_pass[span_log2]),
      .out_data     (chain_data[span_log2]),
      .out_sat      (chain_sat[span_log2]),
      .ctrl_sdf_ecc (ctrl_fft_ecc),
      .sdf_ctrl_ecc (fft_ctrl_ecc[span_log2-2])
    );
  end

  // Last pair across lanes
  sfr_fft_cross #(
    .MAX_LOG2 (MAX_LOG2),
    .SIDE_W   (CROSS_SIDE_W)
  ) u_cross (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (chain_valid[2]),
    .in_shift  (chain_shift[2][1:0]),
    .in_side   ({chain_log2[2], chain_pass[2]}),
    .in_data   (chain_data[2]),
    .in_sat    (chain_sat[2]),
    .out_valid (cross_valid),
    .out_side  (cross_side),
    .out_data  (cross_data),
    .out_sat   (cross_sat)
  );

  assign {cross_log2, cross_first, cross_last, cross_tag} = cross_side;

  // Collect the stage flags of the job
  assign job_sat = (cross_first ? '0 : job_sat_q) | cross_sat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_sat_q <= '0;
    end else if (cross_valid) begin
      job_sat_q <= job_sat;
    end
  end

  // Number the flags by job stage
  always_comb begin
    stage_sat = '0;
    for (int stage = 0; stage < MAX_LOG2; stage++) begin
      for (int log2 = 2; log2 <= MAX_LOG2; log2++) begin
        if (stage < log2 && cross_log2 == 4'(log2)) begin
          stage_sat[stage] = job_sat[log2-1-stage];
        end
      end
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_first_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_sat_q   <= '0;
    end else begin
      out_valid_q <= cross_valid;
      out_first_q <= cross_valid && cross_first;
      out_last_q  <= cross_valid && cross_last;
      out_sat_q   <= (cross_valid && cross_last) ? stage_sat : '0;
    end
  end

  always_ff @(posedge clk) begin
    out_tag_q  <= cross_tag;
    out_data_q <= cross_data;
  end

  assign out_valid = out_valid_q;
  assign out_first = out_first_q;
  assign out_last  = out_last_q;
  assign out_tag   = out_tag_q;
  assign out_data  = out_data_q;
  assign out_sat   = out_sat_q;

endmodule
