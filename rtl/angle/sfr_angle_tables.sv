// Angle engine calibration and geometry tables

module sfr_angle_tables
  import sfr_pkg::*;
  import sfr_angle_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                     clk,
  input  logic                     rst_n,

  input  logic                     ctrl_tbl_wr_valid,
  input  sfr_tbl_wr_t              ctrl_tbl_wr,

  input  logic                     place_table_rd_en,
  input  logic                     place_table_rd_odd_used,
  input  logic [TABLE_ADDR_W-1:0]  place_table_calib_addr,
  input  logic [TABLE_ADDR_W-1:0]  place_table_geometry_addr,
  output logic [31:0]              table_place_calib_even,
  output logic [31:0]              table_place_calib_odd,
  output logic [GEOMETRY_W-1:0]    table_place_geometry_even,
  output logic [GEOMETRY_W-1:0]    table_place_geometry_odd,

  input  sfr_ecc_ctl_t             ctrl_table_ecc,
  output sfr_ecc_evt_t [3:0]       table_ctrl_ecc
);

  // Register a table write
  logic                         table_wr_calib_q;
  logic                         table_wr_geometry_q;
  logic                         table_wr_odd_q;
  logic [TABLE_ADDR_W-1:0]      table_wr_addr_q;
  logic [31:0]                  table_wr_data_q;
  logic                         table_wr_ok;
  logic [GEOMETRY_W-1:0]        table_wr_geometry;

  assign table_wr_ok = ctrl_tbl_wr_valid && (ctrl_tbl_wr.addr < TBL_ADDR_W'(VC_MAX))
                       && (32'(ctrl_tbl_wr.head) < 32'(NUM_HEADS));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_wr_calib_q    <= 1'b0;
      table_wr_geometry_q <= 1'b0;
    end else begin
      table_wr_calib_q    <= table_wr_ok && (ctrl_tbl_wr.table_id == TBL_CALIB);
      table_wr_geometry_q <= table_wr_ok && (ctrl_tbl_wr.table_id == TBL_GEOMETRY);
    end
  end

  always_ff @(posedge clk) begin
    if (table_wr_ok) begin
      table_wr_odd_q  <= ctrl_tbl_wr.addr[0];
      table_wr_addr_q <= sfr_angle_table_base(ctrl_tbl_wr.head, ctrl_tbl_wr.bank)
                         + TABLE_ADDR_W'(ctrl_tbl_wr.addr[TBL_ADDR_W-1:1]);
      table_wr_data_q <= ctrl_tbl_wr.data;
    end
  end

  assign table_wr_geometry = {table_wr_data_q[15], table_wr_data_q[11:8], table_wr_data_q[5:0]};

  // Tables, even and odd channels apart
  sfr_ecc_flip_t calib_even_inject;
  logic [1:0] calib_even_ecc;

  sfr_ecc_flip_t calib_odd_inject;
  logic [1:0] calib_odd_ecc;

  sfr_ecc_flip_t geometry_even_inject;
  logic [1:0] geometry_even_ecc;

  sfr_ecc_flip_t geometry_odd_inject;
  logic [1:0] geometry_odd_ecc;

  sfr_ram_1r1w #(
    .WIDTH        (32),
    .DEPTH        (TABLE_DEPTH),
    .READ_LATENCY (2)
  ) u_calib_even (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (table_wr_calib_q && !table_wr_odd_q),
    .wr_addr         (table_wr_addr_q),
    .wr_data         (table_wr_data_q),
    .rd_en           (place_table_rd_en),
    .rd_addr         (place_table_calib_addr),
    .rd_data         (table_place_calib_even),
    .ecc_inject      (calib_even_inject),
    .ecc_corrected   (calib_even_ecc[0]),
    .ecc_uncorrected (calib_even_ecc[1])
  );

  sfr_ram_ecc_tap #(
    .DEPTH        (TABLE_DEPTH),
    .READ_LATENCY (2),
    .RAM_INDEX    (ECC_RAM_ANGLE_TABLE),
    .HEAD_STRIDE  (2 * VC_PAIRS)
  ) u_calib_even_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_table_ecc),
    .wr_en               (table_wr_calib_q && !table_wr_odd_q),
    .wr_addr             (table_wr_addr_q),
    .rd_en               (place_table_rd_en),
    .rd_addr             (place_table_calib_addr),
    .rd_written          (1'b1),
    .tap_ram_inject      (calib_even_inject),
    .ram_tap_corrected   (calib_even_ecc[0]),
    .ram_tap_uncorrected (calib_even_ecc[1]),
    .tap_ctrl_event      (table_ctrl_ecc[0])
  );

  sfr_ram_1r1w #(
    .WIDTH        (32),
    .DEPTH        (TABLE_DEPTH),
    .READ_LATENCY (2)
  ) u_calib_odd (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (table_wr_calib_q && table_wr_odd_q),
    .wr_addr         (table_wr_addr_q),
    .wr_data         (table_wr_data_q),
    .rd_en           (place_table_rd_en),
    .rd_addr         (place_table_calib_addr),
    .rd_data         (table_place_calib_odd),
    .ecc_inject      (calib_odd_inject),
    .ecc_corrected   (calib_odd_ecc[0]),
    .ecc_uncorrected (calib_odd_ecc[1])
  );

  sfr_ram_ecc_tap #(
    .DEPTH        (TABLE_DEPTH),
    .READ_LATENCY (2),
    .RAM_INDEX    (ECC_RAM_ANGLE_TABLE),
    .HEAD_STRIDE  (2 * VC_PAIRS)
  ) u_calib_odd_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_table_ecc),
    .wr_en               (table_wr_calib_q && table_wr_odd_q),
    .wr_addr             (table_wr_addr_q),
    .rd_en               (place_table_rd_en),
    .rd_addr             (place_table_calib_addr),
    .rd_written          (place_table_rd_odd_used),
    .tap_ram_inject      (calib_odd_inject),
    .ram_tap_corrected   (calib_odd_ecc[0]),
    .ram_tap_uncorrected (calib_odd_ecc[1]),
    .tap_ctrl_event      (table_ctrl_ecc[1])
  );

  sfr_ram_1r1w #(
    .WIDTH        (GEOMETRY_W),
    .DEPTH        (TABLE_DEPTH),
    .READ_LATENCY (2)
  ) u_geometry_even (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (table_wr_geometry_q && !table_wr_odd_q),
    .wr_addr         (table_wr_addr_q),
    .wr_data         (table_wr_geometry),
    .rd_en           (place_table_rd_en),
    .rd_addr         (place_table_geometry_addr),
    .rd_data         (table_place_geometry_even),
    .ecc_inject      (geometry_even_inject),
    .ecc_corrected   (geometry_even_ecc[0]),
    .ecc_uncorrected (geometry_even_ecc[1])
  );

  sfr_ram_ecc_tap #(
    .DEPTH        (TABLE_DEPTH),
    .READ_LATENCY (2),
    .RAM_INDEX    (ECC_RAM_ANGLE_TABLE),
    .HEAD_STRIDE  (2 * VC_PAIRS)
  ) u_geometry_even_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_table_ecc),
    .wr_en               (table_wr_geometry_q && !table_wr_odd_q),
    .wr_addr             (table_wr_addr_q),
    .rd_en               (place_table_rd_en),
    .rd_addr             (place_table_geometry_addr),
    .rd_written          (1'b1),
    .tap_ram_inject      (geometry_even_inject),
    .ram_tap_corrected   (geometry_even_ecc[0]),
    .ram_tap_uncorrected (geometry_even_ecc[1]),
    .tap_ctrl_event      (table_ctrl_ecc[2])
  );

  sfr_ram_1r1w #(
    .WIDTH        (GEOMETRY_W),
    .DEPTH        (TABLE_DEPTH),
    .READ_LATENCY (2)
  ) u_geometry_odd (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (table_wr_geometry_q && table_wr_odd_q),
    .wr_addr         (table_wr_addr_q),
    .wr_data         (table_wr_geometry),
    .rd_en           (place_table_rd_en),
    .rd_addr         (place_table_geometry_addr),
    .rd_data         (table_place_geometry_odd),
    .ecc_inject      (geometry_odd_inject),
    .ecc_corrected   (geometry_odd_ecc[0]),
    .ecc_uncorrected (geometry_odd_ecc[1])
  );

  sfr_ram_ecc_tap #(
    .DEPTH        (TABLE_DEPTH),
    .READ_LATENCY (2),
    .RAM_INDEX    (ECC_RAM_ANGLE_TABLE),
    .HEAD_STRIDE  (2 * VC_PAIRS)
  ) u_geometry_odd_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_table_ecc),
    .wr_en               (table_wr_geometry_q && table_wr_odd_q),
    .wr_addr             (table_wr_addr_q),
    .rd_en               (place_table_rd_en),
    .rd_addr             (place_table_geometry_addr),
    .rd_written          (place_table_rd_odd_used),
    .tap_ram_inject      (geometry_odd_inject),
    .ram_tap_corrected   (geometry_odd_ecc[0]),
    .ram_tap_uncorrected (geometry_odd_ecc[1]),
    .tap_ctrl_event      (table_ctrl_ecc[3])
  );

endmodule
