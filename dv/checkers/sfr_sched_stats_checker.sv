// Engine-time counter assertions

module sfr_sched_stats_checker
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS = NUM_HEADS_MAX,
  localparam int ENGINES   = 2
) (
  input logic                                        clk,
  input logic                                        rst_n,
  input logic            [NUM_HEADS-1:0]             clear,
  input logic            [ENGINES-1:0]               decide,
  input logic            [ENGINES-1:0]               hold,
  input logic            [ENGINES-1:0][HEAD_W-1:0]   hold_head,
  input logic            [ENGINES-1:0]               mark_valid,
  input logic            [ENGINES-1:0]               commit,
  input logic            [ENGINES-1:0]               round_start,
  input logic            [ENGINES-1:0]               all_now,
  input logic            [ENGINES-1:0][1:0]          mark_out,
  input logic            [ENGINES-1:0][NUM_HEADS-1:0][31:0] held_q,
  input sfr_sched_stat_t [NUM_HEADS-1:0]             stat_q
);

  // Every report finds the round mark of its job
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    a_mark_present: assert property (@(posedge clk) disable iff (!rst_n)
      hold[e] |-> mark_valid[e]);

    c_round_backlogged: cover property (@(posedge clk) disable iff (!rst_n)
      commit[e] && mark_out[e][0]);
    c_round_dropped: cover property (@(posedge clk) disable iff (!rst_n)
      commit[e] && !mark_out[e][0]);
  end

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head
    logic [31:0] doppler_seen;
    logic [31:0] angle_seen;

    // A backlog-gated count and the times held for the open round are part of the engine's
    // count, which the same reports build
    assign doppler_seen = stat_q[h].doppler_backlog_time + held_q[0][h];
    assign angle_seen   = stat_q[h].angle_backlog_time + held_q[1][h];

    a_doppler_part: assert property (@(posedge clk) disable iff (!rst_n)
      (stat_q[h].doppler_backlog_time <= doppler_seen) && (doppler_seen <= stat_q[h].doppler_time));
    a_angle_part: assert property (@(posedge clk) disable iff (!rst_n)
      (stat_q[h].angle_backlog_time <= angle_seen) && (angle_seen <= stat_q[h].angle_time));

    // A gated count moves only at a commit of a backlogged round, and then by the round's times
    a_doppler_gate: assert property (@(posedge clk) disable iff (!rst_n)
      !clear[h] |=> (stat_q[h].doppler_backlog_time - $past(stat_q[h].doppler_backlog_time)
                     == (($past(commit[0]) && $past(mark_out[0][0])) ? $past(held_q[0][h])
                                                                      : 32'd0)));
    a_angle_gate: assert property (@(posedge clk) disable iff (!rst_n)
      !clear[h] |=> (stat_q[h].angle_backlog_time - $past(stat_q[h].angle_backlog_time)
                     == (($past(commit[1]) && $past(mark_out[1][0])) ? $past(held_q[1][h])
                                                                      : 32'd0)));

    // The held times take every report of the head, and restart at each commit
    a_doppler_held: assert property (@(posedge clk) disable iff (!rst_n)
      !clear[h] |=> (held_q[0][h] == ($past(commit[0]) ? 32'd0 : $past(held_q[0][h]))
                                     + (($past(hold[0]) && ($past(hold_head[0]) == HEAD_W'(h)))
                                        ? stat_q[h].doppler_time - $past(stat_q[h].doppler_time)
                                        : 32'd0)));
    a_angle_held: assert property (@(posedge clk) disable iff (!rst_n)
      !clear[h] |=> (held_q[1][h] == ($past(commit[1]) ? 32'd0 : $past(held_q[1][h]))
                                     + (($past(hold[1]) && ($past(hold_head[1]) == HEAD_W'(h)))
                                        ? stat_q[h].angle_time - $past(stat_q[h].angle_time)
                                        : 32'd0)));
  end

  logic unused_ok;
  assign unused_ok = ^{decide, round_start, all_now};

endmodule

bind sfr_sched_stats sfr_sched_stats_checker #(
  .NUM_HEADS (NUM_HEADS)
) u_sfr_sched_stats_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .clear       (clear),
  .decide      (decide),
  .hold        (hold),
  .hold_head   (hold_head),
  .mark_valid  (mark_valid),
  .commit      (commit),
  .round_start (round_start),
  .all_now     (all_now),
  .mark_out    (mark_out),
  .held_q      (held_q),
  .stat_q      (stat_q)
);
