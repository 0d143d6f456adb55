// Doppler spectrum ring

module sfr_doppler_xbuf
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int  DEPTH  = TILE_SAMPLES / SAMPLES_PER_BEAT,
  localparam int ADDR_W = $clog2(DEPTH)
) (
  input  logic                                clk,
  input  logic                                rst_n,

  // One column beat of one receive channel
  input  logic                                wr_valid,
  input  logic [ADDR_W-1:0]                   wr_base,
  input  logic [3:0]                          wr_rx,
  input  logic [TPOS_W-1:0]                   wr_beat,
  input  logic [2:0]                          wr_rx_log2,
  input  sfr_cplx16_t [LANES-1:0]             wr_data,

  // Up to eight receive channels of one position
  input  logic                                rd_valid,
  input  logic [ADDR_W-1:0]                   rd_base,
  input  logic                                rd_group,
  input  logic [TPOS_W-1:0]                   rd_beat,
  input  logic [1:0]                          rd_lane,
  input  logic [2:0]                          rd_rx_log2,
  output sfr_cplx16_t [SAMPLES_PER_BEAT-1:0]  rd_data
);

  localparam int NUM_BANKS = SAMPLES_PER_BEAT;
  localparam int BANK_W    = $clog2(NUM_BANKS);

  logic [NUM_BANKS-1:0]                    ram_wr_en;
  logic [NUM_BANKS-1:0][ADDR_W-1:0]        ram_wr_addr;
  sfr_cplx16_t [NUM_BANKS-1:0]             ram_wr_data;
  logic [NUM_BANKS-1:0]                    ram_rd_en;
  logic [NUM_BANKS-1:0][ADDR_W-1:0]        ram_rd_addr;
  sfr_cplx16_t [NUM_BANKS-1:0]             ram_rd_data;

  logic                                    wide_s1;
  logic                                    wide_s2;
  logic [1:0]                              lane_s1;
  logic [1:0]                              lane_s2;
  logic                                    parity_s1;
  logic                                    parity_s2;
  sfr_cplx16_t [SAMPLES_PER_BEAT-1:0]      rd_data_q;

  // Place a beat, four lanes into four different banks
  always_comb begin
    ram_wr_en   = '0;
    ram_wr_addr = '0;
    ram_wr_data = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [BANK_W-1:0] bank;
      logic [ADDR_W-1:0] local_addr;
      if (wr_rx_log2 >= 3'd3) begin
        bank       = BANK_W'(wr_rx) + BANK_W'(lane);
        local_addr = (ADDR_W'(wr_beat) << (wr_rx_log2 - 3'd1))
                   | (ADDR_W'(lane) << (wr_rx_log2 - 3'd3))
                   | ADDR_W'(wr_rx >> 3);
      end else begin
        bank       = {wr_beat[0], 2'(wr_rx[1:0] + 2'(lane))};
        local_addr = (ADDR_W'(wr_beat >> 1) << wr_rx_log2) | ADDR_W'(wr_rx[1:0]);
      end
      ram_wr_en[bank]   = wr_valid;
      ram_wr_addr[bank] = wr_base + local_addr;
      ram_wr_data[bank] = wr_data[lane];
    end
  end

  // Read one position of a group of receive channels
  always_comb begin
    ram_rd_en   = '0;
    ram_rd_addr = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      logic [1:0] channel;
      channel = 2'(bank) - rd_lane;
      if (rd_rx_log2 >= 3'd3) begin
        ram_rd_en[bank]   = rd_valid;
        ram_rd_addr[bank] = rd_base + ((ADDR_W'(rd_beat) << (rd_rx_log2 - 3'd1))
                          | (ADDR_W'(rd_lane) << (rd_rx_log2 - 3'd3))
                          | ADDR_W'(rd_group));
      end else begin
        ram_rd_en[bank]   = rd_valid && ((bank >= 4) == rd_beat[0]);
        ram_rd_addr[bank] = rd_base + ((ADDR_W'(rd_beat >> 1) << rd_rx_log2) | ADDR_W'(channel));
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic unused_ecc;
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
      .ecc_inject      (2'b00),
      .ecc_corrected   (ecc_corrected),
      .ecc_uncorrected (ecc_uncorrected)
    );

    assign unused_ecc = ecc_corrected | ecc_uncorrected;
  end

  // Undo the bank rotation
  always_ff @(posedge clk) begin
    wide_s1   <= (rd_rx_log2 >= 3'd3);
    wide_s2   <= wide_s1;
    lane_s1   <= rd_lane;
    lane_s2   <= lane_s1;
    parity_s1 <= rd_beat[0];
    parity_s2 <= parity_s1;
  end

  always_ff @(posedge clk) begin
    for (int channel = 0; channel < SAMPLES_PER_BEAT; channel++) begin
      if (wide_s2) begin
        rd_data_q[channel] <= ram_rd_data[BANK_W'(channel) + BANK_W'(lane_s2)];
      end else if (channel < 4) begin
        rd_data_q[channel] <= ram_rd_data[{parity_s2, 2'(2'(channel) + lane_s2)}];
      end else begin
        rd_data_q[channel] <= '0;
      end
    end
  end

  assign rd_data = rd_data_q;

endmodule
