// Ingest internal types

package sfr_ingest_pkg;
  import sfr_pkg::*;

  localparam int INGEST_BUF_BEATS = INGEST_BUF_SAMPLES / LANES;
  localparam int INGEST_PTR_W = $clog2(INGEST_BUF_BEATS) + 1;
  localparam int INGEST_META_DEPTH = INGEST_BUF_BEATS / 16;
  localparam int MAGNITUDE_W = SAMPLE_W + 1;

  // Interference spans
  localparam int SAMPLE_IDX_W = 10;
  localparam int GUARD_W = 8;
  localparam int TAPER_LOG2_W = 3;
  localparam int TAPER_LOG2_MAX = 6;
  localparam int TAPER_ADDR_W = 6;
  localparam int TAPER_W = 17;
  localparam int INTF_WIDE_W = 14;

  // Stream markers in TUSER
  typedef struct packed {
    logic                       link;
    logic                       frame_end;
    logic                       chirp_start;
    logic                       frame_start;
  } sfr_ingest_tuser_t;

  // Interference settings of the open frame
  typedef struct packed {
    logic                       enable;
    logic [15:0]                threshold;
    logic [GUARD_W-1:0]         guard;
    logic [7:0]                 wide;
  } sfr_ingest_intf_cfg_t;

  // Flagged samples of one channel-chirp and the carry from the previous chirp
  typedef struct packed {
    logic                    any;
    logic [SAMPLE_IDX_W-1:0] first;
    logic [SAMPLE_IDX_W-1:0] last;
    logic [GUARD_W-1:0]      carry;
  } sfr_ingest_span_t;

  // Complete channel-chirp in the metadata FIFO
  typedef struct packed {
    sfr_tag_t               tag;
    logic [CHIRP_W-1:0]     chirp;
    logic [RX_W-1:0]        rx;
    logic [3:0]             range_log2;
    sfr_cplx16_t            dc;
    sfr_ingest_span_t       span;
  } sfr_ingest_cc_t;

  // Range job as queued in an egress pipe
  typedef struct packed {
    sfr_range_hdr_t           hdr;
    sfr_cplx16_t              dc;
    sfr_ingest_span_t         span;
    logic [GUARD_W-1:0]       guard;
    logic [TAPER_LOG2_W-1:0]  taper_log2;
    logic                     bank;
    logic [7:0]               last_beat;
  } sfr_ingest_job_t;

endpackage
