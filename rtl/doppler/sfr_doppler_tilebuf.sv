// Doppler tile buffers

module sfr_doppler_tilebuf
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int TILE_SIZE = TILE_SAMPLES
) (
  input  logic                                clk,
  input  logic                                rst_n,

  // Read data beats in tile order
  input  logic                                wr_valid,
  input  logic                                wr_buffer,
  input  logic [ROW_W-1:0]                    wr_chirp,
  input  logic [COLS_W-1:0]                   wr_col,
  input  logic [COLS_W-1:0]                   wr_cols,
  input  logic [2:0]                          wr_row_log2,
  input  sfr_cplx16_t [SAMPLES_PER_BEAT-1:0]  wr_data,

  // Four chirps of one column
  input  logic                                rd_valid,
  input  logic                                rd_buffer,
  input  logic [TPOS_W-1:0]                   rd_beat,
  input  logic [COLS_W-1:0]                   rd_col,
  input  logic [2:0]                          rd_row_log2,
  output sfr_cplx16_t [LANES-1:0]             rd_data,

  input  sfr_ecc_ctl_t                        ctrl_tilebuf_ecc,
  output sfr_ecc_evt_t [2*LANES*SAMPLES_PER_BEAT-1:0] tilebuf_ctrl_ecc
);

  localparam int NUM_BUFFERS = 2;
  localparam int NUM_LANES = SAMPLES_PER_BEAT;
  localparam int BANK_DEPTH = TILE_SIZE / (LANES * NUM_LANES);
  localparam int ADDR_W = $clog2(BANK_DEPTH);
  localparam int LANE_W = $clog2(NUM_LANES);

  // Write stage
  logic                               wr_valid_s1;
  logic                               wr_buffer_s1;
  logic [1:0]                         wr_bank_a_s1;
  logic [1:0]                         wr_bank_b_s1;
  logic [LANE_W-1:0]                  wr_col_low_s1;
  logic [3:0]                         wr_count_a_s1;
  logic [ADDR_W-1:0]                  wr_addr_a_s1;
  logic [ADDR_W-1:0]                  wr_addr_a_next_s1;
  logic [ADDR_W-1:0]                  wr_addr_b_s1;
  sfr_cplx16_t [NUM_LANES-1:0]        wr_data_s1;

  logic [COLS_W-1:0]                  wr_remain;
  logic [ROW_W-1:0]                   wr_chirp_next;

  logic [NUM_BUFFERS-1:0][LANES-1:0][NUM_LANES-1:0]             ram_wr_en;
  logic [LANES-1:0][NUM_LANES-1:0][ADDR_W-1:0]                  ram_wr_addr;
  sfr_cplx16_t [LANES-1:0][NUM_LANES-1:0]                       ram_wr_data;
  logic [NUM_BUFFERS-1:0][LANES-1:0][NUM_LANES-1:0]             ram_rd_en;
  logic [ADDR_W-1:0]                                            ram_rd_addr;
  sfr_cplx16_t [NUM_BUFFERS-1:0][LANES-1:0][NUM_LANES-1:0]      ram_rd_data;

  logic [1:0]                         rd_select_s1;
  logic [1:0]                         rd_select_s2;
  logic [LANE_W-1:0]                  rd_lane_s1;
  logic [LANE_W-1:0]                  rd_lane_s2;
  logic [NUM_BUFFERS-1:0]             rd_buffer_s1;
  logic [NUM_BUFFERS-1:0]             rd_buffer_s2;
  sfr_cplx16_t [LANES-1:0]            rd_data_q;

  assign wr_remain     = wr_cols - wr_col;
  assign wr_chirp_next = wr_chirp + 1'b1;

  // Split the beat between its chirp row and the next
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_s1 <= 1'b0;
    end else begin
      wr_valid_s1 <= wr_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) begin
      wr_buffer_s1      <= wr_buffer;
      wr_bank_a_s1      <= wr_chirp[1:0];
      wr_bank_b_s1      <= wr_chirp_next[1:0];
      wr_col_low_s1     <= wr_col[LANE_W-1:0];
      wr_count_a_s1     <= (wr_remain > COLS_W'(NUM_LANES)) ? 4'(NUM_LANES) : wr_remain[3:0];
      wr_addr_a_s1      <= ADDR_W'((wr_chirp >> 2) << wr_row_log2) + ADDR_W'(wr_col >> LANE_W);
      wr_addr_a_next_s1 <= ADDR_W'((wr_chirp >> 2) << wr_row_log2) + ADDR_W'(wr_col >> LANE_W) + 1'b1;
      wr_addr_b_s1      <= ADDR_W'((wr_chirp_next >> 2) << wr_row_log2);
      wr_data_s1        <= wr_data;
    end
  end

  // Route every sample to its chirp bank and column lane
  always_comb begin
    ram_wr_en   = '0;
    ram_wr_addr = '0;
    ram_wr_data = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [LANE_W-1:0] index_a;
      logic [3:0]        index_b;
      index_a = LANE_W'(lane) - wr_col_low_s1;
      index_b = 4'(lane) + wr_count_a_s1;
      for (int bank = 0; bank < LANES; bank++) begin
        if (wr_bank_a_s1 == 2'(bank) && 4'(index_a) < wr_count_a_s1) begin
          ram_wr_en[wr_buffer_s1][bank][lane] = wr_valid_s1;
          ram_wr_addr[bank][lane] = (LANE_W'(lane) < wr_col_low_s1) ? wr_addr_a_next_s1 : wr_addr_a_s1;
          ram_wr_data[bank][lane] = wr_data_s1[index_a];
        end else if (wr_bank_b_s1 == 2'(bank) && index_b < 4'(NUM_LANES)) begin
          ram_wr_en[wr_buffer_s1][bank][lane] = wr_valid_s1;
          ram_wr_addr[bank][lane] = wr_addr_b_s1;
          ram_wr_data[bank][lane] = wr_data_s1[index_b[LANE_W-1:0]];
        end
      end
    end
  end

  // Read the column lane of all four chirp banks
  assign ram_rd_addr = ADDR_W'(rd_beat << rd_row_log2) | ADDR_W'(rd_col >> LANE_W);

  always_comb begin
    ram_rd_en = '0;
    for (int bank = 0; bank < LANES; bank++) begin
      ram_rd_en[rd_buffer][bank][rd_col[LANE_W-1:0]] = rd_valid;
    end
  end

  for (genvar buffer = 0; buffer < NUM_BUFFERS; buffer++) begin : g_buffer
    for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
      for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
        sfr_ecc_flip_t ecc_inject;
        logic ecc_corrected;
        logic ecc_uncorrected;

        sfr_ram_1r1w #(
          .WIDTH        (2 * SAMPLE_W),
          .DEPTH        (BANK_DEPTH),
          .READ_LATENCY (2)
        ) u_ram (
          .clk             (clk),
          .rst_n           (rst_n),
          .wr_en           (ram_wr_en[buffer][bank][lane]),
          .wr_addr         (ram_wr_addr[bank][lane]),
          .wr_data         (ram_wr_data[bank][lane]),
          .rd_en           (ram_rd_en[buffer][bank][lane]),
          .rd_addr         (ram_rd_addr),
          .rd_data         (ram_rd_data[buffer][bank][lane]),
          .ecc_inject      (ecc_inject),
          .ecc_corrected   (ecc_corrected),
          .ecc_uncorrected (ecc_uncorrected)
        );

        sfr_ram_ecc_tap #(
          .DEPTH        (BANK_DEPTH),
          .READ_LATENCY (2),
          .RAM_INDEX    (ECC_RAM_DOPPLER_TILE)
        ) u_ram_ecc (
          .clk                 (clk),
          .rst_n               (rst_n),
          .ctrl_ecc_control    (ctrl_tilebuf_ecc),
          .wr_en               (ram_wr_en[buffer][bank][lane]),
          .wr_addr             (ram_wr_addr[bank][lane]),
          .rd_en               (ram_rd_en[buffer][bank][lane]),
          .rd_addr             (ram_rd_addr),
          .rd_written          (1'b1),
          .tap_ram_inject      (ecc_inject),
          .ram_tap_corrected   (ecc_corrected),
          .ram_tap_uncorrected (ecc_uncorrected),
          .tap_ctrl_event      (tilebuf_ctrl_ecc[(buffer * LANES + bank) * NUM_LANES + lane])
        );
      end
    end
  end

  // Select the lane two cycles later
  always_ff @(posedge clk) begin
    rd_lane_s1   <= rd_col[LANE_W-1:0];
    rd_lane_s2   <= rd_lane_s1;
    rd_buffer_s1 <= NUM_BUFFERS'(rd_buffer);
    rd_buffer_s2 <= rd_buffer_s1;
    rd_select_s1 <= {rd_valid, rd_buffer};
    rd_select_s2 <= rd_select_s1;
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < LANES; bank++) begin
      rd_data_q[bank] <= ram_rd_data[rd_select_s2[0]][bank][rd_lane_s2];
    end
  end

  assign rd_data = rd_data_q;

  logic unused_ok;
  assign unused_ok = ^{rd_buffer_s2, rd_select_s2[1]};

endmodule
