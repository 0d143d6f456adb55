// Ingest internal types

package sfr_ingest_pkg;
  import sfr_pkg::*;

  localparam int INGEST_BUF_BEATS = INGEST_BUF_SAMPLES / LANES;
  localparam int INGEST_PTR_W     = $clog2(INGEST_BUF_BEATS) + 1;
  localparam int INGEST_META_DEPTH = INGEST_BUF_BEATS / 16;
  localparam int MAGNITUDE_W      = SAMPLE_W + 1;

  // Complete channel-chirp in the metadata FIFO
  typedef struct packed {
    sfr_tag_t               tag;
    logic [CHIRP_W-1:0]     chirp;
    logic [RX_W-1:0]        rx;
    logic [3:0]             range_log2;
    sfr_cplx16_t            dc;
    logic [MAGNITUDE_W-1:0] magnitude;
  } sfr_ingest_cc_t;

  // Range job as queued in an egress pipe
  typedef struct packed {
    sfr_range_hdr_t         hdr;
    sfr_cplx16_t            dc;
    logic                   bank;
    logic [7:0]             last_beat;
  } sfr_ingest_job_t;

endpackage
