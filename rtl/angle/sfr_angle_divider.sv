// Parabolic peak offset with a restoring divider

module sfr_angle_divider
  import sfr_angle_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          in_valid,
  input  logic [AZ_POWER_W-1:0]         in_minus,
  input  logic [AZ_POWER_W-1:0]         in_center,
  input  logic [AZ_POWER_W-1:0]         in_plus,
  output logic                          out_valid,
  output logic signed [QUOTIENT_W:0]    out_offset
);

  localparam int NUM_W = AZ_POWER_W + 1;
  localparam int DEN_W = AZ_POWER_W + 4;
  localparam int REM_W = AZ_POWER_W + 10;
  localparam int BITS = QUOTIENT_W - 1;
  localparam int LAST = BITS + 2;

  logic [LAST:0]                valid_q;
  logic signed [NUM_W-1:0]      numerator_s1;
  logic signed [DEN_W-1:0]      denominator_s1;
  logic [REM_W-1:0]             dividend_s2;
  logic [REM_W-1:0]             divisor_s2;
  logic                         negative_s2;
  logic                         zero_s2;
  logic [REM_W-1:0]             remainder_q [BITS+1];
  logic [REM_W-1:0]             divisor_q   [BITS+1];
  logic [BITS-1:0]              quotient_q  [BITS+1];
  logic [BITS:0]                negative_q;
  logic [BITS:0]                zero_q;
  logic [BITS:0]                full_q;
  logic [NUM_W-1:0]             numerator_magnitude;
  logic [DEN_W-1:0]             denominator_magnitude;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[LAST-1:0], in_valid};
    end
  end

  // num = pm - pp, den = 2 (pm - 2 p0 + pp)
  always_ff @(posedge clk) begin
    if (in_valid) begin
      numerator_s1   <= NUM_W'(in_minus) - NUM_W'(in_plus);
      denominator_s1 <= (DEN_W'(in_minus) + DEN_W'(in_plus) - (DEN_W'(in_center) << 1)) << 1;
    end
  end

  // Magnitudes, sign of the result and the scaled dividend
  assign numerator_magnitude   = numerator_s1[NUM_W-1] ? -numerator_s1 : numerator_s1;
  assign denominator_magnitude = denominator_s1[DEN_W-1] ? -denominator_s1 : denominator_s1;

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      dividend_s2 <= REM_W'(numerator_magnitude) << QUOTIENT_W;
      divisor_s2  <= REM_W'(denominator_magnitude);
      negative_s2 <= (numerator_s1[NUM_W-1] != denominator_s1[DEN_W-1]) && (numerator_s1 != '0);
      zero_s2     <= (denominator_s1 == '0);
    end
  end

  // A quotient of 32 or more is clamped to 32, below that five restoring steps follow
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      remainder_q[0] <= dividend_s2;
      divisor_q[0]   <= divisor_s2;
      quotient_q[0]  <= '0;
      negative_q[0]  <= negative_s2;
      zero_q[0]      <= zero_s2;
      full_q[0]      <= dividend_s2 >= (divisor_s2 << BITS);
    end
  end

  for (genvar step = 0; step < BITS; step++) begin : g_step
    localparam int SHIFT = BITS - 1 - step;
    logic [REM_W-1:0] trial;
    assign trial = divisor_q[step] << SHIFT;

    always_ff @(posedge clk) begin
      if (valid_q[step+2]) begin
        divisor_q[step+1]   <= divisor_q[step];
        negative_q[step+1]  <= negative_q[step];
        zero_q[step+1]      <= zero_q[step];
        full_q[step+1]      <= full_q[step];
        quotient_q[step+1]  <= quotient_q[step];
        remainder_q[step+1] <= remainder_q[step];
        if (remainder_q[step] >= trial) begin
          remainder_q[step+1]       <= remainder_q[step] - trial;
          quotient_q[step+1][SHIFT] <= 1'b1;
        end
      end
    end
  end

  // Signed offset in sixty-fourths of a bin
  logic [QUOTIENT_W-1:0] magnitude;

  always_comb begin
    magnitude = QUOTIENT_W'(quotient_q[BITS]);
    if (zero_q[BITS]) begin
      magnitude = '0;
    end else if (full_q[BITS]) begin
      magnitude = QUOTIENT_W'(FRAC_STEPS / 2);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[LAST]) begin
      out_offset <= negative_q[BITS] ? -(QUOTIENT_W + 1)'(magnitude) : (QUOTIENT_W + 1)'(magnitude);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= valid_q[LAST];
    end
  end

endmodule
