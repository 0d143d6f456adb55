// Angle engine placement grid

module sfr_angle_grid
  import sfr_pkg::*;
  import sfr_angle_pkg::*;
(
  input  logic                          clk,
  input  logic                          rst_n,

  input  logic                          place_grid_clear,
  input  logic                          place_grid_clear_bank,
  input  logic                          place_grid_write0,
  input  logic                          place_grid_write1,
  input  sfr_angle_grid_write_t         place_grid_write,
  output logic [EL_FFT_MAX-1:0]         grid_place_rows,

  input  logic                          azimuth_grid_rd_en,
  input  logic                          azimuth_grid_rd_bank,
  input  logic [ROW_W-1:0]              azimuth_grid_rd_row,
  input  logic [AZ_BEAT_W-1:0]          azimuth_grid_rd_beat,
  output sfr_cplx_fft_t [LANES-1:0]     grid_azimuth_rd_data,

  input  sfr_ecc_ctl_t                  ctrl_grid_ecc,
  output sfr_ecc_evt_t [LANES-1:0]      grid_ctrl_ecc
);

  // Grid lanes by azimuth column modulo four
  logic [1:0][EL_FFT_MAX-1:0][AZ_FFT_MAX-1:0] occupied_q;
  logic [LANES-1:0]                           mask_s1;
  logic [LANES-1:0]                           mask_s2;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_grid
    logic                   lane_wr_en;
    logic [GRID_ADDR_W-1:0] lane_wr_addr;
    sfr_cplx_fft_t          lane_wr_data;
    sfr_cplx_fft_t          lane_rd_data;
    sfr_ecc_flip_t          grid_lane_inject;
    logic [1:0]             grid_lane_ecc;

    always_comb begin
      lane_wr_en   = 1'b0;
      lane_wr_addr = {place_grid_write.bank, place_grid_write.el0, place_grid_write.az0[AZ_W-1:2]};
      lane_wr_data = place_grid_write.value0;
      if (place_grid_write1 && (place_grid_write.az1[1:0] == 2'(lane))) begin
        lane_wr_en   = 1'b1;
        lane_wr_addr = {place_grid_write.bank, place_grid_write.el1, place_grid_write.az1[AZ_W-1:2]};
        lane_wr_data = place_grid_write.value1;
      end else if (place_grid_write0 && (place_grid_write.az0[1:0] == 2'(lane))) begin
        lane_wr_en = 1'b1;
      end
    end

    sfr_ram_1r1w #(
      .WIDTH        (2 * FFT_DATA_W),
      .DEPTH        (1 << GRID_ADDR_W),
      .READ_LATENCY (2)
    ) u_grid_lane (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (lane_wr_en),
      .wr_addr         (lane_wr_addr),
      .wr_data         (lane_wr_data),
      .rd_en           (azimuth_grid_rd_en),
      .rd_addr         ({azimuth_grid_rd_bank, azimuth_grid_rd_row, azimuth_grid_rd_beat}),
      .rd_data         (lane_rd_data),
      .ecc_inject      (grid_lane_inject),
      .ecc_corrected   (grid_lane_ecc[0]),
      .ecc_uncorrected (grid_lane_ecc[1])
    );

    assign grid_azimuth_rd_data[lane] = mask_s2[lane] ? lane_rd_data : '0;

    // Report only reads of occupied cells, the others were not written for this cell
    sfr_ram_ecc_tap #(
      .DEPTH        (1 << GRID_ADDR_W),
      .READ_LATENCY (2),
      .RAM_INDEX    (ECC_RAM_ANGLE_GRID)
    ) u_grid_lane_ecc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_ecc_control    (ctrl_grid_ecc),
      .wr_en               (lane_wr_en),
      .wr_addr             (lane_wr_addr),
      .rd_en               (azimuth_grid_rd_en),
      .rd_addr             ({azimuth_grid_rd_bank, azimuth_grid_rd_row, azimuth_grid_rd_beat}),
      .rd_written          (occupied_q[azimuth_grid_rd_bank][azimuth_grid_rd_row][LANES*azimuth_grid_rd_beat + lane]),
      .tap_ram_inject      (grid_lane_inject),
      .ram_tap_corrected   (grid_lane_ecc[0]),
      .ram_tap_uncorrected (grid_lane_ecc[1]),
      .tap_ctrl_event      (grid_ctrl_ecc[lane])
    );
  end

  // Occupancy of every grid position, cleared when a bank is taken
  logic [1:0][EL_FFT_MAX-1:0] rows_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      occupied_q <= '0;
      rows_q     <= '0;
    end else begin
      if (place_grid_clear) begin
        occupied_q[place_grid_clear_bank] <= '0;
        rows_q[place_grid_clear_bank]     <= '0;
      end
      if (place_grid_write0) begin
        occupied_q[place_grid_write.bank][place_grid_write.el0][place_grid_write.az0] <= 1'b1;
        rows_q[place_grid_write.bank][place_grid_write.el0]                     <= 1'b1;
      end
      if (place_grid_write1) begin
        occupied_q[place_grid_write.bank][place_grid_write.el1][place_grid_write.az1] <= 1'b1;
        rows_q[place_grid_write.bank][place_grid_write.el1]                     <= 1'b1;
      end
    end
  end

  always_comb begin
    grid_place_rows = rows_q[place_grid_write.bank];
    if (place_grid_write0) begin
      grid_place_rows[place_grid_write.el0] = 1'b1;
    end
    if (place_grid_write1) begin
      grid_place_rows[place_grid_write.el1] = 1'b1;
    end
  end

  // Mask unplaced positions to zero on the read side
  always_ff @(posedge clk) begin
    if (azimuth_grid_rd_en) begin
      mask_s1 <= occupied_q[azimuth_grid_rd_bank][azimuth_grid_rd_row][LANES*azimuth_grid_rd_beat +: LANES];
    end
    mask_s2 <= mask_s1;
  end

  logic unused_ok;
  assign unused_ok = ^{place_grid_write.place0, place_grid_write.place1, place_grid_write.last};

endmodule
