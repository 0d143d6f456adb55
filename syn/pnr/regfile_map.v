// RAM array to register file macro map

// Maps the array of a RAM wrapper over 4,096 bits, with its read register
// merged in, to a grid of 128 x 64 fakeregfile macros: banks along the depth,
// slices along the width. Arrays of any other shape are left to the flow.
module \$mem_v2 (RD_CLK, RD_EN, RD_ARST, RD_SRST, RD_ADDR, RD_DATA,
                 WR_CLK, WR_EN, WR_ADDR, WR_DATA);
  parameter MEMID = "";
  parameter signed SIZE = 0;
  parameter signed OFFSET = 0;
  parameter signed ABITS = 0;
  parameter signed WIDTH = 0;
  parameter signed INIT = 0;

  parameter signed RD_PORTS = 0;
  parameter RD_WIDE_CONTINUATION = 0;
  parameter RD_CLK_ENABLE = 0;
  parameter RD_CLK_POLARITY = 0;
  parameter RD_TRANSPARENCY_MASK = 0;
  parameter RD_COLLISION_X_MASK = 0;
  parameter RD_CE_OVER_SRST = 0;
  parameter RD_INIT_VALUE = 0;
  parameter RD_ARST_VALUE = 0;
  parameter RD_SRST_VALUE = 0;

  parameter signed WR_PORTS = 0;
  parameter WR_WIDE_CONTINUATION = 0;
  parameter WR_CLK_ENABLE = 0;
  parameter WR_CLK_POLARITY = 0;
  parameter WR_PRIORITY_MASK = 0;

  parameter _TECHMAP_CONSTMSK_RD_ARST_ = 0;
  parameter _TECHMAP_CONSTVAL_RD_ARST_ = 0;
  parameter _TECHMAP_CONSTMSK_RD_SRST_ = 0;
  parameter _TECHMAP_CONSTVAL_RD_SRST_ = 0;

  input [RD_PORTS-1:0] RD_CLK;
  input [RD_PORTS-1:0] RD_EN;
  input [RD_PORTS-1:0] RD_ARST;
  input [RD_PORTS-1:0] RD_SRST;
  input [RD_PORTS*ABITS-1:0] RD_ADDR;
  output [RD_PORTS*WIDTH-1:0] RD_DATA;

  input [WR_PORTS-1:0] WR_CLK;
  input [WR_PORTS*WIDTH-1:0] WR_EN;
  input [WR_PORTS*ABITS-1:0] WR_ADDR;
  input [WR_PORTS*WIDTH-1:0] WR_DATA;

  // Macro geometry
  localparam MACRO_ROWS = 128;
  localparam MACRO_BITS = 64;
  localparam ROW_BITS = 7;
  localparam BANKS = (SIZE + MACRO_ROWS - 1) / MACRO_ROWS;
  localparam SLICES = (WIDTH + MACRO_BITS - 1) / MACRO_BITS;
  localparam BANK_BITS = (ABITS > ROW_BITS) ? ABITS - ROW_BITS : 1;
  localparam GRID_BITS = SLICES * MACRO_BITS;

  // Take one write port and one registered read port on rising edges, with
  // old data on a read of the word being written and no read reset
  wire _TECHMAP_FAIL_ = RD_PORTS != 1 || WR_PORTS != 1 || OFFSET != 0
                     || RD_CLK_ENABLE != 1 || RD_CLK_POLARITY != 1
                     || WR_CLK_ENABLE != 1 || WR_CLK_POLARITY != 1
                     || RD_TRANSPARENCY_MASK != 0
                     || _TECHMAP_CONSTMSK_RD_ARST_ != 1 || _TECHMAP_CONSTVAL_RD_ARST_ != 0
                     || _TECHMAP_CONSTMSK_RD_SRST_ != 1 || _TECHMAP_CONSTVAL_RD_SRST_ != 0
                     || SIZE * WIDTH <= 4096;

  wire [ROW_BITS-1:0]  rd_row;
  wire [ROW_BITS-1:0]  wr_row;
  wire [BANK_BITS-1:0] rd_bank;
  wire [BANK_BITS-1:0] wr_bank;
  wire [BANK_BITS-1:0] rd_bank_q;
  wire [GRID_BITS-1:0] wr_data_grid;
  wire [GRID_BITS-1:0] wr_mask_grid;
  wire [BANKS*GRID_BITS-1:0] rd_data_grid;
  wire                 write;

  // Split the addresses into bank and row
  generate
    if (ABITS > ROW_BITS) begin : g_banked
      assign rd_row  = RD_ADDR[ROW_BITS-1:0];
      assign wr_row  = WR_ADDR[ROW_BITS-1:0];
      assign rd_bank = RD_ADDR[ABITS-1:ROW_BITS];
      assign wr_bank = WR_ADDR[ABITS-1:ROW_BITS];
    end else begin : g_single
      assign rd_row  = RD_ADDR;
      assign wr_row  = WR_ADDR;
      assign rd_bank = 1'b0;
      assign wr_bank = 1'b0;
    end
  endgenerate

  // Pad the write word and its bit enables to whole slices
  assign wr_data_grid = WR_DATA;
  assign wr_mask_grid = WR_EN;
  assign write        = |WR_EN;

  // Keep the bank of the last read for the output select
  \$dffe #(
    .WIDTH        (BANK_BITS),
    .CLK_POLARITY (1'b1),
    .EN_POLARITY  (1'b1)
  ) bank_reg (
    .CLK (RD_CLK),
    .EN  (RD_EN),
    .D   (rd_bank),
    .Q   (rd_bank_q)
  );

  // Place the macro grid
  genvar bank, slice;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      for (slice = 0; slice < SLICES; slice = slice + 1) begin : g_slice
        fakeregfile_128x64 macro (
          .rclk      (RD_CLK),
          .ren_in    (RD_EN && rd_bank == bank),
          .raddr_in  (rd_row),
          .rdata_out (rd_data_grid[(bank*SLICES + slice)*MACRO_BITS +: MACRO_BITS]),
          .wclk      (WR_CLK),
          .wen_in    (write && wr_bank == bank),
          .waddr_in  (wr_row),
          .wdata_in  (wr_data_grid[slice*MACRO_BITS +: MACRO_BITS]),
          .wmask_in  (wr_mask_grid[slice*MACRO_BITS +: MACRO_BITS])
        );
      end
    end
  endgenerate

  // Select the bank that was read
  generate
    if (BANKS > 1) begin : g_select
      assign RD_DATA = rd_data_grid[rd_bank_q*GRID_BITS +: WIDTH];
    end else begin : g_direct
      assign RD_DATA = rd_data_grid[WIDTH-1:0];
    end
  endgenerate
endmodule
