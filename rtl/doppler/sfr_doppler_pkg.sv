// Doppler engine definitions

package sfr_doppler_pkg;
  import sfr_pkg::*;

  // Tile contexts, allocated in ring order
  localparam int CTX_NUM = 4;
  localparam int CTX_W = 2;

  // Stages that report a tile done, one flag each per context
  typedef enum logic [2:0] {
    STAGE_SETUP = 3'd0,
    STAGE_READ  = 3'd1,
    STAGE_FEED  = 3'd2,
    STAGE_NCI   = 3'd3,
    STAGE_VC    = 3'd4,
    STAGE_WRITE = 3'd5
  } sfr_dop_stage_e;

  localparam int STAGE_NUM = 6;

  // Fence queue of each head, sized past its bound of 10 entries
  localparam int FENCE_DEPTH = 16;
  localparam int SEQ_W = 6;

  // Bin table, one entry per range bin between feed and write-back
  localparam int BIN_SEQ_W = 6;
  localparam int BIN_TABLE_DEPTH = 64;

  localparam int BEATS_W = 12;
  localparam int COLS_W = 10;
  localparam int TPOS_W = 7;
  localparam int ROW_W = 9;
  localparam int POWER1_W = 32;
  localparam int PSUM_W = 36;
  localparam int METRIC_W = 40;

  // Spectrum ring banks and VC extraction lanes
  localparam int XRING_BANKS = 16;
  localparam int XRING_BANK_W = 4;
  localparam int VC_LANES = SAMPLES_PER_BEAT;

  // Settings of one tile, derived from the slot snapshot at acceptance
  typedef struct packed {
    sfr_tag_t                      tag;
    logic [TILE_IDX_W-1:0]         tile;
    logic                          last_tile;
    logic                          buffer;
    logic [3:0]                    chirp_log2;
    logic [4:0]                    num_rx;
    logic [2:0]                    rx_log2;
    logic [3:0]                    num_tx;
    logic [2:0]                    band_log2;
    logic [3:0]                    dprime_log2;
    logic [3:0]                    tile_log2;
    logic [2:0]                    row_log2;
    logic [BANDS_MAX-1:0]          empty;
    logic [3:0]                    vc_take;
    logic                          vc_pair;
    logic [TX_MAX-1:0]             vc_split;
    logic [TX_MAX-1:0][BAND_W-1:0] tx_band;
    logic [8:0]                    doppler_scale;
    logic [3:0]                    nci_shift;
    logic                          bank_win;
    logic [AXI_ADDR_W-1:0]         base;
    logic [BEATS_W-1:0]            read_beats;
    logic [BEATS_W-1:0]            vc_beats;
    logic [2:0]                    vc_tail;
    logic [COLS_W-1:0]             cols;
  } sfr_dop_tile_t;

  // Bin table entry
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic                   bin_last;
    logic [RANGE_BIN_W-1:0] range_bin;
  } sfr_dop_bin_t;

  // Write-back beat
  typedef struct packed {
    logic [CTX_W-1:0]             ctx;
    logic [SAMPLES_PER_BEAT-1:0]  mask;
    sfr_cplx16_t [SAMPLES_PER_BEAT-1:0] data;
  } sfr_dop_beat_t;

  // Position of an evaluated cell
  typedef struct packed {
    logic [CTX_W-1:0]       ctx;
    logic [RANGE_BIN_W-1:0] range_bin;
    logic [DPRIME_W-1:0]    dprime;
    logic                   row_last;
    logic                   bin_last;
  } sfr_dop_meta_t;

  // NCI cell with its context
  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic             tile_last;
    sfr_nci_t         nci;
  } sfr_dop_cell_t;

  // Return the bank offset of a receive channel in the spectrum ring. In pair
  // mode the channels from 16 / B upwards move up by 8 banks, so two bands
  // collide only when they are B / 2 apart.
  function automatic logic [XRING_BANK_W-1:0] sfr_dop_rx_bank(
      input logic [3:0] rx, input logic pair, input logic [2:0] band_log2);
    logic [4:0] spacing;
    spacing = 5'd16 >> band_log2;
    if (pair && (5'(rx) >= spacing)) begin
      return XRING_BANK_W'(5'(rx) + 5'd8 - spacing);
    end
    return rx;
  endfunction

  // Reverse the low bits of a position
  function automatic logic [8:0] sfr_dop_bitrev(input logic [8:0] value, input logic [3:0] width);
    logic [8:0] reversed;
    for (int bit_index = 0; bit_index < 9; bit_index++) begin
      reversed[bit_index] = value[8-bit_index];
    end
    return reversed >> (4'd9 - width);
  endfunction

endpackage
