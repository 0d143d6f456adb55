// Detection line buffer assertions

module sfr_detect_line_checker
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   sched_head_purge,
  input logic                   input_line_valid,
  input logic                   cell_fresh,
  input logic                   cell_starts,
  input logic [1:0]             desc_count_q,
  input logic [LINE_BANKS-1:0][LINE_PTR_W-1:0] wr_ptr_q,
  input logic [LINE_BANKS-1:0][LINE_PTR_W-1:0] free_ptr_q,
  input logic                   line_ram_wr_en,
  input logic                   pick_line_take,
  input logic                   line_pick_ready
);

  default clocking cb @(posedge clk);
  endclocking

  // Assertions sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Held rows never exceed a bank, so no arriving row overwrites a held one
  for (genvar b = 0; b < LINE_BANKS; b++) begin : g_bank
    logic [LINE_PTR_W-1:0] held;

    assign held = wr_ptr_q[b] - free_ptr_q[b];

    a_held: assert property (32'(held) <= BANK_WORDS);
  end

  // At most two frames, one per slot
  a_desc_count: assert property (desc_count_q <= 2'd2);

  // A fresh cell is never discarded outside a purge
  a_cell_kept: assert property (
    input_line_valid && cell_fresh && !sched_head_purge |-> line_ram_wr_en);

  // A third frame never starts while two are held
  a_third_frame: assert property (
    input_line_valid && cell_fresh && cell_starts && !sched_head_purge |-> desc_count_q != 2'd2);

  // Rows are taken only when offered
  a_take: assert property (pick_line_take |-> line_pick_ready);

endmodule

bind sfr_detect_line sfr_detect_line_checker u_sfr_detect_line_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .sched_head_purge (sched_head_purge),
  .input_line_valid (input_line_valid),
  .cell_fresh       (cell_fresh),
  .cell_starts      (cell_starts),
  .desc_count_q     (desc_count_q),
  .wr_ptr_q         (wr_ptr_q),
  .free_ptr_q       (free_ptr_q),
  .line_ram_wr_en   (line_ram_wr_en),
  .pick_line_take   (pick_line_take),
  .line_pick_ready  (line_pick_ready)
);
