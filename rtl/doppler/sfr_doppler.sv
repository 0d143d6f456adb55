// Doppler engine

module sfr_doppler
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int NUM_HEADS        = NUM_HEADS_MAX,
  parameter int DOPPLER_FFT_SIZE = DOPPLER_FFT_MAX,
  parameter int TILE_SIZE        = TILE_SAMPLES
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  logic                                                 ctrl_tbl_wr_valid,
  input  sfr_tbl_wr_t                                          ctrl_tbl_wr,
  input  sfr_cfg_t     [NUM_HEADS-1:0][NUM_SLOTS-1:0]          sched_snap,
  input  logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic         [NUM_HEADS-1:0]                         sched_head_purge,
  input  logic                                                 sched_doppler_valid,
  input  sfr_doppler_job_t                                     sched_doppler_job,
  output logic                                                 doppler_sched_ready,
  output logic                                                 doppler_sched_fence_valid,
  output sfr_doppler_job_t                                     doppler_sched_fence,
  output logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0]          doppler_sched_busy,
  output logic                                                 doppler_sched_hold_valid,
  output sfr_doppler_hold_t                                    doppler_sched_hold,
  output logic                                                 doppler_sat_valid,
  output sfr_sat_evt_t                                         doppler_sat,
  output logic                                                 doppler_detect_valid,
  input  logic                                                 doppler_detect_ready,
  output sfr_nci_t                                             doppler_detect_nci,
  output logic                                                 doppler_fabric_req_valid,
  input  logic                                                 doppler_fabric_req_ready,
  output logic                                                 doppler_fabric_req_write,
  output sfr_mem_req_t                                         doppler_fabric_req,
  output logic                                                 doppler_fabric_wdat_valid,
  input  logic                                                 doppler_fabric_wdat_ready,
  output sfr_mem_wdat_t                                        doppler_fabric_wdat,
  input  logic                                                 fabric_doppler_rdat_valid,
  input  sfr_mem_rdat_t                                        fabric_doppler_rdat,
  input  logic                                                 fabric_doppler_bresp_valid,
  input  sfr_mem_bresp_t                                       fabric_doppler_bresp,
  input  sfr_ecc_ctl_t                                         ctrl_doppler_ecc,
  output sfr_ecc_evt_t [4:0]                                   doppler_ctrl_ecc,
  output sfr_ecc_evt_t                                         doppler_ctrl_fft_ecc
);

  localparam int FFT_LOG2 = $clog2(DOPPLER_FFT_SIZE);
  localparam int XRING_DEPTH = TILE_SIZE / XRING_BANKS;
  localparam int XRING_ADDR_W = $clog2(XRING_DEPTH);
  localparam int PRING_DEPTH = DOPPLER_FFT_SIZE;
  localparam int PRING_ADDR_W = $clog2(PRING_DEPTH);
  localparam int SRING_DEPTH = 2 * DOPPLER_FFT_SIZE;
  localparam int SRING_ADDR_W = $clog2(SRING_DEPTH);
  localparam int WFIFO_DEPTH = 64;
  localparam int WFIFO_COUNT_W = $clog2(WFIFO_DEPTH + 1);
  localparam int SETUP_STAGES = 6;

  // Context table
  logic [CTX_NUM-1:0]           ctx_valid_q;
  logic [CTX_NUM-1:0]           ctx_setup_q;
  logic [CTX_NUM-1:0]           ctx_read_done_q;
  logic [CTX_NUM-1:0]           ctx_feed_done_q;
  logic [CTX_NUM-1:0]           ctx_nci_done_q;
  logic [CTX_NUM-1:0]           ctx_vc_done_q;
  logic [CTX_NUM-1:0]           ctx_write_done_q;
  logic [CTX_NUM-1:0]           ctx_fenced_q;
  logic [CTX_NUM-1:0]           ctx_abandon_q;
  sfr_tag_t [CTX_NUM-1:0]       ctx_tag_q;
  sfr_dop_tile_t [CTX_NUM-1:0]  ctx_tile_q;
  logic [CTX_NUM-1:0]           ctx_alloc;
  logic [CTX_NUM-1:0]           ctx_retire;
  logic [CTX_NUM-1:0]           ctx_valid_next;
  logic [CTX_NUM-1:0]           write_idle;
  logic [CTX_W-1:0]             alloc_ptr_q;
  logic                         buffer_ptr_q;
  logic [1:0]                   buffer_free_q;
  logic [1:0]                   buffer_free_next;
  logic                         ready_q;
  logic                         accept;

  // Setup pipeline
  logic [SETUP_STAGES:1]        setup_valid;
  logic [CTX_W-1:0]             setup_ctx [SETUP_STAGES:1];
  sfr_dop_tile_t                setup_tile [SETUP_STAGES:1];
  sfr_cfg_t                     setup_cfg_s1;
  logic [TILE_IDX_W+4:0]        offset_factor_s3;
  logic [TILE_IDX_W+4:0]        offset_factor_s4;
  logic [8:0]                   channels_s3;
  logic [8:0]                   channels_s4;
  logic [AXI_ADDR_W-1:0]        offset_s5;
  logic [15:0]                  vc_samples_s5;

  // Unit events
  logic                         reader_done_valid;
  logic [CTX_W-1:0]             reader_done_ctx;
  logic                         reader_err_valid;
  logic [CTX_W-1:0]             reader_err_ctx;
  logic                         feed_done_valid;
  logic [CTX_W-1:0]             feed_done_ctx;
  logic                         feed_done_skip;
  logic                         nci_done_valid;
  logic [CTX_W-1:0]             nci_done_ctx;
  logic                         vc_done_valid;
  logic [CTX_W-1:0]             vc_done_ctx;
  logic                         write_done_valid;
  logic [CTX_W-1:0]             write_done_ctx;
  logic                         write_err_valid;
  logic [CTX_W-1:0]             write_err_ctx;
  logic                         fence_valid;
  logic [CTX_W-1:0]             fence_ctx;

  // Request arbiter
  logic                         reader_req_valid;
  logic                         reader_req_ready;
  sfr_mem_req_t                 reader_req;
  logic                         writer_req_valid;
  logic                         writer_req_ready;
  sfr_mem_req_t                 writer_req;
  logic                         grant_write;
  logic                         grant_q;
  logic                         lock_q;
  logic                         last_write_q;

  // Internal paths
  logic                         reader_buf_valid;
  logic                         reader_buf_buffer;
  logic [ROW_W-1:0]             reader_buf_chirp;
  logic [COLS_W-1:0]            reader_buf_col;
  logic [COLS_W-1:0]            reader_buf_cols;
  logic [2:0]                   reader_buf_row_log2;
  sfr_cplx16_t [SAMPLES_PER_BEAT-1:0] reader_buf_data;
  logic                         feed_buf_valid;
  logic                         feed_buf_buffer;
  logic [TPOS_W-1:0]            feed_buf_beat;
  logic [COLS_W-1:0]            feed_buf_col;
  logic [2:0]                   feed_buf_row_log2;
  sfr_cplx16_t [LANES-1:0]      feed_buf_data;
  logic                         feed_bin_valid;
  sfr_dop_bin_t                 feed_bin;
  sfr_dop_bin_t [BIN_TABLE_DEPTH-1:0] bin_table_q;
  logic [BIN_SEQ_W-1:0]         bin_seq_q;
  logic                         xring_release_valid;
  logic [12:0]                  xring_release;
  logic                         pring_release_valid;
  logic [12:0]                  pring_release;
  logic                         sring_release_valid;
  logic [12:0]                  sring_release;
  logic                         bin_release_valid;
  logic                         fft_out_valid;
  logic                         fft_out_first;
  logic                         fft_out_last;
  sfr_cplx_fft_t [LANES-1:0]    fft_out_data;
  logic [FFT_LOG2-1:0]          fft_out_sat;
  logic                         colout_xbuf_valid;
  logic [XRING_ADDR_W-1:0]      colout_xbuf_base;
  logic [3:0]                   colout_xbuf_rx;
  logic [XRING_BANK_W-1:0]      colout_xbuf_rx_bank;
  logic [TPOS_W-1:0]            colout_xbuf_beat;
  logic [3:0]                   colout_xbuf_chirp_log2;
  sfr_cplx16_t [LANES-1:0]      colout_xbuf_data;
  logic                         colout_pring_valid;
  logic [PRING_ADDR_W-1:0]      colout_pring_addr;
  logic [LANES-1:0][PSUM_W-1:0] colout_pring_data;
  logic                         colout_bin_done;
  logic                         search_bin_done;
  logic                         sring_rd_valid;
  logic [SRING_ADDR_W-1:0]      sring_rd_addr;
  logic [BAND_W-1:0]            sring_rd_data;
  logic [VC_LANES-1:0]          xbuf_rd_valid;
  logic [VC_LANES-1:0][XRING_BANK_W-1:0] xbuf_rd_bank;
  logic [VC_LANES-1:0][XRING_ADDR_W-1:0] xbuf_rd_addr;
  sfr_cplx16_t [VC_LANES-1:0]   xbuf_rd_data;
  logic                         vcgen_beat_valid;
  sfr_dop_beat_t                vcgen_beat;
  logic [WFIFO_COUNT_W-1:0]     wfifo_count;
  logic                         fence_valid_q;
  sfr_doppler_job_t             fence_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0] busy_q;

  // Accept a tile when a context and a tile buffer are free
  assign accept = sched_doppler_valid && ready_q;

  always_comb begin
    for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
      ctx_alloc[ctx]  = accept && (alloc_ptr_q == CTX_W'(ctx));
      ctx_retire[ctx] = ctx_valid_q[ctx] && ctx_setup_q[ctx] && ctx_read_done_q[ctx]
                     && ctx_feed_done_q[ctx] && ctx_nci_done_q[ctx] && ctx_vc_done_q[ctx]
                     && ctx_write_done_q[ctx] && write_idle[ctx]
                     && (ctx_fenced_q[ctx] || ctx_abandon_q[ctx]);
      ctx_valid_next[ctx] = (ctx_valid_q[ctx] && !ctx_retire[ctx]) || ctx_alloc[ctx];
    end
    buffer_free_next = buffer_free_q;
    if (feed_done_valid) begin
      buffer_free_next[ctx_tile_q[feed_done_ctx].buffer] = 1'b1;
    end
    if (accept) begin
      buffer_free_next[buffer_ptr_q] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q   <= '0;
      buffer_ptr_q  <= 1'b0;
      buffer_free_q <= 2'b11;
      ready_q       <= 1'b0;
    end else begin
      buffer_free_q <= buffer_free_next;
      if (accept) begin
        alloc_ptr_q  <= alloc_ptr_q + 1'b1;
        buffer_ptr_q <= !buffer_ptr_q;
      end
      ready_q <= !ctx_valid_next[accept ? alloc_ptr_q + 1'b1 : alloc_ptr_q]
              && buffer_free_next[accept ? !buffer_ptr_q : buffer_ptr_q];
    end
  end

  assign doppler_sched_ready = ready_q;

  // Return the transmitters per extraction step, so that the write-back of a
  // range bin never takes longer than its transform
  function automatic logic [3:0] vc_take(input logic [4:0] num_rx, input logic [2:0] band_log2);
    if (num_rx == 5'd1) return 4'd8;
    if (num_rx == 5'd2) return (band_log2 == 3'd4) ? 4'd2 : 4'd4;
    if (num_rx == 5'd3) return (band_log2 == 3'd4) ? 4'd1 : 4'd2;
    return 4'd1;
  endfunction

  // Return whether two transmitters B / 2 bands apart must take separate steps
  function automatic logic vc_pair(input logic [4:0] num_rx, input logic [2:0] band_log2);
    return ((num_rx == 5'd2) && (band_log2 == 3'd4)) || ((num_rx == 5'd3) && (band_log2 == 3'd3));
  endfunction

  // Derive the tile settings from the slot snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid <= '0;
    end else begin
      setup_valid <= {setup_valid[SETUP_STAGES-1:1], accept};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the Doppler settings of the snapshot are taken
  always_ff @(posedge clk) begin
    sfr_cfg_t cfg;
    int       head;
    head = (int'(sched_doppler_job.tag.head) < NUM_HEADS) ? int'(sched_doppler_job.tag.head) : 0;
    cfg  = sched_snap[head][sched_doppler_job.tag.slot];
    if (accept) begin
      setup_cfg_s1              <= cfg;
      setup_ctx[1]              <= alloc_ptr_q;
      setup_tile[1]             <= '0;
      setup_tile[1].tag         <= sched_doppler_job.tag;
      setup_tile[1].tile        <= sched_doppler_job.tile;
      setup_tile[1].buffer      <= buffer_ptr_q;
      setup_tile[1].base        <= cfg.cube_base[sched_doppler_job.tag.slot];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    sfr_dop_tile_t        tile;
    logic [BANDS_MAX-1:0] occupied;
    logic [3:0]           tile_log2;
    logic [2:0]           rx_log2;
    tile      = setup_tile[1];
    tile_log2 = sfr_tile_log2(setup_cfg_s1, $clog2(TILE_SIZE));
    rx_log2   = 3'(sfr_clog2_rx(setup_cfg_s1.num_rx));
    for (int band = 0; band < BANDS_MAX; band++) begin
      occupied[band] = (band >= (1 << setup_cfg_s1.band_log2));
      for (int tx = 0; tx < TX_MAX; tx++) begin
        if (tx < int'(setup_cfg_s1.num_tx) && int'(setup_cfg_s1.tx_band[tx]) == band) begin
          occupied[band] = 1'b1;
        end
      end
    end
    tile.chirp_log2    = setup_cfg_s1.chirp_log2;
    tile.num_rx        = setup_cfg_s1.num_rx;
    tile.rx_log2       = rx_log2;
    tile.num_tx        = setup_cfg_s1.num_tx;
    tile.band_log2     = setup_cfg_s1.band_log2;
    tile.dprime_log2   = setup_cfg_s1.chirp_log2 - 4'(setup_cfg_s1.band_log2);
    tile.tile_log2     = tile_log2;
    tile.row_log2      = 3'(tile_log2 + 4'(rx_log2) - 4'd3);
    tile.empty         = ~occupied;
    tile.vc_take       = vc_take(setup_cfg_s1.num_rx, setup_cfg_s1.band_log2);
    tile.vc_pair       = vc_pair(setup_cfg_s1.num_rx, setup_cfg_s1.band_log2);
    for (int tx = 0; tx < TX_MAX; tx++) begin
      tile.vc_split[tx] = (tx + 1 < TX_MAX)
                       && ((setup_cfg_s1.tx_band[tx] ^ setup_cfg_s1.tx_band[(tx + 1) % TX_MAX])
                           == BAND_W'((1 << setup_cfg_s1.band_log2) >> 1));
    end
    tile.tx_band       = setup_cfg_s1.tx_band;
    tile.doppler_scale = setup_cfg_s1.doppler_scale;
    tile.nci_shift     = setup_cfg_s1.nci_shift;
    tile.bank_win      = setup_cfg_s1.bank_doppler_win;
    tile.last_tile     = (32'(tile.tile) == (1 << (setup_cfg_s1.range_log2 - tile_log2)) - 1);
    tile.read_beats    = BEATS_W'(setup_cfg_s1.num_rx) << (tile_log2 + setup_cfg_s1.chirp_log2 - 4'd3);
    tile.cols          = COLS_W'(setup_cfg_s1.num_rx) << tile_log2;
    setup_tile[2]      <= tile;
    setup_ctx[2]       <= setup_ctx[1];
  end

  // Offset and write-back size, multiplies with two register stages
  always_ff @(posedge clk) begin
    offset_factor_s3 <= setup_tile[2].tile * setup_tile[2].num_rx;
    channels_s3      <= setup_tile[2].num_tx * setup_tile[2].num_rx;
    offset_factor_s4 <= offset_factor_s3;
    channels_s4      <= channels_s3;
    setup_tile[3]    <= setup_tile[2];
    setup_tile[4]    <= setup_tile[3];
    setup_ctx[3]     <= setup_ctx[2];
    setup_ctx[4]     <= setup_ctx[3];
  end

  always_ff @(posedge clk) begin
    offset_s5     <= AXI_ADDR_W'(offset_factor_s4)
                  << (5'(setup_tile[4].tile_log2) + 5'(setup_tile[4].chirp_log2) + 5'd2);
    vc_samples_s5 <= 16'(channels_s4) << (setup_tile[4].tile_log2 + setup_tile[4].dprime_log2);
    setup_tile[5] <= setup_tile[4];
    setup_ctx[5]  <= setup_ctx[4];
  end

  always_ff @(posedge clk) begin
    setup_tile[6]          <= setup_tile[5];
    setup_tile[6].base     <= setup_tile[5].base + offset_s5;
    setup_tile[6].vc_beats <= BEATS_W'((vc_samples_s5 + 16'd7) >> 3);
    setup_tile[6].vc_tail  <= vc_samples_s5[2:0];
    setup_ctx[6]           <= setup_ctx[5];
  end

  // Stale epoch or purge of the head
  logic [CTX_NUM-1:0] ctx_stale;

  always_comb begin
    for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
      int head;
      head           = (int'(ctx_tag_q[ctx].head) < NUM_HEADS) ? int'(ctx_tag_q[ctx].head) : 0;
      ctx_stale[ctx] = ctx_valid_q[ctx]
                    && ((sched_slot_epoch[head][ctx_tag_q[ctx].slot] != ctx_tag_q[ctx].epoch)
                        || sched_head_purge[head]);
    end
  end

  // Context state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q      <= '0;
      ctx_setup_q      <= '0;
      ctx_read_done_q  <= '0;
      ctx_feed_done_q  <= '0;
      ctx_nci_done_q   <= '0;
      ctx_vc_done_q    <= '0;
      ctx_write_done_q <= '0;
      ctx_fenced_q     <= '0;
      ctx_abandon_q    <= '0;
      ctx_tag_q        <= '0;
    end else begin
      ctx_valid_q <= ctx_valid_next;
      for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
        if (ctx_alloc[ctx]) begin
          ctx_tag_q[ctx]        <= sched_doppler_job.tag;
          ctx_setup_q[ctx]      <= 1'b0;
          ctx_read_done_q[ctx]  <= 1'b0;
          ctx_feed_done_q[ctx]  <= 1'b0;
          ctx_nci_done_q[ctx]   <= 1'b0;
          ctx_vc_done_q[ctx]    <= 1'b0;
          ctx_write_done_q[ctx] <= 1'b0;
          ctx_fenced_q[ctx]     <= 1'b0;
          ctx_abandon_q[ctx]    <= 1'b0;
        end else begin
          if (setup_valid[SETUP_STAGES] && setup_ctx[SETUP_STAGES] == CTX_W'(ctx)) begin
            ctx_setup_q[ctx] <= 1'b1;
          end
          if (reader_done_valid && reader_done_ctx == CTX_W'(ctx)) begin
            ctx_read_done_q[ctx] <= 1'b1;
          end
          if (feed_done_valid && feed_done_ctx == CTX_W'(ctx)) begin
            ctx_feed_done_q[ctx] <= 1'b1;
            if (feed_done_skip) begin
              ctx_nci_done_q[ctx] <= 1'b1;
              ctx_vc_done_q[ctx]  <= 1'b1;
            end
          end
          if (nci_done_valid && nci_done_ctx == CTX_W'(ctx)) begin
            ctx_nci_done_q[ctx] <= 1'b1;
          end
          if (vc_done_valid && vc_done_ctx == CTX_W'(ctx)) begin
            ctx_vc_done_q[ctx] <= 1'b1;
          end
          if (write_done_valid && write_done_ctx == CTX_W'(ctx)) begin
            ctx_write_done_q[ctx] <= 1'b1;
          end
          if (fence_valid && fence_ctx == CTX_W'(ctx)) begin
            ctx_fenced_q[ctx] <= 1'b1;
          end
          if (ctx_stale[ctx]
              || (reader_err_valid && reader_err_ctx == CTX_W'(ctx))
              || (write_err_valid && write_err_ctx == CTX_W'(ctx))) begin
            ctx_abandon_q[ctx] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
      if (setup_valid[SETUP_STAGES] && setup_ctx[SETUP_STAGES] == CTX_W'(ctx)) begin
        ctx_tile_q[ctx] <= setup_tile[SETUP_STAGES];
      end
    end
  end

  // Busy while any context of the slot is held
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0] busy_next;

  always_comb begin
    busy_next = '0;
    for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
      logic [HEAD_W-1:0] tag_head;
      logic              tag_slot;
      tag_head = ctx_alloc[ctx] ? sched_doppler_job.tag.head : ctx_tag_q[ctx].head;
      tag_slot = ctx_alloc[ctx] ? sched_doppler_job.tag.slot : ctx_tag_q[ctx].slot;
      for (int head = 0; head < NUM_HEADS; head++) begin
        if (ctx_valid_next[ctx] && int'(tag_head) == head) begin
          busy_next[head][tag_slot] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_next;
    end
  end

  assign doppler_sched_busy = busy_q;

  // Fence pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_valid_q <= 1'b0;
      fence_q       <= '0;
    end else begin
      fence_valid_q <= fence_valid;
      if (fence_valid) begin
        fence_q.tag  <= ctx_tile_q[fence_ctx].tag;
        fence_q.tile <= ctx_tile_q[fence_ctx].tile;
      end
    end
  end

  assign doppler_sched_fence_valid = fence_valid_q;
  assign doppler_sched_fence       = fence_q;

  // Hold time of every tile, reported in acceptance order
  sfr_doppler_hold u_hold (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ctx_alloc                (ctx_alloc),
    .ctx_valid                (ctx_valid_q),
    .ctx_feed_done            (ctx_feed_done_q),
    .ctx_vc_done              (ctx_vc_done_q),
    .ctx_tag                  (ctx_tag_q),
    .feed_buf_valid           (feed_buf_valid),
    .feed_done_valid          (feed_done_valid),
    .feed_done_ctx            (feed_done_ctx),
    .extract_step             (sring_rd_valid),
    .bin_release_valid        (bin_release_valid),
    .bin_table                (bin_table_q),
    .doppler_sched_hold_valid (doppler_sched_hold_valid),
    .doppler_sched_hold       (doppler_sched_hold)
  );

  // Bin table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_seq_q <= '0;
    end else if (feed_bin_valid) begin
      bin_seq_q <= bin_seq_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (feed_bin_valid) begin
      bin_table_q[bin_seq_q] <= feed_bin;
    end
  end

  // Share the request port, holding a grant until its request is taken
  assign grant_write = lock_q ? grant_q
                     : (writer_req_valid && (!reader_req_valid || !last_write_q));

  assign doppler_fabric_req_valid = grant_write ? writer_req_valid : reader_req_valid;
  assign doppler_fabric_req_write = grant_write;
  assign doppler_fabric_req       = grant_write ? writer_req : reader_req;
  assign reader_req_ready         = doppler_fabric_req_ready && !grant_write;
  assign writer_req_ready         = doppler_fabric_req_ready && grant_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q       <= 1'b0;
      grant_q      <= 1'b0;
      last_write_q <= 1'b0;
    end else begin
      lock_q  <= doppler_fabric_req_valid && !doppler_fabric_req_ready;
      grant_q <= grant_write;
      if (doppler_fabric_req_valid && doppler_fabric_req_ready) begin
        last_write_q <= grant_write;
      end
    end
  end

  sfr_doppler_reader u_reader (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ctx_valid                 (ctx_valid_q),
    .ctx_setup                 (ctx_setup_q),
    .ctx_read_done             (ctx_read_done_q),
    .ctx_abandon               (ctx_abandon_q),
    .ctx_tile                  (ctx_tile_q),
    .reader_done_valid         (reader_done_valid),
    .reader_done_ctx           (reader_done_ctx),
    .reader_err_valid          (reader_err_valid),
    .reader_err_ctx            (reader_err_ctx),
    .reader_req_valid          (reader_req_valid),
    .reader_req_ready          (reader_req_ready),
    .reader_req                (reader_req),
    .fabric_doppler_rdat_valid (fabric_doppler_rdat_valid),
    .fabric_doppler_rdat       (fabric_doppler_rdat),
    .reader_buf_valid          (reader_buf_valid),
    .reader_buf_buffer         (reader_buf_buffer),
    .reader_buf_chirp          (reader_buf_chirp),
    .reader_buf_col            (reader_buf_col),
    .reader_buf_cols           (reader_buf_cols),
    .reader_buf_row_log2       (reader_buf_row_log2),
    .reader_buf_data           (reader_buf_data)
  );

  // RAM reports: tile buffers with the beat queue last, then one array per group
  localparam int TILE_COPIES = 2 * LANES * SAMPLES_PER_BEAT;
  localparam int FFT_STAGES = $clog2(DOPPLER_FFT_SIZE) - 2;

  sfr_ecc_evt_t [TILE_COPIES:0]    tile_ecc;
  sfr_ecc_evt_t [XRING_BANKS-1:0]  xbuf_ecc;
  sfr_ecc_evt_t [LANES-1:0]        accum_ecc;
  sfr_ecc_evt_t [LANES-1:0]        window_ecc;
  sfr_ecc_evt_t [LANES:0]          ring_ecc;
  sfr_ecc_evt_t [FFT_STAGES-1:0]   fft_ecc;

  sfr_doppler_tilebuf #(
    .TILE_SIZE(TILE_SIZE)
  ) u_tilebuf (
    .clk              (clk),
    .rst_n            (rst_n),
    .wr_valid         (reader_buf_valid),
    .wr_buffer        (reader_buf_buffer),
    .wr_chirp         (reader_buf_chirp),
    .wr_col           (reader_buf_col),
    .wr_cols          (reader_buf_cols),
    .wr_row_log2      (reader_buf_row_log2),
    .wr_data          (reader_buf_data),
    .rd_valid         (feed_buf_valid),
    .rd_buffer        (feed_buf_buffer),
    .rd_beat          (feed_buf_beat),
    .rd_col           (feed_buf_col),
    .rd_row_log2      (feed_buf_row_log2),
    .rd_data          (feed_buf_data),
    .ctrl_tilebuf_ecc (ctrl_doppler_ecc),
    .tilebuf_ctrl_ecc (tile_ecc[TILE_COPIES-1:0])
  );

  sfr_doppler_feed #(
    .NUM_HEADS        (NUM_HEADS),
    .DOPPLER_FFT_SIZE (DOPPLER_FFT_SIZE),
    .XRING_DEPTH      (XRING_DEPTH),
    .PRING_DEPTH      (PRING_DEPTH),
    .SRING_DEPTH      (SRING_DEPTH)
  ) u_feed (
    .clk                  (clk),
    .rst_n                (rst_n),
    .ctrl_tbl_wr_valid    (ctrl_tbl_wr_valid),
    .ctrl_tbl_wr          (ctrl_tbl_wr),
    .ctx_valid            (ctx_valid_q),
    .ctx_read_done        (ctx_read_done_q),
    .ctx_feed_done        (ctx_feed_done_q),
    .ctx_abandon          (ctx_abandon_q),
    .ctx_tile             (ctx_tile_q),
    .feed_done_valid      (feed_done_valid),
    .feed_done_ctx        (feed_done_ctx),
    .feed_done_skip       (feed_done_skip),
    .feed_buf_valid       (feed_buf_valid),
    .feed_buf_buffer      (feed_buf_buffer),
    .feed_buf_beat        (feed_buf_beat),
    .feed_buf_col         (feed_buf_col),
    .feed_buf_row_log2    (feed_buf_row_log2),
    .feed_buf_data        (feed_buf_data),
    .feed_bin_valid       (feed_bin_valid),
    .feed_bin             (feed_bin),
    .xring_release_valid  (xring_release_valid),
    .xring_release        (xring_release),
    .pring_release_valid  (pring_release_valid),
    .pring_release        (pring_release),
    .sring_release_valid  (sring_release_valid),
    .sring_release        (sring_release),
    .bin_release_valid    (bin_release_valid),
    .fft_out_valid        (fft_out_valid),
    .fft_out_first        (fft_out_first),
    .fft_out_last         (fft_out_last),
    .fft_out_data         (fft_out_data),
    .fft_out_sat          (fft_out_sat),
    .ctrl_feed_ecc        (ctrl_doppler_ecc),
    .feed_ctrl_window_ecc (window_ecc),
    .feed_ctrl_fft_ecc    (fft_ecc)
  );

  sfr_doppler_colout #(
    .DOPPLER_FFT_SIZE (DOPPLER_FFT_SIZE),
    .XRING_ADDR_W     (XRING_ADDR_W),
    .PRING_ADDR_W     (PRING_ADDR_W)
  ) u_colout (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .fft_out_valid          (fft_out_valid),
    .fft_out_first          (fft_out_first),
    .fft_out_last           (fft_out_last),
    .fft_out_data           (fft_out_data),
    .fft_out_sat            (fft_out_sat),
    .bin_table              (bin_table_q),
    .ctx_abandon            (ctx_abandon_q),
    .ctx_tile               (ctx_tile_q),
    .colout_xbuf_valid      (colout_xbuf_valid),
    .colout_xbuf_base       (colout_xbuf_base),
    .colout_xbuf_rx         (colout_xbuf_rx),
    .colout_xbuf_rx_bank    (colout_xbuf_rx_bank),
    .colout_xbuf_beat       (colout_xbuf_beat),
    .colout_xbuf_chirp_log2 (colout_xbuf_chirp_log2),
    .colout_xbuf_data       (colout_xbuf_data),
    .colout_pring_valid     (colout_pring_valid),
    .colout_pring_addr      (colout_pring_addr),
    .colout_pring_data      (colout_pring_data),
    .colout_bin_done        (colout_bin_done),
    .colout_sat_valid       (doppler_sat_valid),
    .colout_sat             (doppler_sat),
    .ctrl_colout_ecc        (ctrl_doppler_ecc),
    .colout_ctrl_ecc        (accum_ecc)
  );

  sfr_doppler_xbuf #(
    .DEPTH(XRING_DEPTH)
  ) u_xbuf (
    .clk           (clk),
    .rst_n         (rst_n),
    .wr_valid      (colout_xbuf_valid),
    .wr_base       (colout_xbuf_base),
    .wr_rx         (colout_xbuf_rx),
    .wr_rx_bank    (colout_xbuf_rx_bank),
    .wr_beat       (colout_xbuf_beat),
    .wr_chirp_log2 (colout_xbuf_chirp_log2),
    .wr_data       (colout_xbuf_data),
    .rd_valid      (xbuf_rd_valid),
    .rd_bank       (xbuf_rd_bank),
    .rd_addr       (xbuf_rd_addr),
    .rd_data       (xbuf_rd_data),
    .ctrl_xbuf_ecc (ctrl_doppler_ecc),
    .xbuf_ctrl_ecc (xbuf_ecc)
  );

  sfr_doppler_search #(
    .PRING_DEPTH (PRING_DEPTH),
    .SRING_DEPTH (SRING_DEPTH)
  ) u_search (
    .clk                  (clk),
    .rst_n                (rst_n),
    .colout_pring_valid   (colout_pring_valid),
    .colout_pring_addr    (colout_pring_addr),
    .colout_pring_data    (colout_pring_data),
    .colout_bin_done      (colout_bin_done),
    .bin_table            (bin_table_q),
    .ctx_abandon          (ctx_abandon_q),
    .ctx_tile             (ctx_tile_q),
    .pring_release_valid  (pring_release_valid),
    .pring_release        (pring_release),
    .search_bin_done      (search_bin_done),
    .sring_rd_valid       (sring_rd_valid),
    .sring_rd_addr        (sring_rd_addr),
    .sring_rd_data        (sring_rd_data),
    .doppler_detect_valid (doppler_detect_valid),
    .doppler_detect_ready (doppler_detect_ready),
    .doppler_detect_nci   (doppler_detect_nci),
    .nci_done_valid       (nci_done_valid),
    .nci_done_ctx         (nci_done_ctx),
    .ctrl_search_ecc      (ctrl_doppler_ecc),
    .search_ctrl_ecc      (ring_ecc)
  );

  sfr_doppler_vcgen #(
    .XRING_DEPTH (XRING_DEPTH),
    .SRING_DEPTH (SRING_DEPTH),
    .WFIFO_DEPTH (WFIFO_DEPTH)
  ) u_vcgen (
    .clk                 (clk),
    .rst_n               (rst_n),
    .search_bin_done     (search_bin_done),
    .bin_table           (bin_table_q),
    .ctx_abandon         (ctx_abandon_q),
    .ctx_tile            (ctx_tile_q),
    .sring_rd_valid      (sring_rd_valid),
    .sring_rd_addr       (sring_rd_addr),
    .sring_rd_data       (sring_rd_data),
    .xbuf_rd_valid       (xbuf_rd_valid),
    .xbuf_rd_bank        (xbuf_rd_bank),
    .xbuf_rd_addr        (xbuf_rd_addr),
    .xbuf_rd_data        (xbuf_rd_data),
    .vcgen_beat_valid    (vcgen_beat_valid),
    .vcgen_beat          (vcgen_beat),
    .wfifo_count         (wfifo_count),
    .xring_release_valid (xring_release_valid),
    .xring_release       (xring_release),
    .sring_release_valid (sring_release_valid),
    .sring_release       (sring_release),
    .bin_release_valid   (bin_release_valid),
    .vc_done_valid       (vc_done_valid),
    .vc_done_ctx         (vc_done_ctx)
  );

  sfr_doppler_writer #(
    .WFIFO_DEPTH(WFIFO_DEPTH)
  ) u_writer (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .ctx_valid                  (ctx_valid_q),
    .ctx_setup                  (ctx_setup_q),
    .ctx_alloc                  (ctx_alloc),
    .ctx_write_done             (ctx_write_done_q),
    .ctx_abandon                (ctx_abandon_q),
    .ctx_tile                   (ctx_tile_q),
    .write_done_valid           (write_done_valid),
    .write_done_ctx             (write_done_ctx),
    .write_err_valid            (write_err_valid),
    .write_err_ctx              (write_err_ctx),
    .write_idle                 (write_idle),
    .vcgen_beat_valid           (vcgen_beat_valid),
    .vcgen_beat                 (vcgen_beat),
    .wfifo_count                (wfifo_count),
    .writer_req_valid           (writer_req_valid),
    .writer_req_ready           (writer_req_ready),
    .writer_req                 (writer_req),
    .doppler_fabric_wdat_valid  (doppler_fabric_wdat_valid),
    .doppler_fabric_wdat_ready  (doppler_fabric_wdat_ready),
    .doppler_fabric_wdat        (doppler_fabric_wdat),
    .fabric_doppler_bresp_valid (fabric_doppler_bresp_valid),
    .fabric_doppler_bresp       (fabric_doppler_bresp),
    .fence_valid                (fence_valid),
    .fence_ctx                  (fence_ctx),
    .ctrl_writer_ecc            (ctrl_doppler_ecc),
    .writer_ctrl_ecc            (tile_ecc[TILE_COPIES])
  );

  // Merge the RAM reports, one port per group
  sfr_ram_ecc_merge #(
    .NUM_INPUTS(TILE_COPIES + 1)
  ) u_tile_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (tile_ecc),
    .merge_ctrl_event (doppler_ctrl_ecc[0])
  );

  sfr_ram_ecc_merge #(
    .NUM_INPUTS(XRING_BANKS)
  ) u_xbuf_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (xbuf_ecc),
    .merge_ctrl_event (doppler_ctrl_ecc[1])
  );

  sfr_ram_ecc_merge #(
    .NUM_INPUTS(LANES)
  ) u_accum_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (accum_ecc),
    .merge_ctrl_event (doppler_ctrl_ecc[2])
  );

  sfr_ram_ecc_merge #(
    .NUM_INPUTS(LANES)
  ) u_window_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (window_ecc),
    .merge_ctrl_event (doppler_ctrl_ecc[3])
  );

  sfr_ram_ecc_merge #(
    .NUM_INPUTS(LANES + 1)
  ) u_ring_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (ring_ecc),
    .merge_ctrl_event (doppler_ctrl_ecc[4])
  );

  sfr_ram_ecc_merge #(
    .NUM_INPUTS(FFT_STAGES)
  ) u_fft_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (fft_ecc),
    .merge_ctrl_event (doppler_ctrl_fft_ecc)
  );

endmodule
