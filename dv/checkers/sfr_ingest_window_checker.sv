// Ingest range window checker

module sfr_ingest_window_checker
  import sfr_pkg::*;
#(
  parameter int  RANGE_FFT_SIZE = RANGE_FFT_MAX,
  localparam int BANK_WORDS     = RANGE_FFT_SIZE / LANES,
  localparam int ADDR_W         = $clog2(2 * BANK_WORDS)
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic                  tbl_wr_valid,
  input logic                  tbl_wr_bank,
  input logic [TBL_ADDR_W-1:0] tbl_wr_addr,
  input logic                  ram_wr_en,
  input logic                  ram_wr_bank,
  input logic [ADDR_W-1:0]     ram_wr_addr,
  input logic                  rd_en,
  input logic                  rd_bank,
  input logic [7:0]            rd_index,
  input logic [ADDR_W-1:0]     ram_rd_addr
);

  // Word of an entry or a read index in its own bank
  function automatic int word_of(input logic bank, input int index);
    return int'(bank) * BANK_WORDS + index;
  endfunction

  // A write reaches only a word of its own bank
  a_write_own_bank : assert property (@(posedge clk) disable iff (!rst_n)
    ram_wr_en |-> (ram_wr_addr[ADDR_W-1] == ram_wr_bank));

  // A held entry is written at its own word, and any other entry is ignored
  a_write_word : assert property (@(posedge clk) disable iff (!rst_n)
    tbl_wr_valid && (int'(tbl_wr_addr) < RANGE_FFT_SIZE)
    |=> ram_wr_en && (ram_wr_bank == $past(tbl_wr_bank))
        && (int'(ram_wr_addr) == word_of($past(tbl_wr_bank), int'($past(tbl_wr_addr)) / LANES)));

  a_write_unheld_ignored : assert property (@(posedge clk) disable iff (!rst_n)
    tbl_wr_valid && (int'(tbl_wr_addr) >= RANGE_FFT_SIZE) |=> !ram_wr_en);

  a_write_requested : assert property (@(posedge clk) disable iff (!rst_n)
    ram_wr_en |-> $past(tbl_wr_valid));

  // A read stays in the snapshot's bank and inside the build's range size
  a_read_own_bank : assert property (@(posedge clk) disable iff (!rst_n)
    rd_en |-> (ram_rd_addr[ADDR_W-1] == rd_bank));

  a_read_word : assert property (@(posedge clk) disable iff (!rst_n)
    rd_en |-> (int'(rd_index) < BANK_WORDS) && (int'(ram_rd_addr) == word_of(rd_bank, int'(rd_index))));

  c_write_bank_1 : cover property (@(posedge clk) disable iff (!rst_n)
    ram_wr_en && ram_wr_bank);

  c_read_bank_1 : cover property (@(posedge clk) disable iff (!rst_n)
    rd_en && rd_bank);

endmodule

bind sfr_ingest_window sfr_ingest_window_checker #(
  .RANGE_FFT_SIZE (RANGE_FFT_SIZE)
) u_sfr_ingest_window_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .tbl_wr_valid (tbl_wr_valid),
  .tbl_wr_bank  (tbl_wr_bank),
  .tbl_wr_addr  (tbl_wr_addr),
  .ram_wr_en    (win_wr_en_q),
  .ram_wr_bank  (win_wr_bank_q),
  .ram_wr_addr  (win_wr_addr),
  .rd_en        (egress_head_rd_en),
  .rd_bank      (egress_head_win_bank),
  .rd_index     (egress_head_win_index),
  .ram_rd_addr  (win_rd_addr)
);
