// Doppler band powers, shift search and NCI rows

module sfr_doppler_search
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int  PRING_DEPTH  = DOPPLER_FFT_MAX,
  parameter int  SRING_DEPTH  = 2 * DOPPLER_FFT_MAX,
  localparam int PRING_ADDR_W = $clog2(PRING_DEPTH),
  localparam int SRING_ADDR_W = $clog2(SRING_DEPTH)
) (
  input  logic                                clk,
  input  logic                                rst_n,

  // Band power ring write port
  input  logic                                colout_pring_valid,
  input  logic [PRING_ADDR_W-1:0]             colout_pring_addr,
  input  logic [LANES-1:0][PSUM_W-1:0]        colout_pring_data,
  input  logic                                colout_bin_done,

  // Bin table and contexts
  input  sfr_dop_bin_t [BIN_TABLE_DEPTH-1:0]  bin_table,
  input  logic [CTX_NUM-1:0]                  ctx_abandon,
  input  sfr_dop_tile_t [CTX_NUM-1:0]         ctx_tile,

  // Ring release and completed bins
  output logic                                pring_release_valid,
  output logic [12:0]                         pring_release,
  output logic                                search_bin_done,

  // Shift ring read port
  input  logic                                sring_rd_valid,
  input  logic [SRING_ADDR_W-1:0]             sring_rd_addr,
  output logic [BAND_W-1:0]                   sring_rd_data,

  // NCI rows
  output logic                                doppler_detect_valid,
  input  logic                                doppler_detect_ready,
  output sfr_nci_t                            doppler_detect_nci,
  output logic                                nci_done_valid,
  output logic [CTX_W-1:0]                    nci_done_ctx,

  input  sfr_ecc_ctl_t                        ctrl_search_ecc,
  output sfr_ecc_evt_t [LANES:0]              search_ctrl_ecc
);

  localparam int NCI_DEPTH = 32;
  localparam int NCI_COUNT_W = $clog2(NCI_DEPTH + 1);

  typedef struct packed {
    logic [1:0] group;
    logic       group_first;
    logic       group_last;
    logic       half;
    sfr_dop_meta_t meta;
  } read_meta_t;

  // Readout cursor
  logic                       active_q;
  logic [BIN_SEQ_W-1:0]       seq_q;
  logic [BIN_SEQ_W:0]         pending_q;
  logic [PRING_ADDR_W-1:0]    pring_next_q;
  logic [PRING_ADDR_W-1:0]    pring_base_q;
  logic [CTX_W-1:0]           ctx_q;
  logic [RANGE_BIN_W-1:0]     range_bin_q;
  logic                       bin_last_q;
  logic [3:0]                 chirp_log2_q;
  logic [2:0]                 band_log2_q;
  logic [3:0]                 dprime_log2_q;
  logic [DPRIME_W-1:0]        dprime_q;
  logic [1:0]                 group_q;
  logic [1:0]                 group_last;
  logic [DPRIME_W-1:0]        dprime_last;
  logic                       step_last;
  logic                       bin_finish;
  logic                       load;
  logic                       credit_ok;
  logic                       issue;
  logic [1:0]                 eval_hold_q;
  logic [NCI_COUNT_W:0]       inflight_q;
  logic [NCI_COUNT_W-1:0]     fifo_count;
  sfr_dop_bin_t               next_bin;
  sfr_dop_tile_t              next_tile;
  /* verilator lint_off UNUSEDSIGNAL */
  // Positions stay below the ring depth, so the upper bits are zero in reduced builds
  logic [8:0]                 position;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [PRING_ADDR_W-1:0]    beat;
  logic                       half;

  // Readout pipeline
  read_meta_t                 read_meta;
  read_meta_t                 read_meta_s1;
  read_meta_t                 read_meta_s2;
  logic                       read_valid_s1;
  logic                       read_valid_s2;
  logic [LANES-1:0][PSUM_W-1:0] pring_rd_data;
  logic [BANDS_MAX-1:0][PSUM_W-1:0] assembly;
  logic [BANDS_MAX-1:0][PSUM_W-1:0] assembly_q;

  // Evaluation
  logic                                     vector_load;
  logic                                     push;
  sfr_dop_meta_t                            push_meta;
  logic [BAND_W-1:0]                        push_shift;
  logic [POWER_W-1:0]                       push_power;
  sfr_dop_cell_t                            push_cell;
  sfr_dop_tile_t                            push_tile;
  logic [SRING_ADDR_W-1:0]                  sring_ptr_q;

  // NCI queue and output register
  logic                                     fifo_in_ready;
  logic                                     fifo_out_valid;
  logic                                     fifo_out_ready;
  sfr_dop_cell_t                            fifo_out;
  logic                                     out_valid_q;
  sfr_dop_cell_t                            out_q;
  logic                                     drop;
  logic                                     take;
  logic                                     bin_done_q;

  // Band power ring, one RAM per lane
  for (genvar lane = 0; lane < LANES; lane++) begin : g_pring
    sfr_ecc_flip_t ecc_inject;
    logic ecc_corrected;
    logic ecc_uncorrected;

    sfr_ram_1r1w #(
      .WIDTH        (PSUM_W),
      .DEPTH        (PRING_DEPTH),
      .READ_LATENCY (2)
    ) u_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (colout_pring_valid),
      .wr_addr         (colout_pring_addr),
      .wr_data         (colout_pring_data[lane]),
      .rd_en           (issue),
      .rd_addr         (pring_base_q + beat),
      .rd_data         (pring_rd_data[lane]),
      .ecc_inject      (ecc_inject),
      .ecc_corrected   (ecc_corrected),
      .ecc_uncorrected (ecc_uncorrected)
    );

    sfr_ram_ecc_tap #(
      .DEPTH        (PRING_DEPTH),
      .READ_LATENCY (2),
      .RAM_INDEX    (ECC_RAM_DOPPLER_RING)
    ) u_ram_ecc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_ecc_control    (ctrl_search_ecc),
      .wr_en               (colout_pring_valid),
      .wr_addr             (colout_pring_addr),
      .rd_en               (issue),
      .rd_addr             (pring_base_q + beat),
      .rd_written          (1'b1),
      .tap_ram_inject      (ecc_inject),
      .ram_tap_corrected   (ecc_corrected),
      .ram_tap_uncorrected (ecc_uncorrected),
      .tap_ctrl_event      (search_ctrl_ecc[lane])
    );
  end

  // Step through d' and band groups of the current bin
  assign next_bin    = bin_table[seq_q];
  assign next_tile   = ctx_tile[next_bin.ctx];
  assign group_last  = (band_log2_q >= 3'd2) ? 2'((1 << (band_log2_q - 3'd2)) - 1) : 2'd0;
  assign dprime_last = DPRIME_W'((1 << dprime_log2_q) - 1);
  assign step_last   = (group_q == group_last);
  assign credit_ok   = (32'(inflight_q) + 32'(fifo_count)) < NCI_DEPTH;
  assign issue       = active_q && ((group_q != '0) || (credit_ok && (eval_hold_q <= group_last)));
  assign bin_finish  = issue && step_last && (dprime_q == dprime_last);
  assign load        = (pending_q != '0) && (!active_q || bin_finish);

  // Position of the band group in the transform output
  always_comb begin
    logic [8:0] bin_low;
    if (band_log2_q >= 3'd2) begin
      bin_low = 9'(dprime_q) + (9'(group_q) << dprime_log2_q);
      half    = 1'b0;
    end else begin
      bin_low = 9'(dprime_q) & 9'((1 << (chirp_log2_q - 4'd2)) - 1);
      half    = dprime_q[3'(dprime_log2_q - 4'd1)];
    end
    position = sfr_dop_bitrev(bin_low, chirp_log2_q - 4'd2);
    beat     = PRING_ADDR_W'(position);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      seq_q        <= '0;
      pending_q    <= '0;
      pring_next_q <= '0;
      dprime_q     <= '0;
      group_q      <= '0;
      inflight_q   <= '0;
    end else begin
      pending_q  <= pending_q + (BIN_SEQ_W + 1)'(colout_bin_done) - (BIN_SEQ_W + 1)'(load);
      inflight_q <= inflight_q + (NCI_COUNT_W + 1)'(issue && group_q == '0)
                  - (NCI_COUNT_W + 1)'(push);
      if (load) begin
        active_q     <= 1'b1;
        seq_q        <= seq_q + 1'b1;
        pring_next_q <= pring_next_q + (PRING_ADDR_W'(1) << (next_tile.chirp_log2 - 4'd2));
        dprime_q     <= '0;
        group_q      <= '0;
      end else if (bin_finish) begin
        active_q <= 1'b0;
      end else if (issue) begin
        group_q <= step_last ? '0 : group_q + 1'b1;
        if (step_last) begin
          dprime_q <= dprime_q + 1'b1;
        end
      end
    end
  end

  // Hold the first band group of a d' until the evaluation of the previous d' ends no later than
  // its vector arrives. A bin with fewer bands than the one before would otherwise replace a
  // vector that is still being evaluated, and its cell would be lost.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eval_hold_q <= '0;
    end else if (issue && step_last) begin
      eval_hold_q <= group_last;
    end else if (eval_hold_q != '0) begin
      eval_hold_q <= eval_hold_q - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      pring_base_q  <= pring_next_q;
      ctx_q         <= next_bin.ctx;
      range_bin_q   <= next_bin.range_bin;
      bin_last_q    <= next_bin.bin_last;
      chirp_log2_q  <= next_tile.chirp_log2;
      band_log2_q   <= next_tile.band_log2;
      dprime_log2_q <= next_tile.dprime_log2;
    end
  end

  assign pring_release_valid = bin_finish;
  assign pring_release       = 13'(1) << (chirp_log2_q - 4'd2);

  // Readout meta data, aligned with the RAM latency
  assign read_meta.group            = group_q;
  assign read_meta.group_first      = (group_q == '0);
  assign read_meta.group_last       = step_last;
  assign read_meta.half             = half;
  assign read_meta.meta.ctx         = ctx_q;
  assign read_meta.meta.range_bin   = range_bin_q;
  assign read_meta.meta.dprime      = dprime_q;
  assign read_meta.meta.row_last    = (dprime_q == dprime_last);
  assign read_meta.meta.bin_last    = bin_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_valid_s2 <= 1'b0;
    end else begin
      read_valid_s1 <= issue;
      read_valid_s2 <= read_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    read_meta_s1 <= read_meta;
    read_meta_s2 <= read_meta_s1;
  end

  // Place the four lanes into their bands
  always_comb begin
    logic [2:0] band_log2;
    logic [1:0] lane;
    logic [3:0] band;
    lane      = '0;
    band      = '0;
    band_log2 = ctx_tile[read_meta_s2.meta.ctx].band_log2;
    assembly  = read_meta_s2.group_first ? '0 : assembly_q;
    if (band_log2 >= 3'd2) begin
      for (int quarter = 0; quarter < 4; quarter++) begin
        lane = 2'({quarter[0], quarter[1]});
        band = 4'(read_meta_s2.group) + (4'(quarter) << (band_log2 - 3'd2));
        assembly[band] = pring_rd_data[lane];
      end
    end else begin
      assembly[0] = pring_rd_data[{read_meta_s2.half, 1'b0}];
      assembly[1] = pring_rd_data[{read_meta_s2.half, 1'b1}];
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_s2) begin
      assembly_q <= assembly;
    end
  end

  // Shift search and NCI power of each complete vector
  assign vector_load = read_valid_s2 && read_meta_s2.group_last;

  sfr_doppler_eval u_eval (
    .clk             (clk),
    .rst_n           (rst_n),
    .vector_load     (vector_load),
    .vector_bands    (assembly),
    .vector_meta     (read_meta_s2.meta),
    .ctx_tile        (ctx_tile),
    .eval_push_valid (push),
    .eval_push_meta  (push_meta),
    .eval_push_shift (push_shift),
    .eval_push_power (push_power)
  );

  // Queue entry of the evaluated cell
  assign push_tile = ctx_tile[push_meta.ctx];

  always_comb begin
    push_cell                = '0;
    push_cell.ctx            = push_meta.ctx;
    push_cell.tile_last      = push_meta.bin_last && push_meta.row_last;
    push_cell.nci.tag        = push_tile.tag;
    push_cell.nci.range_bin  = push_meta.range_bin;
    push_cell.nci.dprime     = push_meta.dprime;
    push_cell.nci.shift      = push_shift;
    push_cell.nci.power      = push_power;
    push_cell.nci.row_last   = push_meta.row_last;
    push_cell.nci.frame_last = push_tile.last_tile && push_meta.bin_last && push_meta.row_last;
  end

  // Shift ring for the write-back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sring_ptr_q <= '0;
      bin_done_q  <= 1'b0;
    end else begin
      bin_done_q <= push && push_meta.row_last;
      if (push && push_meta.row_last) begin
        sring_ptr_q <= sring_ptr_q + (SRING_ADDR_W'(1) << push_tile.dprime_log2);
      end
    end
  end

  assign search_bin_done = bin_done_q;

  begin : g_sring
    sfr_ecc_flip_t ecc_inject;
    logic ecc_corrected;
    logic ecc_uncorrected;

    sfr_ram_1r1w #(
      .WIDTH        (BAND_W),
      .DEPTH        (SRING_DEPTH),
      .READ_LATENCY (2)
    ) u_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (push),
      .wr_addr         (sring_ptr_q + SRING_ADDR_W'(push_meta.dprime)),
      .wr_data         (push_shift),
      .rd_en           (sring_rd_valid),
      .rd_addr         (sring_rd_addr),
      .rd_data         (sring_rd_data),
      .ecc_inject      (ecc_inject),
      .ecc_corrected   (ecc_corrected),
      .ecc_uncorrected (ecc_uncorrected)
    );

    sfr_ram_ecc_tap #(
      .DEPTH        (SRING_DEPTH),
      .READ_LATENCY (2),
      .RAM_INDEX    (ECC_RAM_DOPPLER_RING)
    ) u_ram_ecc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_ecc_control    (ctrl_search_ecc),
      .wr_en               (push),
      .wr_addr             (sring_ptr_q + SRING_ADDR_W'(push_meta.dprime)),
      .rd_en               (sring_rd_valid),
      .rd_addr             (sring_rd_addr),
      .rd_written          (1'b1),
      .tap_ram_inject      (ecc_inject),
      .ram_tap_corrected   (ecc_corrected),
      .ram_tap_uncorrected (ecc_uncorrected),
      .tap_ctrl_event      (search_ctrl_ecc[LANES])
    );
  end

  // NCI queue, credits keep it from overflowing
  sfr_fifo #(
    .T     (sfr_dop_cell_t),
    .DEPTH (NCI_DEPTH)
  ) u_nci_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (push),
    .in_ready  (fifo_in_ready),
    .in_data   (push_cell),
    .out_valid (fifo_out_valid),
    .out_ready (fifo_out_ready),
    .out_data  (fifo_out),
    .count     (fifo_count)
  );

  // Output register, cells of a stale tile are dropped before they are offered
  assign drop           = fifo_out_valid && !out_valid_q && ctx_abandon[fifo_out.ctx];
  assign take           = fifo_out_valid && !ctx_abandon[fifo_out.ctx]
                       && (!out_valid_q || doppler_detect_ready);
  assign fifo_out_ready = drop || take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else if (take) begin
      out_valid_q <= 1'b1;
    end else if (doppler_detect_ready) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      out_q <= fifo_out;
    end
  end

  assign doppler_detect_valid = out_valid_q;
  assign doppler_detect_nci   = out_q.nci;
  assign nci_done_valid       = (out_valid_q && doppler_detect_ready && out_q.tile_last)
                             || (drop && fifo_out.tile_last);
  assign nci_done_ctx         = drop ? fifo_out.ctx : out_q.ctx;

  logic unused_ok;
  assign unused_ok = ^{fifo_in_ready, push_tile, next_tile};

endmodule
