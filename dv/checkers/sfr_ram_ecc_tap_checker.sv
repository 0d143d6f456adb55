// RAM report tap assertions

module sfr_ram_ecc_tap_checker #(
  parameter int  DEPTH  = 256,
  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic              clk,
  input logic              rst_n,
  input logic              wr_en,
  input logic [ADDR_W-1:0] wr_addr,
  input logic              rd_en,
  input logic [ADDR_W-1:0] rd_addr,
  input logic              rd_written
);

  default clocking cb @(posedge clk);
  endclocking

  // Assertions sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Words written since the simulation started, because a word keeps its code word across a reset
  logic [DEPTH-1:0] written;

  initial begin
    written = '0;
  end

  always @(posedge clk) begin
    if (rst_n && wr_en) begin
      written[wr_addr] <= 1'b1;
    end
  end

  // A reported read is of a written word, so words never written raise no false error
  a_report_written: assert property ((rd_en && rd_written) |-> written[rd_addr]);

endmodule

bind sfr_ram_ecc_tap sfr_ram_ecc_tap_checker #(
  .DEPTH (DEPTH)
) u_sfr_ram_ecc_tap_checker (
  .clk        (clk),
  .rst_n      (rst_n),
  .wr_en      (wr_en),
  .wr_addr    (wr_addr),
  .rd_en      (rd_en),
  .rd_addr    (rd_addr),
  .rd_written (rd_written)
);
