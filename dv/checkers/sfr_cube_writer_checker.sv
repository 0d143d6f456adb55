// Cube writer checker

module sfr_cube_writer_checker
  import sfr_pkg::*;
  import sfr_cube_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input logic                  clk,
  input logic                  rst_n,
  input logic [1:0]            range_valid,
  input sfr_range_out_t [1:0]  range_beat,
  input logic                  req_valid,
  input logic                  req_ready,
  input sfr_mem_req_t          req,
  input logic                  wdat_valid,
  input logic                  wdat_ready,
  input sfr_mem_wdat_t         wdat,
  input logic                  bresp_valid,
  input logic [HEAD_W-1:0]     bresp_head,
  input logic [NUM_HEADS-1:0]  order_valid,
  input logic [NUM_HEADS-1:0]  order_in_ready,
  input logic                  req_accept,
  input logic [HEAD_W-1:0]     accept_head,
  input logic [8:0]            granted,
  input logic                  head_stale,
  input logic                  head_offered,
  input logic                  retire,
  input logic                  discard_busy,
  input logic                  written_valid,
  input logic                  reader_accept,
  input sfr_cube_burst_t       reader_burst
);

  localparam int WINDOW_DEPTH = 64;
  localparam int WINDOW_PTR_W = $clog2(WINDOW_DEPTH);
  localparam int LANE_BYTES = AXI_STRB_W / CUBE_BANKS;

  typedef struct packed {
    logic signed [CUBE_OFFSET_W-1:0] first_sample;
    logic [CUBE_OFFSET_W-1:0]        seg_lo;
    logic [CUBE_OFFSET_W-1:0]        seg_hi;
  } window_t;

  // Record each burst's sample window as the reader takes it, and move it to the
  // issued list when the fabric accepts the request. A retired request drops it.
  window_t                   taken_q  [WINDOW_DEPTH];
  window_t                   issued_q [WINDOW_DEPTH];
  logic [WINDOW_PTR_W-1:0]   taken_wr_q;
  logic [WINDOW_PTR_W-1:0]   taken_rd_q;
  logic [WINDOW_PTR_W-1:0]   issued_wr_q;
  logic [WINDOW_PTR_W-1:0]   issued_rd_q;
  logic [3:0]                beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_wr_q  <= '0;
      taken_rd_q  <= '0;
      issued_wr_q <= '0;
      issued_rd_q <= '0;
      beat_q      <= '0;
    end else begin
      if (reader_accept) begin
        taken_q[taken_wr_q].first_sample <= reader_burst.first_sample;
        taken_q[taken_wr_q].seg_lo       <= reader_burst.seg_lo;
        taken_q[taken_wr_q].seg_hi       <= reader_burst.seg_hi;
        taken_wr_q                       <= taken_wr_q + 1'b1;
      end
      if (req_accept) begin
        issued_q[issued_wr_q] <= taken_q[taken_rd_q];
        issued_wr_q           <= issued_wr_q + 1'b1;
      end
      if (req_accept || retire) begin
        taken_rd_q <= taken_rd_q + 1'b1;
      end
      if (wdat_valid && wdat_ready) begin
        beat_q <= wdat.last ? '0 : beat_q + 1'b1;
        if (wdat.last) begin
          issued_rd_q <= issued_rd_q + 1'b1;
        end
      end
    end
  end

  // Expect strobes on exactly the beat's samples that lie inside the segment
  logic [AXI_STRB_W-1:0] expected_strb;

  always_comb begin
    window_t window;
    window = issued_q[issued_rd_q];
    for (int lane = 0; lane < CUBE_BANKS; lane++) begin
      logic signed [CUBE_OFFSET_W+1:0] sample;
      logic                            covered;
      sample = (CUBE_OFFSET_W+2)'(window.first_sample) + (CUBE_OFFSET_W+2)'(8 * int'(beat_q) + lane);
      covered = (sample >= $signed({2'b00, window.seg_lo})) && (sample < $signed({2'b00, window.seg_hi}));
      expected_strb[LANE_BYTES*lane +: LANE_BYTES] = {LANE_BYTES{covered}};
    end
  end

  a_wdat_issued : assert property (@(posedge clk) disable iff (!rst_n)
    wdat_valid |-> (issued_rd_q != issued_wr_q));

  a_req_taken : assert property (@(posedge clk) disable iff (!rst_n)
    (req_accept || retire) |-> (taken_rd_q != taken_wr_q));

  a_wdat_strobes : assert property (@(posedge clk) disable iff (!rst_n)
    wdat_valid |-> (wdat.strb == expected_strb));

  c_partial_strobes : cover property (@(posedge clk) disable iff (!rst_n)
    wdat_valid && wdat_ready && (wdat.strb != '1));

  // Requests and write data hold while they wait
  a_req_hold : assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !req_ready |=> req_valid && $stable(req));

  a_wdat_hold : assert property (@(posedge clk) disable iff (!rst_n)
    wdat_valid && !wdat_ready |=> wdat_valid && $stable(wdat));

  // Requests are whole beats, at most 16, inside one 4 KB page
  a_req_aligned : assert property (@(posedge clk) disable iff (!rst_n)
    req_valid |-> (req.addr[4:0] == '0)
                  && ((req.addr[11:5] + 7'(req.len)) >= req.addr[11:5]));

  // Data is offered only for accepted bursts
  a_wdat_granted : assert property (@(posedge clk) disable iff (!rst_n)
    wdat_valid |-> (granted != '0));

  // A burst is first offered only while its slot's epoch is live, so a burst
  // queued for a slot that went stale is never issued
  a_req_live : assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && !head_offered |-> !head_stale);

  // A retired burst was never offered, and no data is offered while its beats are discarded
  a_retire_unissued : assert property (@(posedge clk) disable iff (!rst_n)
    retire |-> !req_valid && !head_offered && head_stale && (granted == '0));

  a_discard_quiet : assert property (@(posedge clk) disable iff (!rst_n)
    discard_busy |-> !wdat_valid && !req_valid);

  c_retire : cover property (@(posedge clk) disable iff (!rst_n)
    retire);

  // Every response belongs to an outstanding burst of its head
  a_resp_known : assert property (@(posedge clk) disable iff (!rst_n)
    bresp_valid |-> order_valid[bresp_head]);

  a_order_room : assert property (@(posedge clk) disable iff (!rst_n)
    req_accept |-> order_in_ready[accept_head]);

  // A head's beats come from one pipe at a time
  a_one_pipe_per_head : assert property (@(posedge clk) disable iff (!rst_n)
    (range_valid == 2'b11) |-> (range_beat[0].hdr.tag.head != range_beat[1].hdr.tag.head));

  c_written : cover property (@(posedge clk) disable iff (!rst_n)
    written_valid);

endmodule

bind sfr_cube_writer sfr_cube_writer_checker #(
  .NUM_HEADS (NUM_HEADS)
) u_sfr_cube_writer_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .range_valid    (range_cube_valid),
  .range_beat     (range_cube_beat),
  .req_valid      (cube_fabric_req_valid),
  .req_ready      (cube_fabric_req_ready),
  .req            (cube_fabric_req),
  .wdat_valid     (cube_fabric_wdat_valid),
  .wdat_ready     (cube_fabric_wdat_ready),
  .wdat           (cube_fabric_wdat),
  .bresp_valid    (fabric_cube_bresp_valid),
  .bresp_head     (fabric_cube_bresp.head),
  .order_valid    (order_valid),
  .order_in_ready (order_in_ready),
  .req_accept     (req_accept),
  .accept_head    (req_accepted.req.tag.head),
  .granted        (u_wqueue.granted_q),
  .head_stale     (req_stale),
  .head_offered   (u_wqueue.offered_q),
  .retire         (req_retire),
  .discard_busy   (discard_busy),
  .written_valid  (cube_sched_written_valid),
  .reader_accept  (u_reader.accept),
  .reader_burst   (burst[u_reader.grant])
);
