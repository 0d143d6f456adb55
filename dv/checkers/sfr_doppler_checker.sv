// Doppler engine checker

module sfr_doppler_checker
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS   = NUM_HEADS_MAX,
  parameter int XRING_DEPTH = TILE_SAMPLES / 16,
  parameter int PRING_DEPTH = DOPPLER_FFT_MAX,
  parameter int SRING_DEPTH = 2 * DOPPLER_FFT_MAX
) (
  input logic                                clk,
  input logic                                rst_n,

  // Ports
  input logic                                sched_doppler_valid,
  input logic                                doppler_sched_ready,
  input logic                                doppler_sched_fence_valid,
  input logic [NUM_HEADS-1:0][NUM_SLOTS-1:0] doppler_sched_busy,
  input logic                                doppler_detect_valid,
  input logic                                doppler_detect_ready,
  input sfr_nci_t                            doppler_detect_nci,
  input logic                                doppler_fabric_req_valid,
  input logic                                doppler_fabric_req_ready,
  input logic                                doppler_fabric_req_write,
  input sfr_mem_req_t                        doppler_fabric_req,
  input logic                                doppler_fabric_wdat_valid,
  input logic                                doppler_fabric_wdat_ready,
  input sfr_mem_wdat_t                       doppler_fabric_wdat,
  input logic                                fabric_doppler_rdat_valid,
  input logic                                fabric_doppler_bresp_valid,
  input logic [NUM_HEADS-1:0]                fabric_doppler_rd_room,
  input logic [NUM_HEADS-1:0]                fabric_doppler_wr_room,

  // Internal state
  input logic [3:0]                          ctx_valid,
  input logic [13:0]                         xring_used,
  input logic [13:0]                         pring_used,
  input logic [13:0]                         sring_used,
  input logic [6:0]                          bins_used,
  input logic                                reader_active,
  input logic                                reader_discard,
  input logic [NUM_HEADS-1:0][NUM_SLOTS-1:0] fence_busy,
  input logic                                nci_eval_busy,
  input logic                                nci_vector_load,
  input logic                                nci_push,
  input logic                                nci_fifo_ready,
  input logic                                beat_push,
  input logic                                beat_fifo_ready,
  input logic                                burst_push,
  input logic                                burst_fifo_ready,
  input logic [7:0]                          vc_read_valid,
  input logic [7:0][3:0]                     vc_read_bank
);

  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;

  // Handshakes hold until taken
  a_req_hold : assert property (@(posedge clk) disable iff (!rst_n)
    doppler_fabric_req_valid && !doppler_fabric_req_ready |=>
      doppler_fabric_req_valid && $stable(doppler_fabric_req) && $stable(doppler_fabric_req_write));

  a_wdat_hold : assert property (@(posedge clk) disable iff (!rst_n)
    doppler_fabric_wdat_valid && !doppler_fabric_wdat_ready |=>
      doppler_fabric_wdat_valid && $stable(doppler_fabric_wdat));

  a_nci_hold : assert property (@(posedge clk) disable iff (!rst_n)
    doppler_detect_valid && !doppler_detect_ready |=>
      doppler_detect_valid && $stable(doppler_detect_nci));

  // Requests are whole aligned bursts inside one 4 KB page
  a_read_burst : assert property (@(posedge clk) disable iff (!rst_n)
    doppler_fabric_req_valid && !doppler_fabric_req_write |->
      doppler_fabric_req.len == 4'(BURST_BEATS_MAX - 1)
      && doppler_fabric_req.addr[BEAT_SHIFT+3:0] == '0);

  a_write_aligned : assert property (@(posedge clk) disable iff (!rst_n)
    doppler_fabric_req_valid && doppler_fabric_req_write |->
      doppler_fabric_req.addr[BEAT_SHIFT-1:0] == '0);

  a_no_page_cross : assert property (@(posedge clk) disable iff (!rst_n)
    doppler_fabric_req_valid |->
      32'(doppler_fabric_req.addr[11:BEAT_SHIFT]) + 32'(doppler_fabric_req.len) < PAGE_BEATS);

  // Strobes cover whole samples from the start of the beat
  a_strobe_prefix : assert property (@(posedge clk) disable iff (!rst_n)
    doppler_fabric_wdat_valid |->
      ((doppler_fabric_wdat.strb + 1'b1) & doppler_fabric_wdat.strb) == '0
      && doppler_fabric_wdat.strb != '0);

  a_strobe_samples : assert property (@(posedge clk) disable iff (!rst_n)
    doppler_fabric_wdat_valid |-> (doppler_fabric_wdat.strb & 32'h11111111) == ((doppler_fabric_wdat.strb >> 3) & 32'h11111111));

  a_partial_is_last : assert property (@(posedge clk) disable iff (!rst_n)
    doppler_fabric_wdat_valid && doppler_fabric_wdat.strb != '1 |-> doppler_fabric_wdat.last);

  // NCI cells
  a_frame_last_on_row_last : assert property (@(posedge clk) disable iff (!rst_n)
    doppler_detect_valid && doppler_detect_nci.frame_last |-> doppler_detect_nci.row_last);

  // Memory responses only for transactions in flight
  a_read_data_expected : assert property (@(posedge clk) disable iff (!rst_n)
    fabric_doppler_rdat_valid |-> reader_active || reader_discard);

  // Rings and queues never overflow
  a_xring_bound : assert property (@(posedge clk) disable iff (!rst_n)
    32'(xring_used) <= XRING_DEPTH);

  a_pring_bound : assert property (@(posedge clk) disable iff (!rst_n)
    32'(pring_used) <= PRING_DEPTH);

  a_sring_bound : assert property (@(posedge clk) disable iff (!rst_n)
    32'(sring_used) <= SRING_DEPTH);

  a_bin_bound : assert property (@(posedge clk) disable iff (!rst_n)
    bins_used <= 7'd64);

  // A band power vector stays until its last evaluation step
  a_nci_vector_kept : assert property (@(posedge clk) disable iff (!rst_n)
    nci_eval_busy |-> !nci_vector_load);

  a_nci_fifo_room : assert property (@(posedge clk) disable iff (!rst_n)
    nci_push |-> nci_fifo_ready);

  a_beat_fifo_room : assert property (@(posedge clk) disable iff (!rst_n)
    beat_push |-> beat_fifo_ready);

  a_burst_fifo_room : assert property (@(posedge clk) disable iff (!rst_n)
    burst_push |-> burst_fifo_ready);

  // Busy covers every tile held, and a full engine is not ready
  a_busy_when_held : assert property (@(posedge clk) disable iff (!rst_n)
    ctx_valid != '0 |-> doppler_sched_busy != '0);

  a_idle_not_busy : assert property (@(posedge clk) disable iff (!rst_n)
    ctx_valid == '0 && $past(fence_busy) == '0 |-> doppler_sched_busy == '0);

  // A fence queue entry keeps its slot busy after its context has retired
  a_busy_when_queued : assert property (@(posedge clk) disable iff (!rst_n)
    $past(fence_busy) != '0 |-> (doppler_sched_busy & $past(fence_busy)) == $past(fence_busy));

  c_retired_awaiting_fence : cover property (@(posedge clk) disable iff (!rst_n)
    ctx_valid == '0 && fence_busy != '0);

  // The lanes of one extraction step read eight different spectrum ring banks
  logic vc_bank_clash;

  always_comb begin
    vc_bank_clash = 1'b0;
    for (int lane = 0; lane < 8; lane++) begin
      for (int other = lane + 1; other < 8; other++) begin
        if (vc_read_valid[lane] && vc_read_valid[other] && (vc_read_bank[lane] == vc_read_bank[other])) begin
          vc_bank_clash = 1'b1;
        end
      end
    end
  end

  a_vc_banks_distinct : assert property (@(posedge clk) disable iff (!rst_n)
    !vc_bank_clash);

  // A request is offered only for a head with room in its pool, so it never waits at a cap
  logic [NUM_HEADS_MAX-1:0] rd_room_all;
  logic [NUM_HEADS_MAX-1:0] wr_room_all;
  logic                     offered_room;

  assign rd_room_all  = NUM_HEADS_MAX'(fabric_doppler_rd_room);
  assign wr_room_all  = NUM_HEADS_MAX'(fabric_doppler_wr_room);
  assign offered_room = doppler_fabric_req_write ? wr_room_all[doppler_fabric_req.tag.head]
                                                 : rd_room_all[doppler_fabric_req.tag.head];

  a_req_room : assert property (@(posedge clk) disable iff (!rst_n)
    doppler_fabric_req_valid |-> offered_room);

  c_vc_eight_lanes : cover property (@(posedge clk) disable iff (!rst_n)
    vc_read_valid == '1);

  a_ready_needs_context : assert property (@(posedge clk) disable iff (!rst_n)
    ctx_valid == '1 |-> !doppler_sched_ready);

  logic unused_ok;
  assign unused_ok = ^{sched_doppler_valid, doppler_sched_fence_valid, fabric_doppler_bresp_valid};

endmodule

bind sfr_doppler sfr_doppler_checker #(
  .NUM_HEADS   (NUM_HEADS),
  .XRING_DEPTH (XRING_DEPTH),
  .PRING_DEPTH (PRING_DEPTH),
  .SRING_DEPTH (SRING_DEPTH)
) u_sfr_doppler_checker (
  .clk                        (clk),
  .rst_n                      (rst_n),
  .sched_doppler_valid        (sched_doppler_valid),
  .doppler_sched_ready        (doppler_sched_ready),
  .doppler_sched_fence_valid  (doppler_sched_fence_valid),
  .doppler_sched_busy         (doppler_sched_busy),
  .doppler_detect_valid       (doppler_detect_valid),
  .doppler_detect_ready       (doppler_detect_ready),
  .doppler_detect_nci         (doppler_detect_nci),
  .doppler_fabric_req_valid   (doppler_fabric_req_valid),
  .doppler_fabric_req_ready   (doppler_fabric_req_ready),
  .doppler_fabric_req_write   (doppler_fabric_req_write),
  .doppler_fabric_req         (doppler_fabric_req),
  .doppler_fabric_wdat_valid  (doppler_fabric_wdat_valid),
  .doppler_fabric_wdat_ready  (doppler_fabric_wdat_ready),
  .doppler_fabric_wdat        (doppler_fabric_wdat),
  .fabric_doppler_rdat_valid  (fabric_doppler_rdat_valid),
  .fabric_doppler_bresp_valid (fabric_doppler_bresp_valid),
  .fabric_doppler_rd_room     (fabric_doppler_rd_room),
  .fabric_doppler_wr_room     (fabric_doppler_wr_room),
  .ctx_valid                  (ctx_valid),
  .xring_used                 (u_feed.xring_used_q),
  .pring_used                 (u_feed.pring_used_q),
  .sring_used                 (u_feed.sring_used_q),
  .bins_used                  (u_feed.bins_used_q),
  .reader_active              (u_reader.active_q),
  .reader_discard             (u_reader.owed_head),
  .fence_busy                 (fence_ctx_busy),
  .nci_eval_busy              (u_search.u_eval.vector_valid_q && !u_search.u_eval.eval_last),
  .nci_vector_load            (u_search.read_valid_s2 && u_search.read_meta_s2.group_last),
  .nci_push                   (u_search.push),
  .nci_fifo_ready             (u_search.fifo_in_ready),
  .beat_push                  (u_writer.vcgen_beat_valid),
  .beat_fifo_ready            (u_writer.fifo_in_ready),
  .burst_push                 (u_writer.req_fire),
  .burst_fifo_ready           (u_writer.bursts_in_ready),
  .vc_read_valid              (xbuf_rd_valid),
  .vc_read_bank               (xbuf_rd_bank)
);
