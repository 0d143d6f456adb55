// Detection internal definitions

package sfr_detect_pkg;

  import sfr_pkg::*;

  // Line buffer geometry, rows spread over four banks by range bin
  localparam int LINE_LANES = 8;
  localparam int LANE_W = 3;
  localparam int LINE_BANKS = 4;
  localparam int BANK_W = 2;
  localparam int LINE_WORDS = LINE_CELLS / LINE_LANES;
  localparam int BANK_WORDS = LINE_WORDS / LINE_BANKS;
  localparam int LINE_ADDR_W = $clog2(BANK_WORDS);
  localparam int LINE_PTR_W = LINE_ADDR_W + 1;
  localparam int CELL_W = POWER_W + BAND_W;

  // Rows and words of one frame
  localparam int ROW_W = RANGE_BIN_W + 1;
  localparam int ROW_WORDS_MAX = (DOPPLER_FFT_MAX / 2) / LINE_LANES;
  localparam int ROW_WORD_W = $clog2(ROW_WORDS_MAX);

  // Training sums, up to 32 cells of POWER_W bits
  localparam int SUM_W = POWER_W + 5;

  // Doppler delay line, 2 (guard + train) + 2 taps at the largest settings
  localparam int DELAY_LEN = 48;

  // Order statistics: 16 range training cells per lane, 16 Doppler cells per side
  localparam int RANGE_OS_CELLS = 16;
  localparam int RANGE_PICK_W = $clog2(RANGE_OS_CELLS);
  localparam int DOPPLER_OS_SIDE = 16;
  localparam int DOPPLER_PICK_W = $clog2(2 * DOPPLER_OS_SIDE);

  // Cell queue
  localparam int QUEUE_ADDR_W = $clog2(CELL_QUEUE_DEPTH);
  localparam int QUEUE_CNT_W = QUEUE_ADDR_W + 1;

  // Range CFAR row plan: what row r reads to form S(r) and S(r+1)
  typedef struct packed {
    logic                   enable;
    logic                   init;
    logic [ROW_W-1:0]       init_first;
    logic [5:0]             init_count;
    logic [3:0]             step_valid;
    logic [3:0][ROW_W-1:0]  step_row;
    logic [3:0]             step_sub;
    logic                   write_back;
    logic                   os;
    logic [RANGE_PICK_W-1:0] os_pick;
    logic                   skip_valid;
    logic [ROW_W-1:0]       skip_row;
    logic [3:0]             skip;
  } sfr_detect_plan_t;

  // Row context from the picker to the sequencer and the CFAR datapath
  typedef struct packed {
    logic [HEAD_W-1:0]      head;
    logic [1:0]             gen;
    sfr_tag_t               tag;
    logic [ROW_W-1:0]       row;
    logic                   last_row;
    logic [LINE_BANKS-1:0][LINE_PTR_W-1:0] frame_base;
    logic [3:0]             dprime_log2;
    logic [2:0]             word_log2;
    logic [ROW_W-1:0]       free_row;
    logic [DPRIME_W-1:0]    feed_start;
    logic [6:0]             feed_words;
    logic [9:0]             feed_cells;
    logic                   doppler_en;
    logic [5:0]             doppler_half;
    logic [5:0]             tap_lead;
    logic [5:0]             tap_lag_in;
    logic [5:0]             tap_lag_out;
    logic [2:0]             doppler_train_log2;
    logic [2:0]             range_train_log2;
    sfr_cfar_dims_e         dims;
    logic [15:0]            range_alpha;
    logic [15:0]            doppler_alpha;
    logic                   range_os;
    logic                   doppler_os;
    logic [DOPPLER_PICK_W-1:0] doppler_pick;
    sfr_detect_plan_t       plan;
  } sfr_detect_row_t;

  // Per-cell context through the decision pipeline
  typedef struct packed {
    sfr_tag_t               tag;
    logic [RANGE_BIN_W-1:0] range_bin;
    logic [DPRIME_W-1:0]    dprime;
    logic [BAND_W-1:0]      shift;
    logic [POWER_W-1:0]     power;
    sfr_cfar_dims_e         dims;
    logic [2:0]             range_train_log2;
    logic [2:0]             doppler_train_log2;
    logic [15:0]            range_alpha;
    logic [15:0]            doppler_alpha;
    logic                   range_os;
    logic                   doppler_os;
    logic [DOPPLER_PICK_W-1:0] doppler_pick;
    logic                   row_end;
    logic                   frame_end;
  } sfr_detect_ctx_t;

  // Line read tag, travels beside the RAM read latency
  typedef struct packed {
    logic                   feed;
    logic [BANK_W-1:0]      bank;
    logic [LINE_BANKS-1:0]  beat;
    logic                   job_first;
    logic                   job_last;
    logic                   use_data;
    logic                   sub;
    logic                   result;
    logic                   from_ram;
    logic                   write_back;
    logic                   os;
    logic [RANGE_PICK_W-1:0] os_pick;
    logic [HEAD_W-1:0]      head;
    logic [ROW_WORD_W-1:0]  word;
  } sfr_detect_rtag_t;

  typedef logic [LINE_LANES-1:0][CELL_W-1:0] sfr_line_word_t;
  typedef sfr_line_word_t [LINE_BANKS-1:0] sfr_line_beat_t;
  typedef logic [LINE_LANES-1:0][SUM_W-1:0] sfr_sum_word_t;

  // Range training values of one lane in ascending order, empty places above them
  typedef struct packed {
    logic              empty;
    logic [POWER_W-1:0] value;
  } sfr_detect_os_entry_t;

  typedef sfr_detect_os_entry_t [RANGE_OS_CELLS-1:0] sfr_detect_os_lane_t;
  typedef sfr_detect_os_lane_t [LINE_LANES-1:0] sfr_detect_os_word_t;

  // Lowest and highest training rows of row r (range window slides inward at the edges)
  function automatic logic [ROW_W-1:0] sfr_detect_hi(
      input logic [ROW_W-1:0] row, input logic [ROW_W-1:0] last, input logic [5:0] half,
      input logic [5:0] train);
    logic [ROW_W:0] missing;
    logic [ROW_W:0] top;
    missing = (ROW_W + 1)'(half) > (ROW_W + 1)'(row) ? (ROW_W + 1)'(half) - (ROW_W + 1)'(row) : '0;
    if (missing > (ROW_W + 1)'(train)) begin
      missing = (ROW_W + 1)'(train);
    end
    top = (ROW_W + 1)'(row) + (ROW_W + 1)'(half) + missing;
    if (top > (ROW_W + 1)'(last)) begin
      return last;
    end
    return top[ROW_W-1:0];
  endfunction

  function automatic logic [ROW_W-1:0] sfr_detect_lo(
      input logic [ROW_W-1:0] row, input logic [ROW_W-1:0] last, input logic [5:0] half,
      input logic [5:0] train);
    logic [ROW_W:0] reach;
    logic [ROW_W:0] missing;
    logic [ROW_W:0] span;
    reach   = (ROW_W + 1)'(row) + (ROW_W + 1)'(half);
    missing = reach > (ROW_W + 1)'(last) ? reach - (ROW_W + 1)'(last) : '0;
    if (missing > (ROW_W + 1)'(train)) begin
      missing = (ROW_W + 1)'(train);
    end
    span = (ROW_W + 1)'(half) + missing;
    if (span > (ROW_W + 1)'(row)) begin
      return '0;
    end
    return row - span[ROW_W-1:0];
  endfunction

endpackage
