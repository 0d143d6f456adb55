// RAM array to macro map

// Maps the array of a RAM wrapper, with its first read register merged in, to
// one macro cell. Arrays of any other shape are left alone and the synthesis
// script reports them.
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

  // Take one write port and one registered read port on rising edges only
  wire _TECHMAP_FAIL_ = RD_PORTS != 1 || WR_PORTS != 1 || OFFSET != 0
                     || RD_CLK_ENABLE != 1 || RD_CLK_POLARITY != 1
                     || WR_CLK_ENABLE != 1 || WR_CLK_POLARITY != 1;

  sfr_ram_macro #(
    .DEPTH (SIZE),
    .WIDTH (WIDTH),
    .ABITS (ABITS)
  ) _TECHMAP_REPLACE_ (
    .clk      (WR_CLK),
    .we_in    (WR_EN[0]),
    .waddr_in (WR_ADDR),
    .wd_in    (WR_DATA),
    .ce_in    (RD_EN),
    .raddr_in (RD_ADDR),
    .rd_out   (RD_DATA)
  );
endmodule
