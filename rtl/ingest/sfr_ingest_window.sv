// Ingest range window table

module sfr_ingest_window
  import sfr_pkg::*;
  import sfr_ingest_pkg::*;
#(
  parameter int  HEAD_ID        = 0,
  parameter int  RANGE_FFT_SIZE = RANGE_FFT_MAX,
  localparam int ENTRY_W        = $clog2(RANGE_FFT_SIZE),
  localparam int LANE_W         = $clog2(LANES),
  localparam int INDEX_W        = ENTRY_W - LANE_W,
  localparam int WIN_DEPTH      = 2 * RANGE_FFT_SIZE / LANES,
  localparam int WIN_ADDR_W     = INDEX_W + 1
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

  logic                      win_wr_in_range;
  logic                      win_wr_en_q;
  logic                      win_wr_bank_q;
  logic [ENTRY_W-1:0]        win_wr_entry_q;
  logic [WINDOW_W-1:0]       win_wr_data_q;
  logic [WIN_ADDR_W-1:0]     win_wr_addr;
  logic [WIN_ADDR_W-1:0]     win_rd_addr;
  sfr_ecc_flip_t [LANES-1:0] win_inject;
  logic [LANES-1:0]          win_corrected;
  logic [LANES-1:0]          win_uncorrected;

  // Ignore writes to entries at and above the build's range size
  assign win_wr_in_range = tbl_wr_valid && (32'(tbl_wr_addr) < RANGE_FFT_SIZE);

  // Register the table write
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_wr_en_q <= 1'b0;
    end else begin
      win_wr_en_q <= win_wr_in_range;
    end
  end

  always_ff @(posedge clk) begin
    if (win_wr_in_range) begin
      win_wr_bank_q  <= tbl_wr_bank;
      win_wr_entry_q <= tbl_wr_addr[ENTRY_W-1:0];
      win_wr_data_q  <= tbl_wr_data;
    end
  end

  // Place the bank bit above the build's index bits
  assign win_wr_addr = {win_wr_bank_q, win_wr_entry_q[ENTRY_W-1:LANE_W]};
  assign win_rd_addr = {egress_head_win_bank, egress_head_win_index[INDEX_W-1:0]};

  // Index bits above the build's range size are always zero
  if (INDEX_W < 8) begin : g_index_unused
    logic unused_index;
    assign unused_index = ^egress_head_win_index[7:INDEX_W];
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_window
    sfr_ram_1r1w #(
      .WIDTH        (WINDOW_W),
      .DEPTH        (WIN_DEPTH),
      .READ_LATENCY (2)
    ) u_window (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (win_wr_en_q && (win_wr_entry_q[LANE_W-1:0] == LANE_W'(lane))),
      .wr_addr         (win_wr_addr),
      .wr_data         (win_wr_data_q),
      .rd_en           (egress_head_rd_en),
      .rd_addr         (win_rd_addr),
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
      .wr_en               (win_wr_en_q && (win_wr_entry_q[LANE_W-1:0] == LANE_W'(lane))),
      .wr_addr             (win_wr_addr),
      .rd_en               (egress_head_rd_en),
      .rd_addr             (win_rd_addr),
      .rd_written          (1'b1),
      .tap_ram_inject      (win_inject[lane]),
      .ram_tap_corrected   (win_corrected[lane]),
      .ram_tap_uncorrected (win_uncorrected[lane]),
      .tap_ctrl_event      (head_ctrl_window_ecc[lane])
    );
  end

endmodule
