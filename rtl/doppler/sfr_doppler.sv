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
  input  logic            [NUM_HEADS-1:0]                      fabric_doppler_rd_room,
  input  logic            [NUM_HEADS-1:0]                      fabric_doppler_wr_room,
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

  // Context table
  logic [CTX_NUM-1:0]           ctx_alloc;
  logic [CTX_NUM-1:0]           ctx_valid;
  logic [STAGE_NUM-1:0][CTX_NUM-1:0] ctx_done;
  logic [CTX_NUM-1:0]           ctx_setup;
  logic [CTX_NUM-1:0]           ctx_read_done;
  logic [CTX_NUM-1:0]           ctx_feed_done;
  logic [CTX_NUM-1:0]           ctx_vc_done;
  logic [CTX_NUM-1:0]           ctx_write_done;
  logic [CTX_NUM-1:0]           ctx_abandon;
  sfr_tag_t [CTX_NUM-1:0]       ctx_tag;
  sfr_dop_tile_t [CTX_NUM-1:0]  ctx_tile;
  logic [CTX_NUM-1:0]           write_idle;
  logic [STAGE_NUM-1:0]         stage_done_valid;
  logic [STAGE_NUM-1:0][CTX_W-1:0] stage_done_ctx;
  logic                         accept;
  logic [CTX_W-1:0]             accept_ctx;
  logic                         accept_buffer;
  logic                         setup_done_valid;
  logic [CTX_W-1:0]             setup_done_ctx;
  sfr_dop_tile_t                setup_done_tile;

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

  // Fence queues
  logic                         writer_fence_issue_valid;
  logic [HEAD_W-1:0]            writer_fence_issue_head;
  logic                         writer_fence_push_valid;
  sfr_doppler_job_t             writer_fence_push;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0] fence_ctx_busy;
  logic [NUM_HEADS-1:0]         fence_ctx_failed;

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
  logic [NUM_HEADS_MAX-1:0]     rd_room_all;
  logic [NUM_HEADS_MAX-1:0]     wr_room_all;
  logic                         reader_offer;
  logic                         writer_offer;
  logic                         reader_req_offered;
  logic                         writer_req_offered;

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

  // Stage reports of the tiles
  always_comb begin
    stage_done_valid              = '0;
    stage_done_ctx                = '0;
    stage_done_valid[STAGE_SETUP] = setup_done_valid;
    stage_done_ctx[STAGE_SETUP]   = setup_done_ctx;
    stage_done_valid[STAGE_READ]  = reader_done_valid;
    stage_done_ctx[STAGE_READ]    = reader_done_ctx;
    stage_done_valid[STAGE_FEED]  = feed_done_valid;
    stage_done_ctx[STAGE_FEED]    = feed_done_ctx;
    stage_done_valid[STAGE_NCI]   = nci_done_valid;
    stage_done_ctx[STAGE_NCI]     = nci_done_ctx;
    stage_done_valid[STAGE_VC]    = vc_done_valid;
    stage_done_ctx[STAGE_VC]      = vc_done_ctx;
    stage_done_valid[STAGE_WRITE] = write_done_valid;
    stage_done_ctx[STAGE_WRITE]   = write_done_ctx;
  end

  // Context table and acceptance
  sfr_doppler_ctx #(
    .NUM_HEADS(NUM_HEADS)
  ) u_ctx (
    .clk                 (clk),
    .rst_n               (rst_n),
    .sched_slot_epoch    (sched_slot_epoch),
    .sched_head_purge    (sched_head_purge),
    .sched_doppler_valid (sched_doppler_valid),
    .sched_doppler_tag   (sched_doppler_job.tag),
    .doppler_sched_ready (doppler_sched_ready),
    .doppler_sched_busy  (doppler_sched_busy),
    .accept              (accept),
    .accept_ctx          (accept_ctx),
    .accept_buffer       (accept_buffer),
    .setup_done_tile     (setup_done_tile),
    .stage_done_valid    (stage_done_valid),
    .stage_done_ctx      (stage_done_ctx),
    .feed_done_skip      (feed_done_skip),
    .reader_err_valid    (reader_err_valid),
    .reader_err_ctx      (reader_err_ctx),
    .write_idle          (write_idle),
    .fence_ctx_busy      (fence_ctx_busy),
    .fence_ctx_failed    (fence_ctx_failed),
    .ctx_alloc           (ctx_alloc),
    .ctx_valid           (ctx_valid),
    .ctx_done            (ctx_done),
    .ctx_abandon         (ctx_abandon),
    .ctx_tag             (ctx_tag),
    .ctx_tile            (ctx_tile)
  );

  assign ctx_setup      = ctx_done[STAGE_SETUP];
  assign ctx_read_done  = ctx_done[STAGE_READ];
  assign ctx_feed_done  = ctx_done[STAGE_FEED];
  assign ctx_vc_done    = ctx_done[STAGE_VC];
  assign ctx_write_done = ctx_done[STAGE_WRITE];

  // Only the context table itself waits for the NCI stage
  logic unused_ok;
  assign unused_ok = ^ctx_done[STAGE_NCI];

  // Write responses and fences per head
  sfr_doppler_fence #(
    .NUM_HEADS(NUM_HEADS)
  ) u_fence (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .sched_slot_epoch           (sched_slot_epoch),
    .sched_head_purge           (sched_head_purge),
    .writer_fence_issue_valid   (writer_fence_issue_valid),
    .writer_fence_issue_head    (writer_fence_issue_head),
    .writer_fence_push_valid    (writer_fence_push_valid),
    .writer_fence_push          (writer_fence_push),
    .fabric_doppler_bresp_valid (fabric_doppler_bresp_valid),
    .fabric_doppler_bresp       (fabric_doppler_bresp),
    .doppler_sched_fence_valid  (doppler_sched_fence_valid),
    .doppler_sched_fence        (doppler_sched_fence),
    .fence_ctx_busy             (fence_ctx_busy),
    .fence_ctx_failed           (fence_ctx_failed)
  );

  // Tile settings from the slot snapshot
  sfr_doppler_setup #(
    .NUM_HEADS (NUM_HEADS),
    .TILE_SIZE (TILE_SIZE)
  ) u_setup (
    .clk               (clk),
    .rst_n             (rst_n),
    .sched_snap        (sched_snap),
    .sched_doppler_job (sched_doppler_job),
    .accept            (accept),
    .accept_ctx        (accept_ctx),
    .accept_buffer     (accept_buffer),
    .setup_done_valid  (setup_done_valid),
    .setup_done_ctx    (setup_done_ctx),
    .setup_done_tile   (setup_done_tile)
  );

  // Hold time of every tile, reported in acceptance order
  sfr_doppler_hold u_hold (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .ctx_alloc                (ctx_alloc),
    .ctx_valid                (ctx_valid),
    .ctx_feed_done            (ctx_feed_done),
    .ctx_vc_done              (ctx_vc_done),
    .ctx_tag                  (ctx_tag),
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

  // Offer a request only while its head has room in its pool, so no head at its cap holds the
  // port. The fabric keeps the room of an offered request, so a locked offer never loses it.
  assign rd_room_all  = NUM_HEADS_MAX'(fabric_doppler_rd_room);
  assign wr_room_all  = NUM_HEADS_MAX'(fabric_doppler_wr_room);
  assign reader_offer = reader_req_valid && (rd_room_all[reader_req.tag.head] || (lock_q && !grant_q));
  assign writer_offer = writer_req_valid && (wr_room_all[writer_req.tag.head] || (lock_q && grant_q));

  // Share the request port, holding a grant until its request is taken
  assign grant_write = lock_q ? grant_q
                     : (writer_offer && (!reader_offer || !last_write_q));

  assign doppler_fabric_req_valid = grant_write ? writer_offer : reader_offer;
  assign doppler_fabric_req_write = grant_write;
  assign doppler_fabric_req       = grant_write ? writer_req : reader_req;
  assign reader_req_offered       = reader_offer && !grant_write;
  assign writer_req_offered       = writer_offer && grant_write;
  assign reader_req_ready         = doppler_fabric_req_ready && reader_req_offered;
  assign writer_req_ready         = doppler_fabric_req_ready && writer_req_offered;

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

  sfr_doppler_reader #(
    .NUM_HEADS(NUM_HEADS)
  ) u_reader (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ctx_valid                 (ctx_valid),
    .ctx_setup                 (ctx_setup),
    .ctx_read_done             (ctx_read_done),
    .ctx_abandon               (ctx_abandon),
    .ctx_tile                  (ctx_tile),
    .reader_done_valid         (reader_done_valid),
    .reader_done_ctx           (reader_done_ctx),
    .reader_err_valid          (reader_err_valid),
    .reader_err_ctx            (reader_err_ctx),
    .reader_req_valid          (reader_req_valid),
    .reader_req_offered        (reader_req_offered),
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
    .ctx_valid            (ctx_valid),
    .ctx_read_done        (ctx_read_done),
    .reader_done_valid    (reader_done_valid),
    .reader_done_ctx      (reader_done_ctx),
    .ctx_feed_done        (ctx_feed_done),
    .ctx_abandon          (ctx_abandon),
    .ctx_tile             (ctx_tile),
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
    .ctx_abandon            (ctx_abandon),
    .ctx_tile               (ctx_tile),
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
    .ctx_abandon          (ctx_abandon),
    .ctx_tile             (ctx_tile),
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
    .ctx_abandon         (ctx_abandon),
    .ctx_tile            (ctx_tile),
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
    .ctx_valid                  (ctx_valid),
    .ctx_setup                  (ctx_setup),
    .ctx_alloc                  (ctx_alloc),
    .ctx_write_done             (ctx_write_done),
    .ctx_abandon                (ctx_abandon),
    .ctx_tile                   (ctx_tile),
    .write_done_valid           (write_done_valid),
    .write_done_ctx             (write_done_ctx),
    .write_idle                 (write_idle),
    .vcgen_beat_valid           (vcgen_beat_valid),
    .vcgen_beat                 (vcgen_beat),
    .wfifo_count                (wfifo_count),
    .writer_req_valid           (writer_req_valid),
    .writer_req_offered         (writer_req_offered),
    .writer_req_ready           (writer_req_ready),
    .writer_req                 (writer_req),
    .doppler_fabric_wdat_valid  (doppler_fabric_wdat_valid),
    .doppler_fabric_wdat_ready  (doppler_fabric_wdat_ready),
    .doppler_fabric_wdat        (doppler_fabric_wdat),
    .writer_fence_issue_valid   (writer_fence_issue_valid),
    .writer_fence_issue_head    (writer_fence_issue_head),
    .writer_fence_push_valid    (writer_fence_push_valid),
    .writer_fence_push          (writer_fence_push),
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
