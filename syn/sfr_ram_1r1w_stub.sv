// RAM wrapper stub for synthesis

// Carries the wrapper's ports and no logic. The synthesis script turns each
// elaborated copy into a black box by name. The (* blackbox *) attribute is
// not used because read_slang then keeps one module with the default widths
// and every other instance loses port bits.
module sfr_ram_1r1w #(
  parameter int WIDTH        = 32,
  parameter int DEPTH        = 256,
  parameter int READ_LATENCY = 2,
  localparam int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              rst_n,

  input  logic              wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic [WIDTH-1:0]  wr_data,

  input  logic              rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  output logic [WIDTH-1:0]  rd_data,

  input  logic [1:0]        ecc_inject,
  output logic              ecc_corrected,
  output logic              ecc_uncorrected
);

endmodule
