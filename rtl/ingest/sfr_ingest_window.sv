// Ingest range window table

module sfr_ingest_window
  import sfr_pkg::*;
  import sfr_ingest_pkg::*;
#(
  parameter int  HEAD_ID        = 0,
  parameter int  RANGE_FFT_SIZE = RANGE_FFT_MAX,
  localparam int WIN_DEPTH      = 2 * RANGE_FFT_SIZE / LANES,
  localparam int WIN_ADDR_W     = $clog2(WIN_DEPTH)
) (
  input  logic                           clk,
  input  logic                           rst_n,

  // Table writes, decoded for this head
  input  logic                           tbl_wr_valid,
  input  logic                           tbl_wr_bank,
  input  logic [TBL_ADDR_W-1:0]          tbl_wr_addr,
  input  logic [WINDOW_W-1:0]            tbl_wr_data,

  // One coefficient per lane for every buffer read
  input  logic                           egress_head_rd_en,
  input  logic                           egress_head_win_bank,
  input  logic [7:0]                     egress_head_win_index,
  output logic [LANES-1:0][WINDOW_W-1:0] head_egress_win_data,

  // RAM error injection and reports, one per lane
  input  sfr_ecc_ctl_t                   ctrl_head_ecc,
  output sfr_ecc_evt_t [LANES-1:0]       head_ctrl_window_ecc
);

  logic                  win_wr_en_q;
  logic                  win_wr_bank_q;
  logic [TBL_ADDR_W-1:0] win_wr_addr_q;
  logic [WINDOW_W-1:0]   win_wr_data_q;
  sfr_ecc_flip_t [LANES-1:0] win_inject;
  logic [LANES-1:0]      win_corrected;
  logic [LANES-1:0]      win_uncorrected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_wr_en_q <= 1'b0;
    end else begin
      win_wr_en_q <= tbl_wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (tbl_wr_valid) begin
      win_wr_bank_q <= tbl_wr_bank;
      win_wr_addr_q <= tbl_wr_addr;
      win_wr_data_q <= tbl_wr_data;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_window
    sfr_ram_1r1w #(
      .WIDTH        (WINDOW_W),
      .DEPTH        (WIN_DEPTH),
      .READ_LATENCY (2)
    ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (win_wr_en_q && (win_wr_addr_q[1:0] == 2'(lane))),
      .wr_addr         (WIN_ADDR_W'({win_wr_bank_q, win_wr_addr_q[TBL_ADDR_W-1:2]})),
      .wr_data         (win_wr_data_q),
      .rd_en           (egress_head_rd_en),
      .rd_addr         (WIN_ADDR_W'({egress_head_win_bank, egress_head_win_index})),
      .rd_data         (head_egress_win_data[lane]),
      .ecc_inject      (win_inject[lane]),
      .ecc_corrected   (win_corrected[lane]),
      .ecc_uncorrected (win_uncorrected[lane])
    );

    sfr_ram_ecc_tap #(
      .DEPTH        (WIN_DEPTH),
      .READ_LATENCY (2),
      .RAM_INDEX    (ECC_RAM_INGEST_WINDOW),
      .OWNER_HEAD   (HEAD_ID)
    ) u_window_ecc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_ecc_control    (ctrl_head_ecc),
      .wr_en               (win_wr_en_q && (win_wr_addr_q[1:0] == 2'(lane))),
      .wr_addr             (WIN_ADDR_W'({win_wr_bank_q, win_wr_addr_q[TBL_ADDR_W-1:2]})),
      .rd_en               (egress_head_rd_en),
      .rd_addr             (WIN_ADDR_W'({egress_head_win_bank, egress_head_win_index})),
      .rd_written          (1'b1),
      .tap_ram_inject      (win_inject[lane]),
      .ram_tap_corrected   (win_corrected[lane]),
      .ram_tap_uncorrected (win_uncorrected[lane]),
      .tap_ctrl_event      (head_ctrl_window_ecc[lane])
    );
  end

endmodule
