// Doppler empty-band search and NCI power

module sfr_doppler_eval
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
(
  input  logic                                      clk,
  input  logic                                      rst_n,
  input  logic                                      vector_load,
  input  logic          [BANDS_MAX-1:0][PSUM_W-1:0] vector_bands,
  input  sfr_dop_meta_t                             vector_meta,
  input  sfr_dop_tile_t [CTX_NUM-1:0]               ctx_tile,
  output logic                                      eval_push_valid,
  output sfr_dop_meta_t                             eval_push_meta,
  output logic          [BAND_W-1:0]                eval_push_shift,
  output logic          [POWER_W-1:0]               eval_push_power
);

  localparam int EVAL_STAGES = 9;
  localparam int CAND = 4;

  logic                                     vector_valid_q;
  logic [BANDS_MAX-1:0][PSUM_W-1:0]         vector_q;
  sfr_dop_meta_t                            vector_meta_q;
  logic [1:0]                               eval_step_q;
  logic [1:0]                               eval_steps;
  logic                                     eval_valid;
  logic                                     eval_last;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields of the tile are needed here
  sfr_dop_tile_t                            eval_tile;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [EVAL_STAGES:1]                     stage_valid;
  logic [EVAL_STAGES:1]                     stage_first;
  logic [EVAL_STAGES:1]                     stage_last;
  logic [EVAL_STAGES:1][1:0]                stage_step;
  sfr_dop_meta_t [EVAL_STAGES:1]            stage_meta;

  logic [CAND-1:0][7:0][PSUM_W:0]           level1_q;
  logic [CAND-1:0][3:0][PSUM_W+1:0]         level2_q;
  logic [CAND-1:0][1:0][PSUM_W+2:0]         level3_q;
  logic [CAND-1:0][METRIC_W-1:0]            metric_q;
  logic [7:0][PSUM_W:0]                     total1_q;
  logic [3:0][PSUM_W+1:0]                   total2_q;
  logic [1:0][PSUM_W+2:0]                   total3_q;
  logic [METRIC_W-1:0]                      total4_q;
  logic [METRIC_W-1:0]                      total5_q;
  logic [METRIC_W-1:0]                      total6_q;
  logic [CAND-1:0]                          cand_valid1_q;
  logic [CAND-1:0]                          cand_valid2_q;
  logic [CAND-1:0]                          cand_valid3_q;
  logic [CAND-1:0]                          cand_valid4_q;
  logic [1:0][METRIC_W-1:0]                 pair_metric_q;
  logic [1:0][BAND_W-1:0]                   pair_shift_q;
  logic [1:0]                               pair_valid_q;
  logic [METRIC_W-1:0]                      best_metric_q;
  logic [BAND_W-1:0]                        best_shift_q;
  logic                                     best_valid_q;
  logic [METRIC_W-1:0]                      run_metric_q;
  logic [BAND_W-1:0]                        run_shift_q;
  logic [METRIC_W-1:0]                      run_metric;
  logic [BAND_W-1:0]                        run_shift;
  logic [METRIC_W-1:0]                      out_metric_q;
  logic [BAND_W-1:0]                        out_shift_q;
  logic [METRIC_W-1:0]                      out_total_q;
  logic [METRIC_W-1:0]                      nci_full_q;
  logic [BAND_W-1:0]                        nci_shift_q;
  logic [POWER_W-1:0]                       nci_power_q;
  logic [BAND_W-1:0]                        nci_band_q;

  // Hand a complete vector to the evaluation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vector_valid_q <= 1'b0;
      eval_step_q    <= '0;
    end else begin
      if (vector_load) begin
        vector_valid_q <= 1'b1;
        eval_step_q    <= '0;
      end else if (eval_valid && eval_last) begin
        vector_valid_q <= 1'b0;
      end else if (eval_valid) begin
        eval_step_q <= eval_step_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (vector_load) begin
      vector_q      <= vector_bands;
      vector_meta_q <= vector_meta;
    end
  end

  assign eval_tile  = ctx_tile[vector_meta_q.ctx];
  assign eval_steps = (eval_tile.band_log2 >= 3'd2) ? 2'((1 << (eval_tile.band_log2 - 3'd2)) - 1) : 2'd0;
  assign eval_valid = vector_valid_q;
  assign eval_last  = (eval_step_q == eval_steps);

  // Masked first adder level of four candidate shifts
  always_ff @(posedge clk) begin
    for (int cand = 0; cand < CAND; cand++) begin
      logic [BANDS_MAX-1:0] mask;
      logic [4:0]           shift;
      logic [3:0]           band_mask;
      shift     = {1'b0, eval_step_q, 2'(cand)};
      band_mask = 4'((1 << eval_tile.band_log2) - 1);
      for (int band = 0; band < BANDS_MAX; band++) begin
        logic [3:0] source;
        source     = (4'(band) - shift[3:0]) & band_mask;
        mask[band] = (band < (1 << eval_tile.band_log2)) && eval_tile.empty[source];
      end
      for (int pair = 0; pair < 8; pair++) begin
        level1_q[cand][pair] <= (mask[2*pair] ? (PSUM_W+1)'(vector_q[2*pair]) : '0)
                              + (mask[2*pair+1] ? (PSUM_W+1)'(vector_q[2*pair+1]) : '0);
      end
      cand_valid1_q[cand] <= (32'(shift) < (1 << eval_tile.band_log2));
    end
    for (int pair = 0; pair < 8; pair++) begin
      total1_q[pair] <= (PSUM_W + 1)'(vector_q[2*pair]) + (PSUM_W + 1)'(vector_q[2*pair+1]);
    end
  end

  // Remaining adder levels
  always_ff @(posedge clk) begin
    for (int cand = 0; cand < CAND; cand++) begin
      for (int index = 0; index < 4; index++) begin
        level2_q[cand][index] <= (PSUM_W+2)'(level1_q[cand][2*index])
                               + (PSUM_W+2)'(level1_q[cand][2*index+1]);
      end
      for (int index = 0; index < 2; index++) begin
        level3_q[cand][index] <= (PSUM_W+3)'(level2_q[cand][2*index])
                               + (PSUM_W+3)'(level2_q[cand][2*index+1]);
      end
      metric_q[cand] <= METRIC_W'(level3_q[cand][0]) + METRIC_W'(level3_q[cand][1]);
    end
    for (int index = 0; index < 4; index++) begin
      total2_q[index] <= (PSUM_W + 2)'(total1_q[2*index]) + (PSUM_W + 2)'(total1_q[2*index+1]);
    end
    for (int index = 0; index < 2; index++) begin
      total3_q[index] <= (PSUM_W + 3)'(total2_q[2*index]) + (PSUM_W + 3)'(total2_q[2*index+1]);
    end
    total4_q      <= METRIC_W'(total3_q[0]) + METRIC_W'(total3_q[1]);
    total5_q      <= total4_q;
    total6_q      <= total5_q;
    cand_valid2_q <= cand_valid1_q;
    cand_valid3_q <= cand_valid2_q;
    cand_valid4_q <= cand_valid3_q;
  end

  // Smallest metric, lowest shift on a tie
  always_ff @(posedge clk) begin
    for (int pair = 0; pair < 2; pair++) begin
      logic take_upper;
      take_upper = cand_valid4_q[2*pair+1]
                && (!cand_valid4_q[2*pair] || metric_q[2*pair+1] < metric_q[2*pair]);
      pair_metric_q[pair] <= take_upper ? metric_q[2*pair+1] : metric_q[2*pair];
      pair_shift_q[pair]  <= {stage_step[4], 1'(pair), take_upper};
      pair_valid_q[pair]  <= cand_valid4_q[2*pair] | cand_valid4_q[2*pair+1];
    end
  end

  always_ff @(posedge clk) begin
    logic take_upper;
    take_upper = pair_valid_q[1] && (!pair_valid_q[0] || pair_metric_q[1] < pair_metric_q[0]);
    best_metric_q <= take_upper ? pair_metric_q[1] : pair_metric_q[0];
    best_shift_q  <= take_upper ? pair_shift_q[1] : pair_shift_q[0];
    best_valid_q  <= pair_valid_q[0] | pair_valid_q[1];
  end

  // Fold the steps of one d'
  always_comb begin
    run_metric = run_metric_q;
    run_shift  = run_shift_q;
    if (stage_first[6] || (best_valid_q && best_metric_q < run_metric_q)) begin
      run_metric = best_metric_q;
      run_shift  = best_shift_q;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid[6]) begin
      run_metric_q <= run_metric;
      run_shift_q  <= run_shift;
    end
    if (stage_valid[6] && stage_last[6]) begin
      out_metric_q <= run_metric;
      out_shift_q  <= run_shift;
      out_total_q  <= total6_q;
    end
  end

  // Stage control of the evaluation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[EVAL_STAGES-1:1], eval_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_first <= {stage_first[EVAL_STAGES-1:1], eval_step_q == '0};
    stage_last  <= {stage_last[EVAL_STAGES-1:1], eval_last};
    stage_step  <= {stage_step[EVAL_STAGES-1:1], eval_step_q};
    stage_meta  <= {stage_meta[EVAL_STAGES-1:1], vector_meta_q};
  end

  // NCI from the transmitter bands, then scale and clamp
  always_ff @(posedge clk) begin
    if (stage_valid[7] && stage_last[7]) begin
      nci_full_q  <= out_total_q - out_metric_q;
      nci_shift_q <= out_shift_q;
    end
    if (stage_valid[8] && stage_last[8]) begin
      logic [METRIC_W-1:0] scaled;
      scaled = nci_full_q >> ctx_tile[stage_meta[8].ctx].nci_shift;
      nci_power_q <= (scaled > METRIC_W'({POWER_W{1'b1}})) ? {POWER_W{1'b1}} : scaled[POWER_W-1:0];
      nci_band_q  <= nci_shift_q;
    end
  end

  assign eval_push_valid = stage_valid[9] && stage_last[9];
  assign eval_push_meta  = stage_meta[9];
  assign eval_push_shift = nci_band_q;
  assign eval_push_power = nci_power_q;

  logic unused_ok;
  assign unused_ok = ^{stage_step[9:5], stage_first[9:7], stage_first[5:1]};

endmodule
