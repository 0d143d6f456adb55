// Angle engine definitions

package sfr_angle_pkg;

  import sfr_pkg::*;

  // Gather buffer
  localparam int GATHER_SLOTS = 4;
  localparam int GATHER_SLOT_W = $clog2(GATHER_SLOTS);
  localparam int SLOT_BEATS = 32;
  localparam int SLOT_BEAT_W = $clog2(SLOT_BEATS);
  localparam int WORD_SEL_W = $clog2(SAMPLES_PER_BEAT);
  localparam int BURST_QUEUE_DEPTH = 16;

  // Calibration and geometry tables, two virtual channels per read
  localparam int VC_PAIRS = VC_MAX / 2;
  localparam int PAIR_W = $clog2(VC_PAIRS);
  localparam int TABLE_DEPTH = NUM_HEADS_MAX * 2 * VC_PAIRS;
  localparam int TABLE_ADDR_W = $clog2(TABLE_DEPTH);
  localparam int AZ_W = 6;
  localparam int EL_W = 4;
  localparam int GEOMETRY_W = 1 + EL_W + AZ_W;
  localparam int CALIB_SHIFT = 10;

  // Grid and spectra
  localparam int AZ_LOG2_MAX = 6;
  localparam int EL_LOG2_MAX = 4;
  localparam int ROW_W = EL_W;
  localparam int AZ_BEATS = AZ_FFT_MAX / LANES;
  localparam int AZ_BEAT_W = $clog2(AZ_BEATS);
  localparam int EL_BEATS = EL_FFT_MAX / LANES;
  localparam int EL_BEAT_W = $clog2(EL_BEATS);
  localparam int GRID_ADDR_W = 1 + ROW_W + AZ_BEAT_W;
  localparam int SPECTRUM_ADDR_W = 1 + ROW_W + AZ_BEAT_W;
  localparam int FINAL_ADDR_W = 1 + AZ_BEAT_W;
  localparam int OUT_ROUND_SHIFT = 4;
  localparam int OUT_W = 16;
  localparam int EL_POWER_W = 32;
  localparam int AZ_POWER_W = EL_POWER_W + ROW_W;
  localparam int POWER_LATENCY = 4;

  // Saturation mask bits of the angle report
  localparam int SAT_AZ_LSB = 0;
  localparam int SAT_EL_LSB = 0;
  localparam int SAT_ROUND_BIT = 10;
  localparam int SAT_W = 11;

  // Interpolation
  localparam int FRAC_STEPS = 64;
  localparam int QUOTIENT_W = 6;
  localparam int DIV_LATENCY = QUOTIENT_W + 3;

  // Items in flight between the azimuth feeder and the output queue
  localparam int OUT_DEPTH = 8;
  localparam int OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  // Item settings and cell fields, fixed when the item is issued
  typedef struct packed {
    sfr_tag_t                tag;
    logic                    frame_end;
    logic                    stale;
    logic [POINT_CNT_W-1:0]  excess;
    logic [RANGE_BIN_W-1:0]  range_bin;
    logic [DOPPLER_W-1:0]    doppler;
    logic [BAND_W-1:0]       shift;
    logic [POWER_W-1:0]      power;
    logic [POWER_W-1:0]      noise;
    logic [FRAME_W-1:0]      frame;
    logic [2:0]              az_log2;
    logic [2:0]              el_log2;
    logic [AZ_LOG2_MAX-1:0]  az_scale;
    logic [EL_LOG2_MAX-1:0]  el_scale;
  } sfr_angle_item_t;

  // Grid write of one channel pair
  typedef struct packed {
    logic                   place0;
    logic [EL_W-1:0]        el0;
    logic [AZ_W-1:0]        az0;
    sfr_cplx_fft_t          value0;
    logic                   place1;
    logic [EL_W-1:0]        el1;
    logic [AZ_W-1:0]        az1;
    sfr_cplx_fft_t          value1;
    logic                   last;
    logic                   bank;
  } sfr_angle_grid_write_t;

  // Gathered item, handed to calibration
  typedef struct packed {
    sfr_angle_item_t            item;
    logic                       has_data;
    logic [GATHER_SLOT_W-1:0]   slot;
    logic [WORD_SEL_W-1:0]      word;
    logic [VC_W-1:0]            num_vc;
    logic                       bank_calib;
    logic                       bank_geometry;
  } sfr_angle_gather_t;

  // Placed item, handed to the azimuth feeder, with the cycles placement wrote it
  localparam int PLACE_CYCLES_W = 9;

  typedef struct packed {
    sfr_angle_item_t            item;
    logic                       has_bank;
    logic                       bank;
    logic [EL_FFT_MAX-1:0]      rows;
    logic [PLACE_CYCLES_W-1:0]  place_cycles;
  } sfr_angle_grid_t;

  // Azimuth result, handed to the elevation stage
  typedef struct packed {
    sfr_angle_item_t            item;
    logic                       has_rows;
    logic                       pbank;
    logic [EL_FFT_MAX-1:0]      rows;
    logic [AZ_W-1:0]            peak;
    logic [AZ_POWER_W-1:0]      power;
    logic [SAT_W-1:0]           sat;
  } sfr_angle_az_t;

  // Both peaks with their neighbours, handed to interpolation
  typedef struct packed {
    sfr_angle_item_t            item;
    logic [AZ_W-1:0]            az_peak;
    logic [AZ_POWER_W-1:0]      az_minus;
    logic [AZ_POWER_W-1:0]      az_center;
    logic [AZ_POWER_W-1:0]      az_plus;
    logic [EL_W-1:0]            el_peak;
    logic [AZ_POWER_W-1:0]      el_minus;
    logic [AZ_POWER_W-1:0]      el_center;
    logic [AZ_POWER_W-1:0]      el_plus;
    logic [SAT_W-1:0]           sat;
  } sfr_angle_peak_t;

  // Reverse the low bits of a position within a transform of 2^size_log2 points
  function automatic logic [AZ_W-1:0] sfr_angle_bitrev(input logic [AZ_W-1:0] position,
                                                       input logic [2:0] size_log2);
    logic [AZ_W-1:0] reversed;
    for (int bit_index = 0; bit_index < AZ_W; bit_index++) begin
      reversed[bit_index] = position[AZ_W-1-bit_index];
    end
    return reversed >> (3'(AZ_W) - size_log2);
  endfunction

  // Find the lowest set row
  function automatic logic [ROW_W-1:0] sfr_angle_first_row(input logic [EL_FFT_MAX-1:0] rows);
    logic [ROW_W-1:0] row;
    row = '0;
    for (int index = EL_FFT_MAX - 1; index >= 0; index--) begin
      if (rows[index]) begin
        row = ROW_W'(index);
      end
    end
    return row;
  endfunction

  // Table base of a head's bank, {head, bank} times the pairs per bank
  function automatic logic [TABLE_ADDR_W-1:0] sfr_angle_table_base(input logic [HEAD_W-1:0] head,
                                                                   input logic bank);
    logic [TABLE_ADDR_W-1:0] head_bank;
    head_bank = TABLE_ADDR_W'({head, bank});
    return (head_bank << 6) + (head_bank << 5);
  endfunction

endpackage
