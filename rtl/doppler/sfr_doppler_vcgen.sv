// Doppler virtual-channel extraction and packing

module sfr_doppler_vcgen
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int  XRING_DEPTH  = TILE_SAMPLES / XRING_BANKS,
  parameter int  SRING_DEPTH  = 2 * DOPPLER_FFT_MAX,
  parameter int  WFIFO_DEPTH  = 32,
  localparam int XRING_ADDR_W = $clog2(XRING_DEPTH),
  localparam int SRING_ADDR_W = $clog2(SRING_DEPTH),
  localparam int WFIFO_COUNT_W = $clog2(WFIFO_DEPTH + 1)
) (
  input  logic                                clk,
  input  logic                                rst_n,

  // Bins ready for write-back
  input  logic                                search_bin_done,
  input  sfr_dop_bin_t [BIN_TABLE_DEPTH-1:0]  bin_table,
  input  logic [CTX_NUM-1:0]                  ctx_abandon,
  input  sfr_dop_tile_t [CTX_NUM-1:0]         ctx_tile,

  // Shift ring read port
  output logic                                sring_rd_valid,
  output logic [SRING_ADDR_W-1:0]             sring_rd_addr,
  input  logic [BAND_W-1:0]                   sring_rd_data,

  // Spectrum ring read port
  output logic [VC_LANES-1:0]                   xbuf_rd_valid,
  output logic [VC_LANES-1:0][XRING_BANK_W-1:0] xbuf_rd_bank,
  output logic [VC_LANES-1:0][XRING_ADDR_W-1:0] xbuf_rd_addr,
  input  sfr_cplx16_t [VC_LANES-1:0]            xbuf_rd_data,

  // Write-back beats
  output logic                                vcgen_beat_valid,
  output sfr_dop_beat_t                       vcgen_beat,
  input  logic [WFIFO_COUNT_W-1:0]            wfifo_count,

  // Ring release and tile completion
  output logic                                xring_release_valid,
  output logic [12:0]                         xring_release,
  output logic                                sring_release_valid,
  output logic [12:0]                         sring_release,
  output logic                                bin_release_valid,
  output logic                                vc_done_valid,
  output logic [CTX_W-1:0]                    vc_done_ctx
);

  localparam int STAGES = 7;

  typedef enum logic [1:0] {
    VC_IDLE  = 2'd0,
    VC_RUN   = 2'd1,
    VC_FLUSH = 2'd2
  } vc_state_e;

  typedef struct packed {
    logic                    flush;
    logic [CTX_W-1:0]        ctx;
    logic [DPRIME_W-1:0]     dprime;
    logic [TX_W-1:0]         tx;
    logic                    group;
    logic [3:0]              count;
    logic [XRING_ADDR_W-1:0] xring_base;
  } step_t;

  vc_state_e                  state_q;
  logic [BIN_SEQ_W-1:0]       seq_q;
  logic [BIN_SEQ_W:0]         pending_q;
  logic [CTX_W-1:0]           ctx_q;
  logic                       bin_last_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields of the tile are needed here
  sfr_dop_tile_t              tile_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [XRING_ADDR_W-1:0]    xring_base_q;
  logic [XRING_ADDR_W-1:0]    xring_next_q;
  logic [SRING_ADDR_W-1:0]    sring_base_q;
  logic [SRING_ADDR_W-1:0]    sring_next_q;
  logic [DPRIME_W-1:0]        dprime_q;
  logic [3:0]                 tx_q;
  logic                       group_q;
  logic [3:0]                 inflight_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // The write-back does not need the range bin
  sfr_dop_bin_t               next_bin;
  /* verilator lint_on UNUSEDSIGNAL */
  sfr_dop_tile_t              next_tile;
  logic                       credit_ok;
  logic                       abandon;
  logic                       step_issue;
  logic                       flush_issue;
  logic                       group_last;
  logic                       tx_last;
  logic                       dprime_last;
  logic                       bin_finish;
  logic                       load;
  step_t                      step;

  logic                       wide;
  logic [3:0]                 tx_remaining;
  logic [3:0]                 tx_take;
  logic [3:0]                 step_count;

  step_t [STAGES:1]           stage_step;
  logic [STAGES:1]            stage_valid;

  // Read lanes
  logic [VC_LANES-1:0]                      lane_used_s2;
  logic [VC_LANES-1:0][BAND_W-1:0]          lane_band_s2;
  logic [VC_LANES-1:0][3:0]                 lane_rx_s2;
  logic [VC_LANES-1:0]                      lane_used_s3;
  logic [VC_LANES-1:0][XRING_BANK_W-1:0]    lane_bank_s3;
  logic [VC_LANES-1:0][XRING_ADDR_W-1:0]    lane_addr_s3;

  // Packer
  sfr_cplx16_t [SAMPLES_PER_BEAT-1:0] pack_q;
  logic [3:0]                         fill_q;
  logic                               beat_valid_q;
  sfr_dop_beat_t                      beat_q;
  logic                               done_valid_q;
  logic [CTX_W-1:0]                   done_ctx_q;

  assign next_bin    = bin_table[seq_q];
  assign next_tile   = ctx_tile[next_bin.ctx];
  assign abandon     = ctx_abandon[ctx_q];
  assign credit_ok   = (32'(inflight_q) + 32'(wfifo_count)) < WFIFO_DEPTH;
  assign wide        = (tile_q.num_rx > 5'd3);
  assign group_last  = group_q || (tile_q.rx_log2 < 3'd4) || (tile_q.num_rx <= 5'd8);

  // Take as many transmitters as the tile allows, one less where two of them
  // would meet in one bank
  always_comb begin
    tx_remaining = tile_q.num_tx - tx_q;
    tx_take      = (tx_remaining < tile_q.vc_take) ? tx_remaining : tile_q.vc_take;
    if (tile_q.vc_pair && (tx_take >= 4'd2) && tile_q.vc_split[tx_q]) begin
      tx_take = 4'd1;
    end
    if (wide) begin
      step_count = group_q ? 4'(tile_q.num_rx - 5'd8)
                 : ((tile_q.num_rx > 5'd8) ? 4'd8 : 4'(tile_q.num_rx));
    end else if (tile_q.num_rx == 5'd1) begin
      step_count = tx_take;
    end else if (tile_q.num_rx == 5'd2) begin
      step_count = tx_take << 1;
    end else begin
      step_count = tx_take + (tx_take << 1);
    end
  end

  assign tx_last     = (tx_take == tx_remaining);
  assign dprime_last = (dprime_q == DPRIME_W'((1 << tile_q.dprime_log2) - 1));
  assign step_issue  = (state_q == VC_RUN) && !abandon && credit_ok;
  assign flush_issue = (state_q == VC_FLUSH) && credit_ok;
  assign bin_finish  = (state_q == VC_RUN) && (abandon || (step_issue && group_last && tx_last && dprime_last));
  assign load        = (pending_q != '0)
                    && ((state_q == VC_IDLE) || (bin_finish && !bin_last_q) || flush_issue);

  // Walk d', transmitter and receive group of each bin
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= VC_IDLE;
      seq_q        <= '0;
      pending_q    <= '0;
      ctx_q        <= '0;
      bin_last_q   <= 1'b0;
      xring_next_q <= '0;
      sring_next_q <= '0;
      dprime_q     <= '0;
      tx_q         <= '0;
      group_q      <= 1'b0;
    end else begin
      pending_q <= pending_q + (BIN_SEQ_W + 1)'(search_bin_done) - (BIN_SEQ_W + 1)'(load);
      if (load) begin
        state_q      <= VC_RUN;
        seq_q        <= seq_q + 1'b1;
        ctx_q        <= next_bin.ctx;
        bin_last_q   <= next_bin.bin_last;
        xring_next_q <= xring_next_q
                      + (XRING_ADDR_W'(1) << (4'(next_tile.rx_log2) + next_tile.chirp_log2 - 4'd4));
        sring_next_q <= sring_next_q + (SRING_ADDR_W'(1) << next_tile.dprime_log2);
        dprime_q     <= '0;
        tx_q         <= '0;
        group_q      <= 1'b0;
      end else if (bin_finish) begin
        state_q <= bin_last_q ? VC_FLUSH : VC_IDLE;
      end else if (flush_issue) begin
        state_q <= VC_IDLE;
      end else if (step_issue) begin
        group_q <= group_last ? 1'b0 : 1'b1;
        if (group_last) begin
          tx_q <= tx_last ? '0 : tx_q + tx_take;
          if (tx_last) begin
            dprime_q <= dprime_q + 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      tile_q       <= next_tile;
      xring_base_q <= xring_next_q;
      sring_base_q <= sring_next_q;
    end
  end

  assign xring_release_valid = bin_finish;
  assign xring_release       = 13'(1) << (4'(tile_q.rx_log2) + tile_q.chirp_log2 - 4'd4);
  assign sring_release_valid = bin_finish;
  assign sring_release       = 13'(1) << tile_q.dprime_log2;
  assign bin_release_valid   = bin_finish;

  // Step descriptor
  always_comb begin
    step            = '0;
    step.flush      = flush_issue;
    step.ctx        = ctx_q;
    step.dprime     = dprime_q;
    step.tx         = tx_q;
    step.group      = group_q;
    step.count      = step_count;
    step.xring_base = xring_base_q;
  end

  assign sring_rd_valid = step_issue;
  assign sring_rd_addr  = sring_base_q + SRING_ADDR_W'(dprime_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
      inflight_q  <= '0;
    end else begin
      stage_valid <= {stage_valid[STAGES-1:1], step_issue || flush_issue};
      inflight_q  <= inflight_q + 4'(step_issue || flush_issue) - 4'(stage_valid[STAGES]);
    end
  end

  always_ff @(posedge clk) begin
    stage_step <= {stage_step[STAGES-1:1], step};
  end

  // Transmitter and channel of every lane
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the geometry and band fields of the tile are used
  always_ff @(posedge clk) begin
    sfr_dop_tile_t tile;
    tile = ctx_tile[stage_step[1].ctx];
    for (int lane = 0; lane < VC_LANES; lane++) begin
      logic [3:0] tx_offset;
      logic [3:0] rx;
      logic [4:0] tx_index;
      if (tile.num_rx > 5'd3) begin
        tx_offset = '0;
        rx        = {stage_step[1].group, 3'(lane)};
      end else if (tile.num_rx == 5'd1) begin
        tx_offset = 4'(lane);
        rx        = '0;
      end else if (tile.num_rx == 5'd2) begin
        tx_offset = 4'(lane >> 1);
        rx        = 4'(lane & 1);
      end else begin
        tx_offset = (lane >= 3) ? 4'd1 : 4'd0;
        rx        = (lane >= 3) ? 4'(lane - 3) : 4'(lane);
      end
      tx_index = 5'(stage_step[1].tx) + 5'(tx_offset);
      lane_used_s2[lane]  <= !stage_step[1].flush && (4'(lane) < stage_step[1].count);
      lane_band_s2[lane]  <= (32'(tx_index) < TX_MAX) ? tile.tx_band[tx_index] : '0;
      lane_rx_s2[lane]    <= rx;
    end
  end

  // Rotated band of every lane and its bank and word in the spectrum ring
  always_ff @(posedge clk) begin
    sfr_dop_tile_t     tile;
    logic [3:0]        band_mask;
    logic [3:0]        low_shift;
    logic [DPRIME_W-1:0] low_dprime;
    logic [3:0]        high_dprime;
    tile        = ctx_tile[stage_step[2].ctx];
    band_mask   = 4'((1 << tile.band_log2) - 1);
    low_shift   = tile.chirp_log2 - 4'd4;
    low_dprime  = stage_step[2].dprime & DPRIME_W'((1 << low_shift) - 1);
    high_dprime = 4'(stage_step[2].dprime >> low_shift);
    for (int lane = 0; lane < VC_LANES; lane++) begin
      logic [3:0] band;
      logic [3:0] sixteenth;
      band                = (lane_band_s2[lane] + sring_rd_data) & band_mask;
      sixteenth           = (band << (3'd4 - tile.band_log2)) | high_dprime;
      lane_used_s3[lane]  <= lane_used_s2[lane];
      lane_bank_s3[lane]  <= sixteenth + sfr_dop_rx_bank(lane_rx_s2[lane], tile.vc_pair, tile.band_log2);
      lane_addr_s3[lane]  <= stage_step[2].xring_base
                          + (XRING_ADDR_W'(lane_rx_s2[lane]) << low_shift)
                          + XRING_ADDR_W'(low_dprime);
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign xbuf_rd_valid = lane_used_s3 & {VC_LANES{stage_valid[3]}};
  assign xbuf_rd_bank  = lane_bank_s3;
  assign xbuf_rd_addr  = lane_addr_s3;

  // Pack channels into full beats, flush the rest at the end of a tile
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q       <= '0;
      beat_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
      done_ctx_q   <= '0;
    end else begin
      beat_valid_q <= 1'b0;
      done_valid_q <= 1'b0;
      if (stage_valid[6]) begin
        if (stage_step[6].flush) begin
          beat_valid_q <= (fill_q != '0);
          fill_q       <= '0;
          done_valid_q <= 1'b1;
          done_ctx_q   <= stage_step[6].ctx;
        end else begin
          beat_valid_q <= (fill_q + stage_step[6].count >= 4'd8);
          fill_q       <= (fill_q + stage_step[6].count >= 4'd8) ? fill_q + stage_step[6].count - 4'd8
                                                                 : fill_q + stage_step[6].count;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    sfr_cplx16_t [2*SAMPLES_PER_BEAT-1:0] combined;
    for (int slot = 0; slot < 2 * SAMPLES_PER_BEAT; slot++) begin
      logic [4:0] offset;
      offset = 5'(slot) - 5'(fill_q);
      if (slot < SAMPLES_PER_BEAT && 4'(slot) < fill_q) begin
        combined[slot] = pack_q[slot];
      end else if (offset < 5'(stage_step[6].count)) begin
        combined[slot] = xbuf_rd_data[offset[2:0]];
      end else begin
        combined[slot] = '0;
      end
    end
    if (stage_valid[6]) begin
      beat_q.ctx <= stage_step[6].ctx;
      if (stage_step[6].flush) begin
        beat_q.data <= pack_q;
        beat_q.mask <= SAMPLES_PER_BEAT'((1 << fill_q) - 1);
      end else if (fill_q + stage_step[6].count >= 4'd8) begin
        beat_q.data <= combined[SAMPLES_PER_BEAT-1:0];
        beat_q.mask <= '1;
        pack_q      <= combined[2*SAMPLES_PER_BEAT-1:SAMPLES_PER_BEAT];
      end else begin
        pack_q <= combined[SAMPLES_PER_BEAT-1:0];
      end
    end
  end

  assign vcgen_beat_valid = beat_valid_q;
  assign vcgen_beat       = beat_q;
  assign vc_done_valid    = done_valid_q;
  assign vc_done_ctx      = done_ctx_q;

  logic unused_ok;
  assign unused_ok = ^{stage_step[STAGES], stage_step[5:3]};

endmodule
