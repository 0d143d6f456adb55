// FFT datapath helpers

package sfr_fft_pkg;

  import sfr_pkg::*;

  // Butterfly sum with rounding carry, two bits above the data
  localparam int SUM_W = FFT_DATA_W + 2;

  // Complex twiddle product and its rounded sum
  localparam int PRODUCT_W = FFT_DATA_W + TWIDDLE_W;
  localparam int ACCUM_W = PRODUCT_W + 2;

  localparam logic signed [FFT_DATA_W-1:0] DATA_MAX = {1'b0, {(FFT_DATA_W - 1) {1'b1}}};
  localparam logic signed [FFT_DATA_W-1:0] DATA_MIN = {1'b1, {(FFT_DATA_W - 1) {1'b0}}};

  typedef struct packed {
    logic                         sat;
    logic signed [FFT_DATA_W-1:0] value;
  } sfr_fft_sat_t;

  typedef struct packed {
    logic signed [TWIDDLE_W-1:0] im;
    logic signed [TWIDDLE_W-1:0] re;
  } sfr_twiddle_t;

  // First-octant twiddle magnitudes, folded onto the circle by sfr_fft_twiddle_rom
  typedef struct packed {
    logic [TWIDDLE_W-2:0] sine;
    logic [TWIDDLE_W-2:0] cosine;
  } sfr_twiddle_mag_t;

  // Finish a rounded butterfly sum: drop the rounding bit and saturate
  function automatic sfr_fft_sat_t sfr_fft_round(input logic signed [SUM_W-1:0] sum,
                                                 input logic shift);
    logic signed [SUM_W-1:0] shifted;
    sfr_fft_sat_t            result;
    shifted = shift ? (sum >>> 1) : sum;
    result.sat = 1'b0;
    result.value = shifted[FFT_DATA_W-1:0];
    if (shifted > SUM_W'(DATA_MAX)) begin
      result.sat = 1'b1;
      result.value = DATA_MAX;
    end else if (shifted < SUM_W'(DATA_MIN)) begin
      result.sat = 1'b1;
      result.value = DATA_MIN;
    end
    return result;
  endfunction

  // Saturate a rounded twiddle product
  function automatic sfr_fft_sat_t sfr_fft_round_product(input logic signed [ACCUM_W-1:0] accum);
    logic signed [ACCUM_W-1:0] shifted;
    sfr_fft_sat_t              result;
    shifted = accum >>> TWIDDLE_FRAC_W;
    result.sat = 1'b0;
    result.value = shifted[FFT_DATA_W-1:0];
    if (shifted > ACCUM_W'(DATA_MAX)) begin
      result.sat = 1'b1;
      result.value = DATA_MAX;
    end else if (shifted < ACCUM_W'(DATA_MIN)) begin
      result.sat = 1'b1;
      result.value = DATA_MIN;
    end
    return result;
  endfunction

  // Multiply by -j, saturating the negated real part
  function automatic sfr_cplx_fft_t sfr_fft_minus_j(input sfr_cplx_fft_t value);
    sfr_cplx_fft_t result;
    result.re = value.im;
    result.im = (value.re == DATA_MIN) ? DATA_MAX : -value.re;
    return result;
  endfunction

  function automatic logic sfr_fft_minus_j_sat(input logic signed [FFT_DATA_W-1:0] re);
    return re == DATA_MIN;
  endfunction

  // Butterfly sum and difference with the rounding carry added
  function automatic logic signed [SUM_W-1:0] sfr_fft_add(input logic signed [FFT_DATA_W-1:0] a,
                                                          input logic signed [FFT_DATA_W-1:0] c,
                                                          input logic shift);
    return SUM_W'(a) + SUM_W'(c) + SUM_W'({1'b0, shift});
  endfunction

  function automatic logic signed [SUM_W-1:0] sfr_fft_sub(input logic signed [FFT_DATA_W-1:0] a,
                                                          input logic signed [FFT_DATA_W-1:0] c,
                                                          input logic shift);
    return SUM_W'(a) - SUM_W'(c) + SUM_W'({1'b0, shift});
  endfunction

endpackage
