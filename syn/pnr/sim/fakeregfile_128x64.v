// Register file macro model

// Behaviour taken for the 128 x 64 register file of the ASAP7 platform, whose
// Liberty model gives timing only. A read returns the word as it was before a
// write on the same edge, wmask_in enables each data bit when high, and the
// read data holds while ren_in is low. An unknown enable or address makes the
// read data unknown and, on a write, the whole array.
module fakeregfile_128x64 (
  input             rclk,
  input             ren_in,
  input      [6:0]  raddr_in,
  output reg [63:0] rdata_out,
  input             wclk,
  input             wen_in,
  input      [6:0]  waddr_in,
  input      [63:0] wdata_in,
  input      [63:0] wmask_in
);

  reg [63:0] mem [0:127];
  integer    row;

  // Read port
  always @(posedge rclk) begin
    if (ren_in === 1'bx || ren_in === 1'bz || (ren_in && ^raddr_in === 1'bx)) begin
      rdata_out <= {64{1'bx}};
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // Write port
  always @(posedge wclk) begin
    if (wen_in === 1'bx || wen_in === 1'bz || (wen_in && ^waddr_in === 1'bx)) begin
      for (row = 0; row < 128; row = row + 1) begin
        mem[row] <= {64{1'bx}};
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

endmodule
