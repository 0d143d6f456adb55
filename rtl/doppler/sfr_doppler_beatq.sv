// Doppler write-back beat queue

module sfr_doppler_beatq
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int  DEPTH   = 32,
  localparam int PTR_W   = $clog2(DEPTH),
  localparam int COUNT_W = $clog2(DEPTH + 1)
) (
  input  logic               clk,
  input  logic               rst_n,

  input  logic               in_valid,
  output logic               in_ready,
  input  sfr_dop_beat_t      in_data,

  output logic               out_valid,
  input  logic               out_ready,
  output sfr_dop_beat_t      out_data,

  // Beats held, in the RAM, in its read pipeline and in the prefetch queue
  output logic [COUNT_W-1:0] count,


  input  sfr_ecc_ctl_t       ctrl_beatq_ecc,
  output sfr_ecc_evt_t       beatq_ctrl_ecc
);

  localparam int PREFETCH_DEPTH = 4;
  localparam int BEAT_W = $bits(sfr_dop_beat_t);

  logic [PTR_W-1:0]   wr_ptr_q;
  logic [PTR_W-1:0]   rd_ptr_q;
  logic [COUNT_W-1:0] stored_q;
  logic [COUNT_W-1:0] count_q;
  logic [1:0]         read_pipe_q;
  logic               push;
  logic               pop;
  logic               read_issue;
  logic [BEAT_W-1:0]  read_data;
  logic               prefetch_in_ready;
  logic [2:0]         prefetch_count;
  sfr_ecc_flip_t      ram_inject;
  logic               ram_corrected;
  logic               ram_uncorrected;

  assign in_ready   = (count_q != COUNT_W'(DEPTH));
  assign push       = in_valid && in_ready;
  assign pop        = out_valid && out_ready;
  assign count      = count_q;

  // Read ahead while the prefetch queue has room for every read in flight
  assign read_issue = (stored_q != '0)
                   && ((32'(prefetch_count) + 32'(read_pipe_q[0]) + 32'(read_pipe_q[1]))
                       < PREFETCH_DEPTH);

  // Pointers and counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      stored_q    <= '0;
      count_q     <= '0;
      read_pipe_q <= '0;
    end else begin
      wr_ptr_q    <= wr_ptr_q + PTR_W'(push);
      rd_ptr_q    <= rd_ptr_q + PTR_W'(read_issue);
      stored_q    <= stored_q + COUNT_W'(push) - COUNT_W'(read_issue);
      count_q     <= count_q + COUNT_W'(push) - COUNT_W'(pop);
      read_pipe_q <= {read_pipe_q[0], read_issue};
    end
  end

  // Beat store
  sfr_ram_1r1w #(
    .WIDTH        (BEAT_W),
    .DEPTH        (DEPTH),
    .READ_LATENCY (2)
  ) u_ram (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (push),
    .wr_addr         (wr_ptr_q),
    .wr_data         (in_data),
    .rd_en           (read_issue),
    .rd_addr         (rd_ptr_q),
    .rd_data         (read_data),
    .ecc_inject      (ram_inject),
    .ecc_corrected   (ram_corrected),
    .ecc_uncorrected (ram_uncorrected)
  );

  sfr_ram_ecc_tap #(
    .DEPTH        (DEPTH),
    .READ_LATENCY (2),
    .RAM_INDEX    (ECC_RAM_DOPPLER_TILE)
  ) u_ram_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_beatq_ecc),
    .wr_en               (push),
    .wr_addr             (wr_ptr_q),
    .rd_en               (read_issue),
    .rd_addr             (rd_ptr_q),
    .rd_written          (1'b1),
    .tap_ram_inject      (ram_inject),
    .ram_tap_corrected   (ram_corrected),
    .ram_tap_uncorrected (ram_uncorrected),
    .tap_ctrl_event      (beatq_ctrl_ecc)
  );

  // Prefetch queue in front of the consumer
  sfr_fifo #(
    .T     (sfr_dop_beat_t),
    .DEPTH (PREFETCH_DEPTH)
  ) u_prefetch (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (read_pipe_q[1]),
    .in_ready  (prefetch_in_ready),
    .in_data   (sfr_dop_beat_t'(read_data)),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_data  (out_data),
    .count     (prefetch_count)
  );

  logic unused_ok;
  assign unused_ok = prefetch_in_ready;

endmodule
