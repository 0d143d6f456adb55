// Doppler spectrum ring

module sfr_doppler_xbuf
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int  DEPTH  = TILE_SAMPLES / XRING_BANKS,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic                                    clk,
  input  logic                                    rst_n,

  // One column beat of one receive channel
  input  logic                                    wr_valid,
  input  logic [ADDR_W-1:0]                       wr_base,
  input  logic [3:0]                              wr_rx,
  input  logic [XRING_BANK_W-1:0]                 wr_rx_bank,
  input  logic [TPOS_W-1:0]                       wr_beat,
  input  logic [3:0]                              wr_chirp_log2,
  input  sfr_cplx16_t [LANES-1:0]                 wr_data,

  // Up to eight samples in eight different banks
  input  logic [VC_LANES-1:0]                     rd_valid,
  input  logic [VC_LANES-1:0][XRING_BANK_W-1:0]   rd_bank,
  input  logic [VC_LANES-1:0][ADDR_W-1:0]         rd_addr,
  output sfr_cplx16_t [VC_LANES-1:0]              rd_data,

  input  sfr_ecc_ctl_t                            ctrl_xbuf_ecc,
  output sfr_ecc_evt_t [XRING_BANKS-1:0]          xbuf_ctrl_ecc
);

  logic [XRING_BANKS-1:0]                  ram_wr_en;
  logic [XRING_BANKS-1:0][ADDR_W-1:0]      ram_wr_addr;
  sfr_cplx16_t [XRING_BANKS-1:0]           ram_wr_data;
  logic [XRING_BANKS-1:0]                  ram_rd_en;
  logic [XRING_BANKS-1:0][ADDR_W-1:0]      ram_rd_addr;
  sfr_cplx16_t [XRING_BANKS-1:0]           ram_rd_data;

  logic [VC_LANES-1:0][XRING_BANK_W-1:0]   bank_s1;
  logic [VC_LANES-1:0][XRING_BANK_W-1:0]   bank_s2;
  sfr_cplx16_t [VC_LANES-1:0]              rd_data_q;

  // Place a beat by spectrum bin q: bank is the top four bits of q plus the
  // channel offset, word is the channel and the low bits of q
  always_comb begin
    logic [ADDR_W-1:0] word;
    ram_wr_en   = '0;
    ram_wr_addr = '0;
    ram_wr_data = '0;
    word        = wr_base + (ADDR_W'(wr_rx) << (wr_chirp_log2 - 4'd4))
                + ADDR_W'(sfr_dop_bitrev(9'(wr_beat >> 2), wr_chirp_log2 - 4'd4));
    for (int lane = 0; lane < LANES; lane++) begin
      logic [XRING_BANK_W-1:0] bank;
      bank = {lane[0], lane[1], wr_beat[0], wr_beat[1]} + wr_rx_bank;
      ram_wr_en[bank]   = wr_valid;
      ram_wr_addr[bank] = word;
      ram_wr_data[bank] = wr_data[lane];
    end
  end

  // Route every read lane to its bank
  always_comb begin
    ram_rd_en   = '0;
    ram_rd_addr = '0;
    for (int bank = 0; bank < XRING_BANKS; bank++) begin
      for (int lane = 0; lane < VC_LANES; lane++) begin
        if (rd_valid[lane] && (rd_bank[lane] == XRING_BANK_W'(bank))) begin
          ram_rd_en[bank]   = 1'b1;
          ram_rd_addr[bank] = ram_rd_addr[bank] | rd_addr[lane];
        end
      end
    end
  end

  for (genvar bank = 0; bank < XRING_BANKS; bank++) begin : g_bank
    sfr_ecc_flip_t ecc_inject;
    logic ecc_corrected;
    logic ecc_uncorrected;

    sfr_ram_1r1w #(
      .WIDTH        (2 * SAMPLE_W),
      .DEPTH        (DEPTH),
      .READ_LATENCY (2)
    ) u_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (ram_wr_en[bank]),
      .wr_addr         (ram_wr_addr[bank]),
      .wr_data         (ram_wr_data[bank]),
      .rd_en           (ram_rd_en[bank]),
      .rd_addr         (ram_rd_addr[bank]),
      .rd_data         (ram_rd_data[bank]),
      .ecc_inject      (ecc_inject),
      .ecc_corrected   (ecc_corrected),
      .ecc_uncorrected (ecc_uncorrected)
    );

    sfr_ram_ecc_tap #(
      .DEPTH        (DEPTH),
      .READ_LATENCY (2),
      .RAM_INDEX    (ECC_RAM_DOPPLER_XBUF)
    ) u_ram_ecc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_ecc_control    (ctrl_xbuf_ecc),
      .wr_en               (ram_wr_en[bank]),
      .wr_addr             (ram_wr_addr[bank]),
      .rd_en               (ram_rd_en[bank]),
      .rd_addr             (ram_rd_addr[bank]),
      .rd_written          (1'b1),
      .tap_ram_inject      (ecc_inject),
      .ram_tap_corrected   (ecc_corrected),
      .ram_tap_uncorrected (ecc_uncorrected),
      .tap_ctrl_event      (xbuf_ctrl_ecc[bank])
    );
  end

  // Bring every bank's word back to its lane
  always_ff @(posedge clk) begin
    bank_s1 <= rd_bank;
    bank_s2 <= bank_s1;
    for (int lane = 0; lane < VC_LANES; lane++) begin
      rd_data_q[lane] <= ram_rd_data[bank_s2[lane]];
    end
  end

  assign rd_data = rd_data_q;

endmodule
