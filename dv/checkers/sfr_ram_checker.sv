// RAM wrapper SECDED assertions

module sfr_ram_checker
  import sfr_pkg::*;
#(
  parameter int  DEPTH        = 256,
  parameter int  READ_LATENCY = 2,
  localparam int ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic              clk,
  input logic              rst_n,
  input logic              wr_en,
  input logic [ADDR_W-1:0] wr_addr,
  input logic              rd_en,
  input logic [ADDR_W-1:0] rd_addr,
  input sfr_ecc_flip_t     ecc_inject,
  input logic              ecc_corrected,
  input logic              ecc_uncorrected
);

  default clocking cb @(posedge clk);
  endclocking

  // Assertions sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Per word: written since reset, and the error injected by its last write.
  // A read-side flip on a word that already holds one has no expected result.
  logic [DEPTH-1:0]        written_q;
  logic [DEPTH-1:0]        one_q;
  logic [DEPTH-1:0]        two_q;
  logic [READ_LATENCY-1:0] read_q;
  logic [READ_LATENCY-1:0] known_q;
  logic [READ_LATENCY-1:0] expect_one_q;
  logic [READ_LATENCY-1:0] expect_two_q;
  logic                    read_flip;

  assign read_flip = ecc_inject.read_one || ecc_inject.read_two;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q    <= '0;
      one_q        <= '0;
      two_q        <= '0;
      read_q       <= '0;
      known_q      <= '0;
      expect_one_q <= '0;
      expect_two_q <= '0;
    end else begin
      if (wr_en) begin
        written_q[wr_addr] <= 1'b1;
        one_q[wr_addr]     <= ecc_inject.write_one && !ecc_inject.write_two;
        two_q[wr_addr]     <= ecc_inject.write_two;
      end
      read_q       <= {read_q[READ_LATENCY-2:0], rd_en};
      known_q      <= {known_q[READ_LATENCY-2:0],
                       rd_en && written_q[rd_addr] && !(read_flip && (one_q[rd_addr] || two_q[rd_addr]))};
      expect_one_q <= {expect_one_q[READ_LATENCY-2:0],
                       rd_en && (one_q[rd_addr] || (ecc_inject.read_one && !ecc_inject.read_two))};
      expect_two_q <= {expect_two_q[READ_LATENCY-2:0], rd_en && (two_q[rd_addr] || ecc_inject.read_two)};
    end
  end

  // Every access stays inside the array, whose depth need not be a power of two
  a_write_in_range: assert property (wr_en |-> (int'(wr_addr) < DEPTH));
  a_read_in_range: assert property (rd_en |-> (int'(rd_addr) < DEPTH));

  // Flags come only with a requested read, and never both
  a_flag_on_read: assert property ((ecc_corrected || ecc_uncorrected) |-> read_q[READ_LATENCY-1]);
  a_flags_exclusive: assert property (!(ecc_corrected && ecc_uncorrected));

  // A written word reports exactly the error injected into it
  a_no_false_corrected: assert property (
    (ecc_corrected && known_q[READ_LATENCY-1]) |-> expect_one_q[READ_LATENCY-1]);
  a_no_false_uncorrected: assert property (
    (ecc_uncorrected && known_q[READ_LATENCY-1]) |-> expect_two_q[READ_LATENCY-1]);
  a_single_reported: assert property (
    (known_q[READ_LATENCY-1] && expect_one_q[READ_LATENCY-1]) |-> ecc_corrected);
  a_double_reported: assert property (
    (known_q[READ_LATENCY-1] && expect_two_q[READ_LATENCY-1]) |-> ecc_uncorrected);

endmodule

bind sfr_ram_1r1w sfr_ram_checker #(
  .DEPTH        (DEPTH),
  .READ_LATENCY (READ_LATENCY)
) u_sfr_ram_checker (
  .clk             (clk),
  .rst_n           (rst_n),
  .wr_en           (wr_en),
  .wr_addr         (wr_addr),
  .rd_en           (rd_en),
  .rd_addr         (rd_addr),
  .ecc_inject      (ecc_inject),
  .ecc_corrected   (ecc_corrected),
  .ecc_uncorrected (ecc_uncorrected)
);
