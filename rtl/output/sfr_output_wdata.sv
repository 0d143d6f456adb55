// Point output write-data buffer

module sfr_output_wdata
  import sfr_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,

  input  logic                   pack_wdata_write,
  input  logic [AXI_DATA_W-1:0]  pack_wdata_data,
  input  logic [1:0]             pack_wdata_half,
  input  logic                   pack_wdata_last,
  output logic                   wdata_pack_room,

  output logic                   output_fabric_wdat_valid,
  input  logic                   output_fabric_wdat_ready,
  output sfr_mem_wdat_t          output_fabric_wdat,

  input  sfr_ecc_ctl_t           ctrl_wdata_ecc,
  output sfr_ecc_evt_t           wdata_ctrl_ecc
);

  localparam int BUF_DEPTH = 4 * BURST_BEATS_MAX;
  localparam int BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int BUF_PTR_W = BUF_ADDR_W + 1;
  localparam int READ_LATENCY = 2;
  localparam int PREFETCH_DEPTH = READ_LATENCY + 2;
  localparam int HALF_BYTES = AXI_STRB_W / 2;
  localparam int BURST_DEPTH = 16;

  // The RAM holds data only. Inside a burst every beat is full but the first
  // one's lower half and the last one's upper half, so those two enables travel
  // with the burst length in flip-flops and a double error cannot change a strobe.
  typedef logic [AXI_DATA_W-1:0] stored_t;

  typedef struct packed {
    logic       first_low;
    logic       last_high;
    logic [3:0] len;
  } burst_t;

  logic [BUF_PTR_W-1:0]  wr_ptr_q;
  logic [BUF_PTR_W-1:0]  rd_ptr_q;
  logic [BUF_PTR_W-1:0]  wr_ptr_next;
  logic [BUF_PTR_W-1:0]  rd_ptr_next;
  logic                  room_q;
  logic [READ_LATENCY-1:0] inflight_q;
  logic                  read_issue;
  stored_t               ram_wr_data;
  sfr_ecc_flip_t         ram_inject;
  logic                  ram_corrected;
  logic                  ram_uncorrected;
  stored_t               ram_rd_data;
  logic                  prefetch_in_ready;
  logic                  prefetch_valid;
  stored_t               prefetch_out;
  logic [$clog2(PREFETCH_DEPTH+1)-1:0] prefetch_count;
  logic [2:0]            prefetch_pending;
  logic                             burst_valid;
  logic                             burst_room;
  logic                             burst_push;
  burst_t                           burst_in;
  burst_t                           burst_out;
  logic                             first_low_q;
  logic [3:0]                       write_beat_q;
  logic [3:0]                       beat_q;
  logic                             beat_last;
  logic                             beat_pop;
  logic [1:0]                       beat_half;
  logic [$clog2(BURST_DEPTH+1)-1:0] burst_count;

  assign ram_wr_data = pack_wdata_data;

  // Read ahead while the prefetch queue has space for everything in flight
  assign prefetch_pending = 3'(prefetch_count) + 3'(inflight_q[0]) + 3'(inflight_q[1]);
  assign read_issue       = (rd_ptr_q != wr_ptr_q) && (prefetch_pending < 3'(PREFETCH_DEPTH));
  assign wr_ptr_next      = wr_ptr_q + BUF_PTR_W'(pack_wdata_write);
  assign rd_ptr_next      = rd_ptr_q + BUF_PTR_W'(read_issue);

  sfr_ram_1r1w #(
    .WIDTH        ($bits(stored_t)),
    .DEPTH        (BUF_DEPTH),
    .READ_LATENCY (READ_LATENCY)
  ) u_beat_ram (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (pack_wdata_write),
    .wr_addr         (wr_ptr_q[BUF_ADDR_W-1:0]),
    .wr_data         (ram_wr_data),
    .rd_en           (read_issue),
    .rd_addr         (rd_ptr_q[BUF_ADDR_W-1:0]),
    .rd_data         (ram_rd_data),
    .ecc_inject      (ram_inject),
    .ecc_corrected   (ram_corrected),
    .ecc_uncorrected (ram_uncorrected)
  );

  sfr_ram_ecc_tap #(
    .DEPTH        (BUF_DEPTH),
    .READ_LATENCY (READ_LATENCY),
    .RAM_INDEX    (ECC_RAM_OUTPUT_BEAT)
  ) u_beat_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_wdata_ecc),
    .wr_en               (pack_wdata_write),
    .wr_addr             (wr_ptr_q[BUF_ADDR_W-1:0]),
    .rd_en               (read_issue),
    .rd_addr             (rd_ptr_q[BUF_ADDR_W-1:0]),
    .rd_written          (1'b1),
    .tap_ram_inject      (ram_inject),
    .ram_tap_corrected   (ram_corrected),
    .ram_tap_uncorrected (ram_uncorrected),
    .tap_ctrl_event      (wdata_ctrl_ecc)
  );

  // Pointers and room for one more burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      inflight_q <= '0;
      room_q     <= 1'b0;
    end else begin
      wr_ptr_q   <= wr_ptr_next;
      rd_ptr_q   <= rd_ptr_next;
      inflight_q <= {inflight_q[READ_LATENCY-2:0], read_issue};
      room_q     <= ((wr_ptr_next - rd_ptr_next) <= BUF_PTR_W'(BUF_DEPTH - BURST_BEATS_MAX))
                 && (32'(burst_count) + 32'(burst_push) <= BURST_DEPTH - 2);
    end
  end

  assign wdata_pack_room = room_q;

  sfr_fifo #(
    .T     (stored_t),
    .DEPTH (PREFETCH_DEPTH)
  ) u_prefetch (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (inflight_q[READ_LATENCY-1]),
    .in_ready  (prefetch_in_ready),
    .in_data   (ram_rd_data),
    .out_valid (prefetch_valid),
    .out_ready (beat_pop),
    .out_data  (prefetch_out),
    .count     (prefetch_count)
  );

  // Burst lengths in data order, counted as the packer writes the beats. A
  // beat leaves only once its burst is complete, because a fabric may take
  // write data ahead of the request.

  assign burst_push = pack_wdata_write && pack_wdata_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_beat_q <= '0;
      first_low_q  <= 1'b0;
    end else if (pack_wdata_write) begin
      write_beat_q <= pack_wdata_last ? '0 : write_beat_q + 1'b1;
      if (write_beat_q == '0) begin
        first_low_q <= pack_wdata_half[0];
      end
    end
  end

  // Take the first beat's lower half from the beat itself when the burst has one beat
  assign burst_in.first_low = (write_beat_q == '0) ? pack_wdata_half[0] : first_low_q;
  assign burst_in.last_high = pack_wdata_half[1];
  assign burst_in.len       = write_beat_q;

  sfr_fifo #(
    .T     (burst_t),
    .DEPTH (BURST_DEPTH)
  ) u_burst (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (burst_push),
    .in_ready  (burst_room),
    .in_data   (burst_in),
    .out_valid (burst_valid),
    .out_ready (beat_pop && beat_last),
    .out_data  (burst_out),
    .count     (burst_count)
  );

  assign beat_pop  = prefetch_valid && burst_valid && output_fabric_wdat_ready;
  assign beat_last = (beat_q == burst_out.len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (beat_pop) begin
      beat_q <= beat_last ? '0 : beat_q + 1'b1;
    end
  end

  assign output_fabric_wdat_valid = prefetch_valid && burst_valid;
  assign output_fabric_wdat.data  = prefetch_out;
  assign beat_half[0] = (beat_q != '0) || burst_out.first_low;
  assign beat_half[1] = !beat_last || burst_out.last_high;

  assign output_fabric_wdat.strb  = {{HALF_BYTES{beat_half[1]}}, {HALF_BYTES{beat_half[0]}}};
  assign output_fabric_wdat.last  = beat_last;

  logic unused_ok;
  assign unused_ok = ^{prefetch_in_ready, burst_room};

endmodule
