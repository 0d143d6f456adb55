// Doppler column output, rounding and band power accumulation

module sfr_doppler_colout
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int DOPPLER_FFT_SIZE = DOPPLER_FFT_MAX,
  parameter int XRING_ADDR_W     = 11,
  parameter int PRING_ADDR_W     = 9,
  localparam int FFT_LOG2        = $clog2(DOPPLER_FFT_SIZE)
) (
  input  logic                                    clk,
  input  logic                                    rst_n,

  // Transform output
  input  logic                                    fft_out_valid,
  input  logic                                    fft_out_first,
  input  logic                                    fft_out_last,
  input  sfr_cplx_fft_t [LANES-1:0]               fft_out_data,
  input  logic [FFT_LOG2-1:0]                     fft_out_sat,

  // Bin table and contexts
  input  sfr_dop_bin_t [BIN_TABLE_DEPTH-1:0]      bin_table,
  input  logic [CTX_NUM-1:0]                      ctx_abandon,
  input  sfr_dop_tile_t [CTX_NUM-1:0]             ctx_tile,

  // Spectrum buffer write port
  output logic                                    colout_xbuf_valid,
  output logic [XRING_ADDR_W-1:0]                 colout_xbuf_base,
  output logic [3:0]                              colout_xbuf_rx,
  output logic [XRING_BANK_W-1:0]                 colout_xbuf_rx_bank,
  output logic [TPOS_W-1:0]                       colout_xbuf_beat,
  output logic [3:0]                              colout_xbuf_chirp_log2,
  output sfr_cplx16_t [LANES-1:0]                 colout_xbuf_data,

  // Band power ring write port
  output logic                                    colout_pring_valid,
  output logic [PRING_ADDR_W-1:0]                 colout_pring_addr,
  output logic [LANES-1:0][PSUM_W-1:0]            colout_pring_data,

  // Completed bins and saturation
  output logic                                    colout_bin_done,
  output logic                                    colout_sat_valid,
  output sfr_sat_evt_t                            colout_sat,

  input  sfr_ecc_ctl_t                            ctrl_colout_ecc,
  output sfr_ecc_evt_t [LANES-1:0]                colout_ctrl_ecc
);

  localparam int ACC_DEPTH = DOPPLER_FFT_SIZE / LANES;
  localparam int ACC_ADDR_W = $clog2(ACC_DEPTH);

  // Bin cursor
  logic [BIN_SEQ_W-1:0]     seq_q;
  logic [4:0]               rx_q;
  logic [TPOS_W-1:0]        beat_q;
  logic [XRING_ADDR_W-1:0]  xring_ptr_q;
  logic [PRING_ADDR_W-1:0]  pring_ptr_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields of the bin and tile are needed here
  sfr_dop_bin_t             bin;
  sfr_dop_tile_t            tile;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TPOS_W-1:0]        beat;
  logic                     bin_end;

  // Pipeline registers
  logic                             valid_s1;
  logic                             valid_s2;
  logic                             valid_s3;
  logic                             valid_s4;
  logic                             valid_s5;
  logic                             rx_first_s1;
  logic                             rx_last_s1;
  logic                             bin_end_s1;
  logic                             tile_end_s1;
  logic [CTX_W-1:0]                 ctx_s1;
  logic [TPOS_W-1:0]                beat_s1;
  logic [3:0]                       rx_s1;
  logic [XRING_BANK_W-1:0]          rx_bank_s1;
  logic [3:0]                       chirp_log2_s1;
  logic [XRING_ADDR_W-1:0]          xring_base_s1;
  logic [PRING_ADDR_W-1:0]          pring_base_s1;
  logic                             last_s1;
  logic [FFT_LOG2-1:0]              fft_sat_s1;
  logic [LANES-1:0]                 round_sat_s1;
  sfr_cplx16_t [LANES-1:0]          spectrum_s1;
  sfr_tag_t                         tag_s1;

  logic [4:2]                       rx_first_q;
  logic [5:2]                       rx_last_q;
  logic [5:2]                       bin_end_q;
  logic [5:2][TPOS_W-1:0]           beat_q_pipe;
  logic [5:2][PRING_ADDR_W-1:0]     pring_base_q;
  logic [LANES-1:0][1:0][POWER1_W-1:0] square_s2;
  logic [LANES-1:0][1:0][POWER1_W-1:0] square_s3;
  logic [LANES-1:0][POWER1_W-1:0]   power_s4;
  logic [LANES-1:0][PSUM_W-1:0]     sum_s5;
  logic [LANES-1:0][PSUM_W-1:0]     acc_rd_data;
  logic                             bin_done_q;

  logic [10:0]                      tile_sat_q;
  logic [10:0]                      tile_sat;
  logic                             sat_valid_q;
  sfr_sat_evt_t                     sat_q;

  assign bin     = bin_table[seq_q];
  assign tile    = ctx_tile[bin.ctx];
  assign beat    = fft_out_first ? '0 : beat_q;
  assign bin_end = fft_out_last && (rx_q == tile.num_rx - 5'd1);

  // Follow bins and columns in transform order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q       <= '0;
      rx_q        <= '0;
      beat_q      <= '0;
      xring_ptr_q <= '0;
      pring_ptr_q <= '0;
    end else if (fft_out_valid) begin
      beat_q <= beat + 1'b1;
      if (fft_out_last) begin
        rx_q <= bin_end ? '0 : rx_q + 1'b1;
      end
      if (bin_end) begin
        seq_q       <= seq_q + 1'b1;
        xring_ptr_q <= xring_ptr_q + (XRING_ADDR_W'(1) << (4'(tile.rx_log2) + tile.chirp_log2 - 4'd4));
        pring_ptr_q <= pring_ptr_q + (PRING_ADDR_W'(1) << (tile.chirp_log2 - 4'd2));
      end
    end
  end

  // Round the spectrum to 16 bits
  function automatic logic [SAMPLE_W:0] spectrum_round(input logic signed [FFT_DATA_W-1:0] value);
    logic signed [FFT_DATA_W:0] shifted;
    shifted = ((FFT_DATA_W + 1)'(value) + (FFT_DATA_W + 1)'(8)) >>> 4;
    if (shifted > (FFT_DATA_W + 1)'(32767)) begin
      return {1'b1, 16'sd32767};
    end
    if (shifted < -(FFT_DATA_W + 1)'(32768)) begin
      return {1'b1, -16'sd32768};
    end
    return {1'b0, shifted[SAMPLE_W-1:0]};
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      valid_s5 <= 1'b0;
    end else begin
      valid_s1 <= fft_out_valid;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      valid_s5 <= valid_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (fft_out_valid) begin
      rx_first_s1   <= (rx_q == '0);
      rx_last_s1    <= (rx_q == tile.num_rx - 5'd1);
      bin_end_s1    <= bin_end;
      tile_end_s1   <= bin_end && bin.bin_last;
      ctx_s1        <= bin.ctx;
      beat_s1       <= beat;
      rx_s1         <= rx_q[3:0];
      rx_bank_s1    <= sfr_dop_rx_bank(rx_q[3:0], tile.vc_pair, tile.band_log2);
      chirp_log2_s1 <= tile.chirp_log2;
      xring_base_s1 <= xring_ptr_q;
      pring_base_s1 <= pring_ptr_q;
      last_s1       <= fft_out_last;
      fft_sat_s1    <= fft_out_sat;
      tag_s1        <= tile.tag;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [SAMPLE_W:0] rounded_re;
        logic [SAMPLE_W:0] rounded_im;
        rounded_re = spectrum_round(fft_out_data[lane].re);
        rounded_im = spectrum_round(fft_out_data[lane].im);
        spectrum_s1[lane].re <= rounded_re[SAMPLE_W-1:0];
        spectrum_s1[lane].im <= rounded_im[SAMPLE_W-1:0];
        round_sat_s1[lane]   <= rounded_re[SAMPLE_W] | rounded_im[SAMPLE_W];
      end
    end
  end

  // Spectrum into the ring
  assign colout_xbuf_valid   = valid_s1;
  assign colout_xbuf_base    = xring_base_s1;
  assign colout_xbuf_rx      = rx_s1;
  assign colout_xbuf_rx_bank    = rx_bank_s1;
  assign colout_xbuf_beat       = beat_s1;
  assign colout_xbuf_chirp_log2 = chirp_log2_s1;
  assign colout_xbuf_data    = spectrum_s1;

  // Carry the column position to the accumulator
  always_ff @(posedge clk) begin
    rx_first_q   <= {rx_first_q[3:2], rx_first_s1};
    rx_last_q    <= {rx_last_q[4:2], rx_last_s1};
    bin_end_q    <= {bin_end_q[4:2], bin_end_s1 && valid_s1 && last_s1};
    beat_q_pipe  <= {beat_q_pipe[4:2], beat_s1};
    pring_base_q <= {pring_base_q[4:2], pring_base_s1};
  end

  // Squares, two register stages
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      square_s2[lane][0] <= POWER1_W'(spectrum_s1[lane].re * spectrum_s1[lane].re);
      square_s2[lane][1] <= POWER1_W'(spectrum_s1[lane].im * spectrum_s1[lane].im);
    end
    square_s3 <= square_s2;
    for (int lane = 0; lane < LANES; lane++) begin
      power_s4[lane] <= square_s3[lane][0] + square_s3[lane][1];
    end
  end

  // Accumulate over receive channels, the last channel goes to the power ring
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      sum_s5[lane] <= (rx_first_q[4] ? '0 : acc_rd_data[lane]) + PSUM_W'(power_s4[lane]);
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_acc
    sfr_ecc_flip_t ecc_inject;
    logic ecc_corrected;
    logic ecc_uncorrected;

    sfr_ram_1r1w #(
      .WIDTH        (PSUM_W),
      .DEPTH        (ACC_DEPTH),
      .READ_LATENCY (2)
    ) u_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (valid_s5 && !rx_last_q[5]),
      .wr_addr         (ACC_ADDR_W'(beat_q_pipe[5])),
      .wr_data         (sum_s5[lane]),
      .rd_en           (valid_s2),
      .rd_addr         (ACC_ADDR_W'(beat_q_pipe[2])),
      .rd_data         (acc_rd_data[lane]),
      .ecc_inject      (ecc_inject),
      .ecc_corrected   (ecc_corrected),
      .ecc_uncorrected (ecc_uncorrected)
    );

    // Report only reads that are added in, the first receiver's read finds no sum yet
    sfr_ram_ecc_tap #(
      .DEPTH        (ACC_DEPTH),
      .READ_LATENCY (2),
      .RAM_INDEX    (ECC_RAM_DOPPLER_ACCUM)
    ) u_ram_ecc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_ecc_control    (ctrl_colout_ecc),
      .wr_en               (valid_s5 && !rx_last_q[5]),
      .wr_addr             (ACC_ADDR_W'(beat_q_pipe[5])),
      .rd_en               (valid_s2),
      .rd_addr             (ACC_ADDR_W'(beat_q_pipe[2])),
      .rd_written          (!rx_first_q[2]),
      .tap_ram_inject      (ecc_inject),
      .ram_tap_corrected   (ecc_corrected),
      .ram_tap_uncorrected (ecc_uncorrected),
      .tap_ctrl_event      (colout_ctrl_ecc[lane])
    );
  end

  assign colout_pring_valid = valid_s5 && rx_last_q[5];
  assign colout_pring_addr  = pring_base_q[5] + PRING_ADDR_W'(beat_q_pipe[5]);
  assign colout_pring_data  = sum_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_done_q <= 1'b0;
    end else begin
      bin_done_q <= valid_s5 && bin_end_q[5];
    end
  end

  assign colout_bin_done = bin_done_q;

  // Collect saturation flags of the tile
  always_comb begin
    tile_sat = tile_sat_q;
    if (valid_s1) begin
      tile_sat[10] = tile_sat_q[10] | (|round_sat_s1);
      if (last_s1) begin
        tile_sat[FFT_LOG2-1:0] = tile_sat_q[FFT_LOG2-1:0] | fft_sat_s1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_sat_q  <= '0;
      sat_valid_q <= 1'b0;
      sat_q       <= '0;
    end else begin
      sat_valid_q <= 1'b0;
      if (valid_s1 && tile_end_s1 && last_s1) begin
        tile_sat_q  <= '0;
        sat_valid_q <= (tile_sat != '0) && !ctx_abandon[ctx_s1];
        sat_q.tag    <= tag_s1;
        sat_q.stages <= tile_sat;
      end else begin
        tile_sat_q <= tile_sat;
      end
    end
  end

  assign colout_sat_valid = sat_valid_q;
  assign colout_sat       = sat_q;

endmodule
