// FFT feedback delay line

module sfr_fft_delay
  import sfr_pkg::*;
#(
  parameter int WIDTH       = 32,
  parameter int DEPTH       = 4,
  parameter int RAM_MIN     = 8,
  localparam int COUNT_W    = (DEPTH > 0) ? $clog2(DEPTH + 1) : 1
) (
  input  logic             clk,
  input  logic             rst_n,
  input  logic [WIDTH-1:0] in_data,
  output logic [WIDTH-1:0] out_data,
  output logic             out_primed,
  input  sfr_ecc_ctl_t     ctrl_delay_ecc,
  output sfr_ecc_evt_t     delay_ctrl_ecc
);

  if (DEPTH == 0) begin : g_wire

    logic unused_ok;

    assign out_data       = in_data;
    assign out_primed     = 1'b1;
    assign delay_ctrl_ecc = '0;
    assign unused_ok      = ^{clk, rst_n, ctrl_delay_ecc};

  end else begin : g_delay

    logic [COUNT_W-1:0] fill_q;

    // Count cycles since reset until every entry has been written
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fill_q <= '0;
      end else if (fill_q != COUNT_W'(DEPTH)) begin
        fill_q <= fill_q + 1'b1;
      end
    end

    assign out_primed = (fill_q == COUNT_W'(DEPTH));

    if (DEPTH < RAM_MIN) begin : g_flops

      logic [WIDTH-1:0] shift_q[DEPTH];

      always_ff @(posedge clk) begin
        shift_q[0] <= in_data;
      end

      for (genvar tap = 1; tap < DEPTH; tap++) begin : g_tap
        always_ff @(posedge clk) begin
          shift_q[tap] <= shift_q[tap-1];
        end
      end

      logic unused_ok;

      assign out_data       = shift_q[DEPTH-1];
      assign delay_ctrl_ecc = '0;
      assign unused_ok      = ^ctrl_delay_ecc;

    end else begin : g_ram

      localparam int ADDR_W = $clog2(DEPTH);
      localparam int READ_LATENCY = 2;

      logic [ADDR_W-1:0] wr_addr_q;
      logic [ADDR_W-1:0] rd_addr_q;
      sfr_ecc_flip_t     ecc_inject;
      logic              ecc_corrected;
      logic              ecc_uncorrected;
      logic              read_written;

      // Read two entries ahead of the write pointer to cover the read latency
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_addr_q <= '0;
          rd_addr_q <= ADDR_W'(READ_LATENCY);
        end else begin
          wr_addr_q <= (wr_addr_q == ADDR_W'(DEPTH - 1)) ? '0 : wr_addr_q + 1'b1;
          rd_addr_q <= (rd_addr_q == ADDR_W'(DEPTH - 1)) ? '0 : rd_addr_q + 1'b1;
        end
      end

      sfr_ram_1r1w #(
        .WIDTH        (WIDTH),
        .DEPTH        (DEPTH),
        .READ_LATENCY (READ_LATENCY)
      ) u_ram (
        .clk             (clk),
        .rst_n           (rst_n),
        .wr_en           (1'b1),
        .wr_addr         (wr_addr_q),
        .wr_data         (in_data),
        .rd_en           (1'b1),
        .rd_addr         (rd_addr_q),
        .rd_data         (out_data),
        .ecc_inject      (ecc_inject),
        .ecc_corrected   (ecc_corrected),
        .ecc_uncorrected (ecc_uncorrected)
      );

      // Report reads only once the entry read has been written after reset
      assign read_written = (fill_q >= COUNT_W'(DEPTH - READ_LATENCY));

      sfr_ram_ecc_tap #(
        .DEPTH        (DEPTH),
        .READ_LATENCY (READ_LATENCY),
        .RAM_INDEX    (ECC_RAM_FFT_DELAY)
      ) u_ram_ecc (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ctrl_ecc_control    (ctrl_delay_ecc),
        .wr_en               (1'b1),
        .wr_addr             (wr_addr_q),
        .rd_en               (1'b1),
        .rd_addr             (rd_addr_q),
        .rd_written          (read_written),
        .tap_ram_inject      (ecc_inject),
        .ram_tap_corrected   (ecc_corrected),
        .ram_tap_uncorrected (ecc_uncorrected),
        .tap_ctrl_event      (delay_ctrl_ecc)
      );

    end

  end

endmodule
