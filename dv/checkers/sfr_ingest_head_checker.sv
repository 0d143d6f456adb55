// Ingest head checker

module sfr_ingest_head_checker
  import sfr_pkg::*;
  import sfr_ingest_pkg::*;
#(
  parameter int HEAD_ID = 0
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic                        frame_start,
  input logic                        frame_accept,
  input logic                        frame_end,
  input logic                        frame_drop,
  input logic [NUM_DROP_CAUSES-1:0]  drop,
  input logic                        slot_free,
  input logic                        frame_open,
  input logic                        start_pending,
  input logic                        drop_owed,
  input logic                        take_beat,
  input logic                        first_beat,
  input logic                        buf_full,
  input logic                        buf_full_first,
  input logic                        meta_push,
  input logic                        meta_pop,
  input logic [$clog2(INGEST_META_DEPTH):0] meta_count,
  input logic [INGEST_PTR_W-1:0]     occupancy,
  input logic                        egress_rd_en,
  input logic [8:0]                  job_left,
  input logic                        s_axis_tready,
  input logic                        cc_ready,
  input logic                        doomed
);

  // Frame events never overlap in a way the scheduler cannot order
  a_accept_with_start : assert property (@(posedge clk) disable iff (!rst_n)
    frame_accept |-> frame_start && slot_free);

  a_no_accept_with_drop : assert property (@(posedge clk) disable iff (!rst_n)
    frame_accept |-> !frame_drop);

  a_end_not_with_drop : assert property (@(posedge clk) disable iff (!rst_n)
    frame_end |-> !frame_drop && frame_open);

  a_one_cause : assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(drop));

  a_drop_has_cause : assert property (@(posedge clk) disable iff (!rst_n)
    frame_drop |-> (drop != '0));

  a_pending_not_owed : assert property (@(posedge clk) disable iff (!rst_n)
    !(start_pending && drop_owed));

  // Buffer and metadata FIFO stay within their sizes
  a_no_write_when_full : assert property (@(posedge clk) disable iff (!rst_n)
    take_beat |-> (first_beat ? !buf_full_first : !buf_full));

  a_occupancy : assert property (@(posedge clk) disable iff (!rst_n)
    occupancy <= INGEST_PTR_W'(INGEST_BUF_BEATS));

  a_meta_no_overflow : assert property (@(posedge clk) disable iff (!rst_n)
    meta_push |-> (meta_count < ($clog2(INGEST_META_DEPTH)+1)'(INGEST_META_DEPTH)) || meta_pop);

  a_meta_no_underflow : assert property (@(posedge clk) disable iff (!rst_n)
    meta_pop |-> (meta_count != '0));

  a_ready_has_entry : assert property (@(posedge clk) disable iff (!rst_n)
    cc_ready |-> (meta_count != '0) && !doomed);

  // Reads only inside a dispatched job
  a_read_in_job : assert property (@(posedge clk) disable iff (!rst_n)
    egress_rd_en |-> (job_left != '0));

  // The stream is never held off out of reset
  a_tready : assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) |-> s_axis_tready);

  // Highest fill of the buffer, printed for the margin at peak input
  int unsigned fill_max;

  initial fill_max = 0;

  always @(posedge clk) begin
    if (rst_n && (int'(occupancy) > fill_max)) fill_max = int'(occupancy);
  end

  final begin
    $display("Ingest head %0d: highest fill %0d of %0d beats", HEAD_ID, fill_max, INGEST_BUF_BEATS);
  end

endmodule

bind sfr_ingest_head sfr_ingest_head_checker #(
  .HEAD_ID (HEAD_ID)
) u_sfr_ingest_head_checker (
  .clk            (clk),
  .rst_n          (rst_n),
  .frame_start    (head_sched_frame_start),
  .frame_accept   (head_sched_frame_accept),
  .frame_end      (head_sched_frame_end),
  .frame_drop     (head_sched_frame_drop),
  .drop           (head_ctrl_drop),
  .slot_free      (sched_ingest_slot_free),
  .frame_open     (frame_open_q),
  .start_pending  (start_pending_q),
  .drop_owed      (drop_owed_q),
  .take_beat      (take_beat),
  .first_beat     (first_beat),
  .buf_full       (buf_full),
  .buf_full_first (buf_full_first),
  .meta_push      (meta_push),
  .meta_pop       (meta_pop),
  .meta_count     (meta_count_q),
  .occupancy      (occupancy),
  .egress_rd_en   (egress_head_rd_en),
  .job_left       (job_left_q),
  .s_axis_tready  (s_axis_tready),
  .cc_ready       (head_sched_cc_ready),
  .doomed         (doomed_q)
);
