// Cube writer internal types

package sfr_cube_pkg;
  import sfr_pkg::*;

  localparam int CUBE_BANKS = SAMPLES_PER_BEAT;
  localparam int CUBE_SAMPLE_W = 2 * SAMPLE_W;
  localparam int CUBE_OFFSET_W = 16;
  localparam int CUBE_QUARTER_W = 14;

  // Chirp buffer slots of a head; a chirp larger than one slot takes two
  localparam int CUBE_SLOTS = 4;
  localparam int CUBE_SLOT_W = 2;

  // Frame geometry of one slot, taken from its snapshot
  typedef struct packed {
    logic [3:0]                 range_log2;
    logic [4:0]                 num_rx;
    logic                       wide;
    logic [CHIRP_W-1:0]         chirp_last;
    logic [CUBE_QUARTER_W-1:0]  quarter;
    logic [CUBE_OFFSET_W-1:0]   seg_samples;
    logic [TILE_IDX_W-1:0]      seg_last;
    logic [17:0]                tile_stride;
    logic [AXI_ADDR_W-1:0]      cube_base;
  } sfr_cube_geom_t;

  // One burst of a segment, from the head's generator to the reader
  typedef struct packed {
    sfr_tag_t                    tag;
    logic [CUBE_SLOT_W-1:0]      buffer;
    logic                        chirp_last;
    logic [AXI_ADDR_W-6:0]       beat_addr;
    logic [3:0]                  len;
    logic signed [CUBE_OFFSET_W-1:0] first_sample;
    logic [CUBE_OFFSET_W-1:0]    seg_lo;
    logic [CUBE_OFFSET_W-1:0]    seg_hi;
    logic [CUBE_QUARTER_W-1:0]   quarter;
  } sfr_cube_burst_t;

  // Write request waiting for the fabric, with the sample lanes written in its
  // first and last beats. Every other beat of a segment's burst is full.
  typedef struct packed {
    sfr_mem_req_t                req;
    logic                        chirp_last;
    logic [CUBE_BANKS-1:0]       first_lanes;
    logic [CUBE_BANKS-1:0]       last_lanes;
  } sfr_cube_req_t;

endpackage
