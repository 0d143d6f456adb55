// FFT twiddle ROM, folded onto octant tables

module sfr_fft_twiddle_rom
  import sfr_pkg::*;
  import sfr_fft_pkg::*;
#(
  parameter int SPAN_LOG2 = 2,
  parameter int LANE      = 0
) (
  input  logic                 clk,
  input  logic [SPAN_LOG2-1:0] addr,
  output sfr_twiddle_t         twiddle_q
);

  localparam int ANGLE_W = SPAN_LOG2 + 2;
  localparam int INDEX_W = (SPAN_LOG2 > 2) ? SPAN_LOG2 - 2 : 1;
  localparam int CLASSES = 3;

  logic [1:0]                    factor;
  logic [SPAN_LOG2-1:0]          step;
  logic [ANGLE_W-1:0]            single;
  logic [ANGLE_W-1:0]            angle;
  logic [1:0]                    quadrant;
  logic [SPAN_LOG2-1:0]          residue;
  logic                          swap;
  logic [SPAN_LOG2-1:0]          offset;
  logic [CLASSES-1:0][INDEX_W-1:0] class_index;
  sfr_twiddle_mag_t [CLASSES-1:0] class_value;
  sfr_twiddle_mag_t              entry;
  logic                          exchange;
  logic [TWIDDLE_W-2:0]          re_mag;
  logic [TWIDDLE_W-2:0]          im_mag;
  logic                          re_neg;
  logic                          im_neg;

  // Split the address into the factor k1 + 2 k2 and the sample step 4 u + LANE
  assign factor = addr[SPAN_LOG2-1-:2];

  if (SPAN_LOG2 > 2) begin : g_step
    assign step = {addr[SPAN_LOG2-3:0], 2'(LANE)};
  end else begin : g_lane_step
    assign step = 2'(LANE);
  end

  // Form the exponent e = factor * step, below 3 L / 4
  assign single = ANGLE_W'(step);

  always_comb begin
    case (factor)
      2'd0:    angle = '0;
      2'd1:    angle = single;
      2'd2:    angle = single << 1;
      default: angle = single + (single << 1);
    endcase
  end

  // Fold onto the first octant
  assign quadrant = angle[ANGLE_W-1-:2];
  assign residue  = angle[SPAN_LOG2-1:0];
  assign swap     = residue[SPAN_LOG2-1];
  assign offset   = swap ? SPAN_LOG2'(-residue) : residue;

  // Look up the octant in its class table
  assign class_index[0] = INDEX_W'(ANGLE_W'(offset) >> 1);
  assign class_index[1] = INDEX_W'(ANGLE_W'(offset) >> 2);
  assign class_index[2] = INDEX_W'(ANGLE_W'(offset) >> 2);

  for (genvar c = 0; c < CLASSES; c++) begin : g_class
    sfr_fft_twiddle_table #(
      .SPAN_LOG2 (SPAN_LOG2),
      .CLASS     (c)
    ) u_table (
      .index (class_index[c]),
      .value (class_value[c])
    );
  end

  always_comb begin
    if (offset[0]) begin
      entry = class_value[0];
    end else if (offset[1]) begin
      entry = class_value[1];
    end else begin
      entry = class_value[2];
    end
  end

  // Swap and negate by octant and quadrant
  assign exchange = quadrant[0] ^ swap;
  assign re_mag   = exchange ? entry.sine : entry.cosine;
  assign im_mag   = exchange ? entry.cosine : entry.sine;
  assign re_neg   = quadrant[0] ^ quadrant[1];
  assign im_neg   = !quadrant[1];

  always_ff @(posedge clk) begin
    twiddle_q.re <= re_neg ? -TWIDDLE_W'(re_mag) : TWIDDLE_W'(re_mag);
    twiddle_q.im <= im_neg ? -TWIDDLE_W'(im_mag) : TWIDDLE_W'(im_mag);
  end

endmodule
