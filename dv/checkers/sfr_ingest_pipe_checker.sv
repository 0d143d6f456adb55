// Ingest egress pipe checker

module sfr_ingest_pipe_checker
  import sfr_pkg::*;
  import sfr_ingest_pkg::*;
(
  input logic          clk,
  input logic          rst_n,
  input logic          job_valid,
  input logic          next_valid,
  input logic          range_valid,
  input sfr_range_in_t range_beat,
  input logic          taper_valid,
  input logic [LANES-1:0][TAPER_W-1:0] taper
);

  logic in_job_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_job_q <= 1'b0;
    end else if (range_valid) begin
      in_job_q <= !range_beat.last;
    end
  end

  // The two-entry job queue never overflows
  a_queue_room : assert property (@(posedge clk) disable iff (!rst_n)
    job_valid |-> !next_valid);

  // A job's beats leave back to back, from first to last
  a_no_gap_in_job : assert property (@(posedge clk) disable iff (!rst_n)
    in_job_q |-> range_valid && !range_beat.first);

  a_job_starts_first : assert property (@(posedge clk) disable iff (!rst_n)
    range_valid && !in_job_q |-> range_beat.first);

  // An interference weight never exceeds one
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    a_taper_at_most_one : assert property (@(posedge clk) disable iff (!rst_n)
      taper_valid |-> (taper[lane] <= TAPER_W'(32768)));
  end

endmodule

bind sfr_ingest_pipe sfr_ingest_pipe_checker u_sfr_ingest_pipe_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .job_valid   (job_valid),
  .next_valid  (next_valid_q),
  .range_valid (ingest_range_valid),
  .range_beat  (ingest_range_beat),
  .taper_valid (valid_q[4]),
  .taper       (taper_s4)
);
