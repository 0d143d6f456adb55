// Doppler column feed, window and transform

module sfr_doppler_feed
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int NUM_HEADS        = NUM_HEADS_MAX,
  parameter int DOPPLER_FFT_SIZE = DOPPLER_FFT_MAX,
  parameter int XRING_DEPTH      = TILE_SAMPLES / XRING_BANKS,
  parameter int PRING_DEPTH      = DOPPLER_FFT_MAX,
  parameter int SRING_DEPTH      = 2 * DOPPLER_FFT_MAX,
  localparam int FFT_LOG2        = $clog2(DOPPLER_FFT_SIZE)
) (
  input  logic                          clk,
  input  logic                          rst_n,

  // Window table writes
  input  logic                          ctrl_tbl_wr_valid,
  input  sfr_tbl_wr_t                   ctrl_tbl_wr,

  // Tile contexts
  input  logic [CTX_NUM-1:0]            ctx_valid,
  input  logic [CTX_NUM-1:0]            ctx_read_done,
  input  logic                          reader_done_valid,
  input  logic [CTX_W-1:0]              reader_done_ctx,
  input  logic [CTX_NUM-1:0]            ctx_feed_done,
  input  logic [CTX_NUM-1:0]            ctx_abandon,
  input  sfr_dop_tile_t [CTX_NUM-1:0]   ctx_tile,
  output logic                          feed_done_valid,
  output logic [CTX_W-1:0]              feed_done_ctx,
  output logic                          feed_done_skip,

  // Tile buffer read port
  output logic                          feed_buf_valid,
  output logic                          feed_buf_buffer,
  output logic [TPOS_W-1:0]             feed_buf_beat,
  output logic [COLS_W-1:0]             feed_buf_col,
  output logic [2:0]                    feed_buf_row_log2,
  input  sfr_cplx16_t [LANES-1:0]       feed_buf_data,

  // Bin table and ring space
  output logic                          feed_bin_valid,
  output sfr_dop_bin_t                  feed_bin,
  input  logic                          xring_release_valid,
  input  logic [12:0]                   xring_release,
  input  logic                          pring_release_valid,
  input  logic [12:0]                   pring_release,
  input  logic                          sring_release_valid,
  input  logic [12:0]                   sring_release,
  input  logic                          bin_release_valid,

  // Transform output
  output logic                          fft_out_valid,
  output logic                          fft_out_first,
  output logic                          fft_out_last,
  output sfr_cplx_fft_t [LANES-1:0]     fft_out_data,
  output logic [FFT_LOG2-1:0]           fft_out_sat,

  input  sfr_ecc_ctl_t                  ctrl_feed_ecc,
  output sfr_ecc_evt_t [LANES-1:0]      feed_ctrl_window_ecc,
  output sfr_ecc_evt_t [$clog2(DOPPLER_FFT_SIZE)-3:0] feed_ctrl_fft_ecc
);

  localparam int HEAD_SEL_W = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1;
  localparam int WIN_BEATS = DOPPLER_FFT_SIZE / LANES;
  localparam int WIN_BEAT_W = $clog2(WIN_BEATS);
  localparam int WIN_DEPTH = (1 << HEAD_SEL_W) * 2 * WIN_BEATS;
  localparam int WIN_ADDR_W = $clog2(WIN_DEPTH);
  localparam int FEED_DELAY = 3;
  localparam int USED_W = 14;

  typedef enum logic {
    FEED_IDLE = 1'b0,
    FEED_RUN  = 1'b1
  } feed_state_e;

  feed_state_e        state_q;
  logic [CTX_W-1:0]   ctx_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields of the tile are needed here
  sfr_dop_tile_t      tile_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TPOS_W-1:0]  beat_q;
  logic [4:0]         rx_q;
  logic [ROW_W-1:0]   row_q;
  logic [COLS_W-1:0]  col_q;

  logic [TPOS_W-1:0]  beat_last;
  logic [ROW_W-1:0]   row_last;
  logic               bin_start;
  logic               column_end;
  logic               bin_end;
  logic               tile_end;
  logic               space_ok;
  logic               issue;
  logic               tile_start;
  logic               tile_skip;
  logic               tile_chain;
  logic [CTX_W-1:0]   ctx_next;
  logic [CTX_NUM-1:0] read_done;

  logic [USED_W-1:0]  xring_used_q;
  logic [USED_W-1:0]  pring_used_q;
  logic [USED_W-1:0]  sring_used_q;
  logic [BIN_SEQ_W:0] bins_used_q;
  logic [USED_W-1:0]  xring_need;
  logic [USED_W-1:0]  pring_need;
  logic [USED_W-1:0]  sring_need;

  // Window table
  logic [LANES-1:0]                   win_wr_en;
  logic [WIN_ADDR_W-1:0]              win_wr_addr;
  logic [WIN_ADDR_W-1:0]              win_rd_addr;
  logic [LANES-1:0][WINDOW_W-1:0]     win_rd_data;
  logic [LANES-1:0][WINDOW_W-1:0]     win_data_s3;

  // Sideband to the multiply
  logic [FEED_DELAY:1]                side_valid;
  logic [FEED_DELAY:1]                side_first;
  logic [FEED_DELAY:1]                side_last;
  logic [FEED_DELAY:1][3:0]           side_log2;
  logic [FEED_DELAY:1][FFT_LOG2-1:0]  side_scale;

  logic                               mul_valid_s4;
  logic                               mul_valid_s5;
  logic                               fft_in_valid;
  logic [1:0]                         mul_first;
  logic [1:0]                         mul_last;
  logic [1:0][3:0]                    mul_log2;
  logic [1:0][FFT_LOG2-1:0]           mul_scale;
  logic                               fft_in_first;
  logic                               fft_in_last;
  logic [3:0]                         fft_in_log2;
  logic [FFT_LOG2-1:0]                fft_in_scale;
  logic signed [LANES-1:0][1:0][2*SAMPLE_W-1:0] product_s4;
  logic signed [LANES-1:0][1:0][2*SAMPLE_W-1:0] product_s5;
  sfr_cplx_fft_t [LANES-1:0]          fft_in_data;
  logic                               fft_out_tag;

  // Loop bounds of the tile
  assign beat_last  = TPOS_W'((1 << (tile_q.chirp_log2 - 4'd2)) - 1);
  assign row_last   = ROW_W'((1 << tile_q.tile_log2) - 1);
  assign bin_start  = (beat_q == '0) && (rx_q == '0);
  assign column_end = (beat_q == beat_last);
  assign bin_end    = column_end && (rx_q == tile_q.num_rx - 5'd1);
  assign tile_end   = bin_end && (row_q == row_last);

  // Ring space for one more bin
  assign xring_need = USED_W'(1) << (4'(tile_q.rx_log2) + tile_q.chirp_log2 - 4'd4);
  assign pring_need = USED_W'(1) << (tile_q.chirp_log2 - 4'd2);
  assign sring_need = USED_W'(1) << tile_q.dprime_log2;
  assign space_ok   = (xring_used_q + xring_need <= USED_W'(XRING_DEPTH))
                   && (pring_used_q + pring_need <= USED_W'(PRING_DEPTH))
                   && (sring_used_q + sring_need <= USED_W'(SRING_DEPTH))
                   && (bins_used_q < (BIN_SEQ_W + 1)'(BIN_TABLE_DEPTH));

  // Take the reader's completion in its own cycle, so that a tile whose last
  // beat returns in the last cycle of the tile before still follows it
  // directly
  assign read_done  = ctx_read_done | ({CTX_NUM{reader_done_valid}} & (CTX_NUM'(1) << reader_done_ctx));

  assign issue      = (state_q == FEED_RUN) && (!bin_start || space_ok);
  assign tile_start = (state_q == FEED_IDLE) && ctx_valid[ctx_q] && read_done[ctx_q]
                   && !ctx_feed_done[ctx_q];
  assign tile_skip  = tile_start && ctx_abandon[ctx_q];

  // Go straight on to the next tile to keep the transform busy
  assign ctx_next   = ctx_q + 1'b1;
  assign tile_chain = issue && tile_end && ctx_valid[ctx_next] && read_done[ctx_next]
                   && !ctx_feed_done[ctx_next] && !ctx_abandon[ctx_next];

  // Column sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FEED_IDLE;
      ctx_q   <= '0;
      beat_q  <= '0;
      rx_q    <= '0;
      row_q   <= '0;
      col_q   <= '0;
    end else if (tile_skip) begin
      ctx_q <= ctx_q + 1'b1;
    end else if (tile_start) begin
      state_q <= FEED_RUN;
      beat_q  <= '0;
      rx_q    <= '0;
      row_q   <= '0;
      col_q   <= '0;
    end else if (issue) begin
      beat_q <= column_end ? '0 : beat_q + 1'b1;
      if (column_end) begin
        col_q <= col_q + 1'b1;
        rx_q  <= bin_end ? '0 : rx_q + 1'b1;
      end
      if (bin_end) begin
        row_q <= row_q + 1'b1;
      end
      if (tile_end) begin
        state_q <= tile_chain ? FEED_RUN : FEED_IDLE;
        ctx_q   <= ctx_next;
        row_q   <= '0;
        col_q   <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tile_start) begin
      tile_q <= ctx_tile[ctx_q];
    end else if (tile_chain) begin
      tile_q <= ctx_tile[ctx_next];
    end
  end

  assign feed_done_valid = tile_skip || (issue && tile_end);
  assign feed_done_ctx   = ctx_q;
  assign feed_done_skip  = tile_skip;

  // Ring and bin accounting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xring_used_q <= '0;
      pring_used_q <= '0;
      sring_used_q <= '0;
      bins_used_q  <= '0;
    end else begin
      xring_used_q <= xring_used_q + ((issue && bin_start) ? xring_need : '0)
                    - (xring_release_valid ? USED_W'(xring_release) : '0);
      pring_used_q <= pring_used_q + ((issue && bin_start) ? pring_need : '0)
                    - (pring_release_valid ? USED_W'(pring_release) : '0);
      sring_used_q <= sring_used_q + ((issue && bin_start) ? sring_need : '0)
                    - (sring_release_valid ? USED_W'(sring_release) : '0);
      bins_used_q  <= bins_used_q + (BIN_SEQ_W + 1)'(issue && bin_start)
                    - (BIN_SEQ_W + 1)'(bin_release_valid);
    end
  end

  assign feed_bin_valid     = issue && bin_start;
  assign feed_bin.ctx       = ctx_q;
  assign feed_bin.bin_last  = (row_q == row_last);
  assign feed_bin.range_bin = RANGE_BIN_W'((RANGE_BIN_W'(tile_q.tile) << tile_q.tile_log2) | RANGE_BIN_W'(row_q));

  // Tile buffer read
  assign feed_buf_valid    = issue;
  assign feed_buf_buffer   = tile_q.buffer;
  assign feed_buf_beat     = beat_q;
  assign feed_buf_col      = col_q;
  assign feed_buf_row_log2 = tile_q.row_log2;

  // Window table, one RAM per lane so that single coefficients can be written
  always_comb begin
    win_wr_en   = '0;
    win_wr_addr = WIN_ADDR_W'({ctrl_tbl_wr.head[HEAD_SEL_W-1:0], ctrl_tbl_wr.bank,
                               ctrl_tbl_wr.addr[WIN_BEAT_W+1:2]});
    if (ctrl_tbl_wr_valid && ctrl_tbl_wr.table_id == TBL_DOPPLER_WIN
        && 32'(ctrl_tbl_wr.head) < NUM_HEADS
        && 32'(ctrl_tbl_wr.addr) < DOPPLER_FFT_SIZE) begin
      win_wr_en[ctrl_tbl_wr.addr[1:0]] = 1'b1;
    end
  end

  assign win_rd_addr = WIN_ADDR_W'({
    tile_q.tag.head[HEAD_SEL_W-1:0], tile_q.bank_win, beat_q[WIN_BEAT_W-1:0]
  });

  for (genvar lane = 0; lane < LANES; lane++) begin : g_win
    sfr_ecc_flip_t ecc_inject;
    logic ecc_corrected;
    logic ecc_uncorrected;

    sfr_ram_1r1w #(
      .WIDTH        (WINDOW_W),
      .DEPTH        (WIN_DEPTH),
      .READ_LATENCY (2)
    ) u_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (win_wr_en[lane]),
      .wr_addr         (win_wr_addr),
      .wr_data         (ctrl_tbl_wr.data[WINDOW_W-1:0]),
      .rd_en           (issue),
      .rd_addr         (win_rd_addr),
      .rd_data         (win_rd_data[lane]),
      .ecc_inject      (ecc_inject),
      .ecc_corrected   (ecc_corrected),
      .ecc_uncorrected (ecc_uncorrected)
    );

    sfr_ram_ecc_tap #(
      .DEPTH        (WIN_DEPTH),
      .READ_LATENCY (2),
      .RAM_INDEX    (ECC_RAM_DOPPLER_WINDOW),
      .HEAD_STRIDE  (2 * WIN_BEATS)
    ) u_ram_ecc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_ecc_control    (ctrl_feed_ecc),
      .wr_en               (win_wr_en[lane]),
      .wr_addr             (win_wr_addr),
      .rd_en               (issue),
      .rd_addr             (win_rd_addr),
      .rd_written          (1'b1),
      .tap_ram_inject      (ecc_inject),
      .ram_tap_corrected   (ecc_corrected),
      .ram_tap_uncorrected (ecc_uncorrected),
      .tap_ctrl_event      (feed_ctrl_window_ecc[lane])
    );
  end

  // Align the window with the tile buffer data
  always_ff @(posedge clk) begin
    win_data_s3 <= win_rd_data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid   <= '0;
      mul_valid_s4 <= 1'b0;
      mul_valid_s5 <= 1'b0;
      fft_in_valid <= 1'b0;
    end else begin
      side_valid   <= {side_valid[FEED_DELAY-1:1], issue};
      mul_valid_s4 <= side_valid[FEED_DELAY];
      mul_valid_s5 <= mul_valid_s4;
      fft_in_valid <= mul_valid_s5;
    end
  end

  always_ff @(posedge clk) begin
    side_first <= {side_first[FEED_DELAY-1:1], beat_q == '0};
    side_last  <= {side_last[FEED_DELAY-1:1], column_end};
    side_log2  <= {side_log2[FEED_DELAY-1:1], tile_q.chirp_log2};
    side_scale <= {side_scale[FEED_DELAY-1:1], tile_q.doppler_scale[FFT_LOG2-1:0]};
    mul_first  <= {mul_first[0], side_first[FEED_DELAY]};
    mul_last   <= {mul_last[0], side_last[FEED_DELAY]};
    mul_log2   <= {mul_log2[0], side_log2[FEED_DELAY]};
    mul_scale  <= {mul_scale[0], side_scale[FEED_DELAY]};
    fft_in_first <= mul_first[1];
    fft_in_last  <= mul_last[1];
    fft_in_log2  <= mul_log2[1];
    fft_in_scale <= mul_scale[1];
  end

  // Window multiply, two register stages
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      product_s4[lane][0] <= feed_buf_data[lane].re * $signed(win_data_s3[lane]);
      product_s4[lane][1] <= feed_buf_data[lane].im * $signed(win_data_s3[lane]);
    end
    product_s5 <= product_s4;
  end

  // Round by 11 bits and saturate to the transform width
  function automatic logic signed [FFT_DATA_W-1:0] window_round(
      input logic signed [2*SAMPLE_W-1:0] product);
    logic signed [2*SAMPLE_W:0] shifted;
    shifted = ((2 * SAMPLE_W + 1)'(product) + (2 * SAMPLE_W + 1)'(1024)) >>> 11;
    if (shifted > (2 * SAMPLE_W + 1)'((1 << (FFT_DATA_W - 1)) - 1)) begin
      return FFT_DATA_W'((1 << (FFT_DATA_W - 1)) - 1);
    end
    if (shifted < -(2 * SAMPLE_W + 1)'(1 << (FFT_DATA_W - 1))) begin
      return FFT_DATA_W'(-(1 << (FFT_DATA_W - 1)));
    end
    return shifted[FFT_DATA_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      fft_in_data[lane].re <= window_round(product_s5[lane][0]);
      fft_in_data[lane].im <= window_round(product_s5[lane][1]);
    end
  end

  sfr_fft #(
    .MAX_LOG2 (FFT_LOG2),
    .TAG_W    (1)
  ) u_fft (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (fft_in_valid),
    .in_first     (fft_in_first),
    .in_last      (fft_in_last),
    .in_log2      (fft_in_log2),
    .in_scale     (fft_in_scale),
    .in_tag       (1'b0),
    .in_data      (fft_in_data),
    .out_valid    (fft_out_valid),
    .out_first    (fft_out_first),
    .out_last     (fft_out_last),
    .out_tag      (fft_out_tag),
    .out_data     (fft_out_data),
    .out_sat      (fft_out_sat),
    .ctrl_fft_ecc (ctrl_feed_ecc),
    .fft_ctrl_ecc (feed_ctrl_fft_ecc)
  );

  logic unused_ok;
  assign unused_ok = fft_out_tag;

endmodule
