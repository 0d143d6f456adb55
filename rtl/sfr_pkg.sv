// Silverfish-RSP shared definitions

package sfr_pkg;

  // Full-build limits (the top's parameters may shrink array depths, never field widths)
  localparam int NUM_HEADS_MAX = 4;
  localparam int RANGE_FFT_MAX = 1024;
  localparam int DOPPLER_FFT_MAX = 512;
  localparam int RX_MAX = 16;
  localparam int TX_MAX = 12;
  localparam int TILE_SAMPLES = 16384;
  localparam int POINTS_MAX = 4096;
  localparam int AZ_FFT_MAX = 64;
  localparam int EL_FFT_MAX = 16;
  localparam int BANDS_MAX = 16;

  localparam int HEAD_W = 2;
  localparam int NUM_SLOTS = 2;
  localparam int EPOCH_W = 4;
  localparam int FRAME_W = 16;
  localparam int RANGE_BIN_W = 10;
  localparam int CHIRP_W = 9;
  localparam int RX_W = 4;
  localparam int TX_W = 4;
  localparam int BAND_W = 4;
  localparam int DPRIME_W = 8;
  localparam int DOPPLER_W = 9;
  localparam int TILE_IDX_W = 9;
  localparam int VC_MAX = RX_MAX * TX_MAX;
  localparam int VC_W = 8;
  localparam int POINT_CNT_W = 13;
  localparam int POWER_W = 32;
  localparam int SNR_W = 8;
  localparam int AZ_POS_W = 12;
  localparam int EL_POS_W = 10;
  localparam int FRAC_W = 6;

  // Sample and datapath widths
  localparam int SAMPLE_W = 16;
  localparam int LANES = 4;
  localparam int FFT_DATA_W = 20;
  localparam int FFT_GUARD_W = 4;
  localparam int TWIDDLE_W = 18;
  localparam int TWIDDLE_FRAC_W = 16;
  localparam int WINDOW_W = 16;
  localparam int CALIB_W = 16;

  // AXI master
  localparam int AXI_ADDR_W = 40;
  localparam int AXI_DATA_W = 256;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_OUTSTANDING = 32;
  localparam int BURST_BEATS_MAX = 16;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int SAMPLES_PER_BEAT = AXI_DATA_W / 32;

  // Memory clients, also the upper AXI ID bits
  typedef enum logic [1:0] {
    CLIENT_CUBE    = 2'd0,
    CLIENT_DOPPLER = 2'd1,
    CLIENT_ANGLE   = 2'd2,
    CLIENT_OUTPUT  = 2'd3
  } sfr_client_e;

  localparam int NUM_CLIENTS = 4;

  // APB
  localparam int APB_ADDR_W = 15;
  localparam int APB_DATA_W = 32;

  // Internal storage sizes
  localparam int INGEST_BUF_SAMPLES = 4096;
  localparam int LINE_CELLS = 8192;
  localparam int CELL_QUEUE_DEPTH = 512;
  localparam int RECORD_STAGE_DEPTH = 32;

  // Frame slot states
  typedef enum logic [2:0] {
    SLOT_FREE         = 3'd0,
    SLOT_FILLING      = 3'd1,
    SLOT_WRITTEN      = 3'd2,
    SLOT_TRANSFORMING = 3'd3,
    SLOT_GATHERING    = 3'd4,
    SLOT_ABORTING     = 3'd5
  } sfr_slot_state_e;

  // Head error-domain states
  typedef enum logic [1:0] {
    HEAD_IDLE     = 2'd0,
    HEAD_RUN      = 2'd1,
    HEAD_DRAINING = 2'd2,
    HEAD_HALTED   = 2'd3
  } sfr_head_state_e;

  // Frame drop causes, also the bit order of the drop counters
  typedef enum logic [2:0] {
    DROP_MARKER   = 3'd0,
    DROP_LENGTH   = 3'd1,
    DROP_COUNT    = 3'd2,
    DROP_LINK     = 3'd3,
    DROP_TIMEOUT  = 3'd4,
    DROP_OVERFLOW = 3'd5,
    DROP_NO_SLOT  = 3'd6
  } sfr_drop_cause_e;

  localparam int NUM_DROP_CAUSES = 7;

  // CFAR dimension selection
  typedef enum logic [1:0] {
    CFAR_BOTH    = 2'd0,
    CFAR_RANGE   = 2'd1,
    CFAR_DOPPLER = 2'd2
  } sfr_cfar_dims_e;

  // Tables with two banks per head
  typedef enum logic [1:0] {
    TBL_RANGE_WIN   = 2'd0,
    TBL_DOPPLER_WIN = 2'd1,
    TBL_CALIB       = 2'd2,
    TBL_GEOMETRY    = 2'd3
  } sfr_table_e;

  localparam int TBL_ADDR_W = 10;

  // Record types
  typedef enum logic [1:0] {
    REC_EMPTY   = 2'd0,
    REC_POINT   = 2'd1,
    REC_SUMMARY = 2'd2
  } sfr_rec_type_e;

  // Complex sample, real part in the low half as on the sensor stream
  typedef struct packed {
    logic signed [SAMPLE_W-1:0] im;
    logic signed [SAMPLE_W-1:0] re;
  } sfr_cplx16_t;

  typedef struct packed {
    logic signed [FFT_DATA_W-1:0] im;
    logic signed [FFT_DATA_W-1:0] re;
  } sfr_cplx_fft_t;

  // Functional settings of one head, committed as a set and snapshotted per frame slot
  typedef struct packed {
    // Frame geometry
    logic [3:0]                  range_log2;
    logic [3:0]                  chirp_log2;
    logic [4:0]                  num_rx;
    logic [3:0]                  num_tx;
    logic [2:0]                  band_log2;
    logic [TX_MAX-1:0][BAND_W-1:0] tx_band;

    // Ingest
    logic                        dc_enable;
    logic [15:0]                 stall_timeout;
    logic                        intf_enable;
    logic [15:0]                 intf_threshold;
    logic [3:0]                  intf_taper_log2;
    logic [7:0]                  intf_guard;
    logic [7:0]                  intf_wide;

    // FFT scaling, one shift bit per stage
    logic [9:0]                  range_scale;
    logic [8:0]                  doppler_scale;
    logic [5:0]                  az_scale;
    logic [3:0]                  el_scale;
    logic [3:0]                  nci_shift;

    // Detection
    sfr_cfar_dims_e              cfar_dims;
    logic                        range_os;
    logic                        doppler_os;
    logic [2:0]                  range_guard;
    logic [2:0]                  range_train_log2;
    logic [2:0]                  doppler_guard;
    logic [2:0]                  doppler_train_log2;
    logic [15:0]                 range_alpha;
    logic [15:0]                 doppler_alpha;
    logic [5:0]                  range_rank;
    logic [5:0]                  doppler_rank;

    // Angle
    logic [2:0]                  az_log2;
    logic [2:0]                  el_log2;

    // Output and supervision
    logic [POINT_CNT_W-1:0]      point_limit;
    logic [31:0]                 deadline;

    // Memory placement
    logic [NUM_SLOTS-1:0][AXI_ADDR_W-1:0] cube_base;

    // Table banks in use
    logic                        bank_range_win;
    logic                        bank_doppler_win;
    logic                        bank_calib;
    logic                        bank_geometry;
  } sfr_cfg_t;

  // Response limit and per-head caps of the memory fabric
  localparam int RESP_LIMIT_W = 20;
  localparam int RESP_LIMIT_RESET = 4096;
  localparam int HEAD_READ_CAP = 16;
  localparam int HEAD_SHARED_CAP = 4;
  localparam int HEAD_CUBE_CAP = 6;

  // Supervisor settings
  typedef struct packed {
    logic [NUM_HEADS_MAX-1:0]                  head_enable;
    logic [NUM_HEADS_MAX-1:0][7:0]             weight_range;
    logic [NUM_HEADS_MAX-1:0][7:0]             weight_doppler;
    logic [NUM_HEADS_MAX-1:0][7:0]             weight_angle;
    logic [NUM_HEADS_MAX-1:0][AXI_ADDR_W-1:0]  window_base;
    logic [NUM_HEADS_MAX-1:0][AXI_ADDR_W-1:0]  window_size;
    logic [NUM_HEADS_MAX-1:0][15:0]            stream_bucket_rate;
    logic [NUM_HEADS_MAX-1:0][23:0]            stream_bucket_depth;
    logic [NUM_HEADS_MAX-1:0][15:0]            job_bucket_rate;
    logic [NUM_HEADS_MAX-1:0][23:0]            job_bucket_depth;
    logic [NUM_HEADS_MAX-1:0]                  stream_bucket_enable;
    logic [NUM_HEADS_MAX-1:0]                  job_bucket_enable;

    // Response limit of the fabric
    logic [RESP_LIMIT_W-1:0]                   resp_limit;
  } sfr_sup_cfg_t;

  // Point ring of one head
  typedef struct packed {
    logic [AXI_ADDR_W-1:0] base;
    logic [4:0]            size_log2;
    logic [31:0]           rd_ptr;
  } sfr_ring_cfg_t;

  // Job tag carried by every piece of frame work
  typedef struct packed {
    logic [HEAD_W-1:0]  head;
    logic               slot;
    logic [EPOCH_W-1:0] epoch;
  } sfr_tag_t;

  // Range job dispatch, one channel-chirp
  typedef struct packed {
    sfr_tag_t            tag;
    logic                pipe;
  } sfr_range_dispatch_t;

  // Range job header, travels with every beat
  typedef struct packed {
    sfr_tag_t            tag;
    logic [CHIRP_W-1:0]  chirp;
    logic [RX_W-1:0]     rx;
    logic [3:0]          range_log2;
    logic [9:0]          scale;
  } sfr_range_hdr_t;

  // Ingest egress to a range pipeline
  typedef struct packed {
    sfr_range_hdr_t                  hdr;
    logic                            first;
    logic                            last;
    logic [LANES-1:0][WINDOW_W-1:0]  window;
    sfr_cplx16_t [LANES-1:0]         sample;
  } sfr_range_in_t;

  // Range pipeline output, bins in digit-reversed order (beat t lane k holds bin bitrev(4t+k))
  typedef struct packed {
    sfr_range_hdr_t                  hdr;
    logic                            first;
    logic                            last;
    logic [7:0]                      beat;
    sfr_cplx16_t [LANES-1:0]         sample;
  } sfr_range_out_t;

  // Doppler job, one tile
  typedef struct packed {
    sfr_tag_t               tag;
    logic [TILE_IDX_W-1:0]  tile;
  } sfr_doppler_job_t;

  // Hold time of a job, reported by its engine in the order the jobs were accepted
  localparam int HOLD_W = 16;

  typedef struct packed {
    sfr_tag_t               tag;
    logic [HOLD_W-1:0]      cycles;
  } sfr_doppler_hold_t;

  typedef struct packed {
    logic [HEAD_W-1:0]      head;
    logic                   slot;
    logic                   data;
    logic [HOLD_W-1:0]      cycles;
  } sfr_angle_hold_t;

  // Charge of a dispatch and its head, queued in the scheduler until the engine reports the job
  typedef struct packed {
    logic [HEAD_W-1:0]      head;
    logic [HOLD_W:0]        charge;
  } sfr_sched_charge_t;

  // NCI cell from the Doppler engine, one per cycle, rows in range order
  typedef struct packed {
    sfr_tag_t                tag;
    logic [RANGE_BIN_W-1:0]  range_bin;
    logic [DPRIME_W-1:0]     dprime;
    logic [BAND_W-1:0]       shift;
    logic [POWER_W-1:0]      power;
    logic                    row_last;
    logic                    frame_last;
  } sfr_nci_t;

  // Detected cell or end-of-frame marker in a head's cell queue
  typedef struct packed {
    sfr_tag_t                tag;
    logic                    frame_end;
    logic [RANGE_BIN_W-1:0]  range_bin;
    logic [DPRIME_W-1:0]     dprime;
    logic [BAND_W-1:0]       shift;
    logic [POWER_W-1:0]      power;
    logic [POWER_W-1:0]      noise;
    logic [POINT_CNT_W-1:0]  excess;
  } sfr_cell_t;

  // Point record as written to the ring (16 bytes)
  typedef struct packed {
    logic [127:105]          reserved;
    logic [SNR_W-1:0]        snr;
    logic [POWER_W-1:0]      power;
    logic [EL_POS_W-1:0]     el;
    logic [AZ_POS_W-1:0]     az;
    logic [DOPPLER_W-1:0]    doppler;
    logic [RANGE_BIN_W-1:0]  range_bin;
    logic [FRAME_W-1:0]      frame;
    logic [BAND_W-1:0]       shift;
    logic [HEAD_W-1:0]       head;
    sfr_rec_type_e           rec_type;
  } sfr_point_rec_t;

  // Frame summary record as written to the ring (16 bytes)
  typedef struct packed {
    logic [127:68]           reserved;
    logic [13:0]             intf_wide;
    logic                    flag_deadline;
    logic                    flag_ring_drop;
    logic                    flag_truncated;
    logic                    flag_saturated;
    logic [POINT_CNT_W-1:0]  points_dropped;
    logic [POINT_CNT_W-1:0]  points_written;
    logic [FRAME_W-1:0]      frame;
    logic [3:0]              reserved_low;
    logic [HEAD_W-1:0]       head;
    sfr_rec_type_e           rec_type;
  } sfr_summary_rec_t;

  // Angle engine to point output: a point record or a frame-end marker
  typedef struct packed {
    sfr_tag_t                tag;
    logic                    frame_end;
    logic [POINT_CNT_W-1:0]  excess;
    logic [127:0]            record;
  } sfr_rec_msg_t;

  // Memory fabric client side
  typedef struct packed {
    logic [AXI_ADDR_W-1:0]  addr;
    logic [3:0]             len;
    sfr_tag_t               tag;
  } sfr_mem_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0]  data;
    logic [AXI_STRB_W-1:0]  strb;
    logic                   last;
  } sfr_mem_wdat_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0]  data;
    logic                   last;
    logic                   err;
    logic [HEAD_W-1:0]      head;
  } sfr_mem_rdat_t;

  typedef struct packed {
    logic                   err;
    logic [HEAD_W-1:0]      head;
  } sfr_mem_bresp_t;

  // Table write from the register block
  typedef struct packed {
    logic [HEAD_W-1:0]      head;
    sfr_table_e             table_id;
    logic                   bank;
    logic [TBL_ADDR_W-1:0]  addr;
    logic [31:0]            data;
  } sfr_tbl_wr_t;

  // Saturation report of one job, one bit per FFT stage and one for the output rounding
  typedef struct packed {
    sfr_tag_t   tag;
    logic [10:0] stages;
  } sfr_sat_evt_t;

  // Per-head engine-time counters
  typedef struct packed {
    logic [31:0] range_time;
    logic [31:0] doppler_time;
    logic [31:0] doppler_backlog_time;
    logic [31:0] angle_time;
    logic [31:0] angle_backlog_time;
  } sfr_sched_stat_t;

  // Per-head events, one-cycle pulses into the register block
  typedef struct packed {
    logic                          frame_start;
    logic                          frame_end;
    logic [NUM_DROP_CAUSES-1:0]    drop;
    logic                          range_sat;
    logic                          doppler_sat;
    logic                          angle_sat;
    logic                          point_excess;
    logic                          ring_drop;
    logic                          summary_drop;
    logic                          frame_done;
    logic                          deadline_miss;
    logic                          bus_error;
    logic                          firewall;
    logic                          drain_done;
    logic                          drain_timeout;
    logic                          intf_wide;

    // Response limit of the fabric
    logic                          resp_late;
  } sfr_head_evt_t;

  // Derived frame geometry
  function automatic logic [3:0] sfr_clog2_rx(input logic [4:0] num_rx);
    if (num_rx <= 5'd1) return 4'd0;
    if (num_rx <= 5'd2) return 4'd1;
    if (num_rx <= 5'd4) return 4'd2;
    if (num_rx <= 5'd8) return 4'd3;
    return 4'd4;
  endfunction

  // Return log2 of the tile height R_t, capped at the range size. The
  // configuration check refuses settings whose tile cannot hold one range bin.
  /* verilator lint_off UNUSEDSIGNAL */
  // Callers pass the whole settings set; only the geometry fields are read
  function automatic logic [3:0] sfr_tile_log2(input sfr_cfg_t cfg, input int tile_size_log2);
    logic signed [6:0] limit;
    limit = 7'(tile_size_log2) - 7'(cfg.chirp_log2) - 7'(sfr_clog2_rx(cfg.num_rx));
    if (limit < 7'sd0) return '0;
    if (limit > 7'(cfg.range_log2)) return cfg.range_log2;
    return limit[3:0];
  endfunction

  // Return log2 of the unambiguous Doppler size D'
  function automatic logic [3:0] sfr_dprime_log2(input sfr_cfg_t cfg);
    return cfg.chirp_log2 - 4'(cfg.band_log2);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SECDED reports and injection
  localparam int ECC_RAM_W = 6;
  localparam int ECC_ADDR_W = 16;

  localparam int ECC_RAM_INGEST_BUFFER = 0;
  localparam int ECC_RAM_INGEST_WINDOW = 1;
  localparam int ECC_RAM_CUBE_CHIRP = 2;
  localparam int ECC_RAM_CUBE_QUEUE = 3;
  localparam int ECC_RAM_DOPPLER_TILE = 4;
  localparam int ECC_RAM_DOPPLER_XBUF = 5;
  localparam int ECC_RAM_DOPPLER_ACCUM = 6;
  localparam int ECC_RAM_DOPPLER_WINDOW = 7;
  localparam int ECC_RAM_DOPPLER_RING = 8;
  localparam int ECC_RAM_DETECT_LINE = 9;
  localparam int ECC_RAM_DETECT_SUM = 10;
  localparam int ECC_RAM_DETECT_QUEUE = 11;
  localparam int ECC_RAM_ANGLE_GATHER = 12;
  localparam int ECC_RAM_ANGLE_TABLE = 13;
  localparam int ECC_RAM_ANGLE_GRID = 14;
  localparam int ECC_RAM_OUTPUT_STAGE = 15;
  localparam int ECC_RAM_OUTPUT_BEAT = 16;
  localparam int ECC_RAM_FFT_DELAY = 17;

  // Report stages from a RAM's flags to its unit's port, and inputs per stage
  localparam int ECC_COPY_W = 8;
  localparam int ECC_MERGE_STAGES = 3;
  localparam int ECC_MERGE_FAN_IN = 8;

  // Counts of the copies that failed, and the lowest failing copy's word
  typedef struct packed {
    logic [ECC_COPY_W-1:0]    corrected;
    logic [ECC_COPY_W-1:0]    uncorrected;
    logic [NUM_HEADS_MAX-1:0] fatal_head;
    logic                     fatal_shared;
    logic                     first_uncorrected;
    logic                     shared;
    logic [HEAD_W-1:0]        head;
    logic [ECC_RAM_W-1:0]     ram;
    logic [ECC_ADDR_W-1:0]    addr;
  } sfr_ecc_evt_t;

  // One request per write of ECC_INJECT. One with no flip bit disarms every copy.
  typedef struct packed {
    logic                 request;
    logic                 flip_one;
    logic                 flip_two;
    logic                 read_side;
    logic                 data_pair;
    logic [HEAD_W-1:0]    head;
    logic [ECC_RAM_W-1:0] ram;
  } sfr_ecc_ctl_t;

  // Flip of one RAM access, from a tap to its wrapper
  typedef struct packed {
    logic write_one;
    logic write_two;
    logic read_one;
    logic read_two;
    logic data_pair;
  } sfr_ecc_flip_t;

endpackage
