// Per-head engine-time counters

module sfr_sched_stats
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  logic            [NUM_HEADS-1:0]   ctrl_head_run,
  input  logic            [NUM_HEADS-1:0]   head_enable,
  input  logic            [NUM_HEADS-1:0]   range_sent,
  input  logic            [15:0]            range_cost,
  input  logic            [NUM_HEADS-1:0]   doppler_backlog,
  input  logic                              doppler_decide,
  input  logic            [HEAD_W-1:0]      doppler_decide_head,
  input  logic                              doppler_hold,
  input  logic            [HEAD_W-1:0]      doppler_head,
  input  logic            [HOLD_W-1:0]      doppler_cycles,
  input  logic            [NUM_HEADS-1:0]   angle_backlog,
  input  logic                              angle_decide,
  input  logic            [HEAD_W-1:0]      angle_decide_head,
  input  logic                              angle_hold,
  input  logic            [HEAD_W-1:0]      angle_head,
  input  logic            [HOLD_W-1:0]      angle_cycles,
  output sfr_sched_stat_t [NUM_HEADS-1:0]   sched_ctrl_stat
);

  localparam int ENGINES = 2;
  localparam int DOPPLER = 0;
  localparam int ANGLE = 1;
  localparam int DOPPLER_JOBS = 5;
  localparam int ANGLE_JOBS = 32;

  // Round mark of a dispatched job, kept until its report
  typedef struct packed {
    logic first;
    logic backlogged;
  } round_mark_t;

  logic            [NUM_HEADS-1:0]                      run_q;
  logic            [NUM_HEADS-1:0]                      clear;
  logic                                                 single;
  logic            [ENGINES-1:0][NUM_HEADS-1:0]         backlog;
  logic            [ENGINES-1:0]                        decide;
  logic            [ENGINES-1:0][HEAD_W-1:0]            decide_head;
  logic            [ENGINES-1:0]                        hold;
  logic            [ENGINES-1:0][HEAD_W-1:0]            hold_head;
  logic            [ENGINES-1:0][HOLD_W-1:0]            hold_cycles;
  logic            [ENGINES-1:0]                        all_now;
  logic            [ENGINES-1:0]                        round_start;
  logic            [ENGINES-1:0]                        round_whole_q;
  logic            [ENGINES-1:0]                        started_q;
  logic            [ENGINES-1:0][HEAD_W-1:0]            last_head_q;
  logic            [ENGINES-1:0]                        round_backlogged_q;
  round_mark_t     [ENGINES-1:0]                        mark_in;
  round_mark_t     [ENGINES-1:0]                        mark_out;
  logic            [ENGINES-1:0]                        mark_valid;
  logic            [ENGINES-1:0]                        commit;
  logic            [ENGINES-1:0][NUM_HEADS-1:0][31:0]   held_q;
  sfr_sched_stat_t [NUM_HEADS-1:0]                      stat_q;

  assign backlog[DOPPLER]     = doppler_backlog;
  assign backlog[ANGLE]       = angle_backlog;
  assign decide[DOPPLER]      = doppler_decide;
  assign decide[ANGLE]        = angle_decide;
  assign decide_head[DOPPLER] = doppler_decide_head;
  assign decide_head[ANGLE]   = angle_decide_head;
  assign hold[DOPPLER]        = doppler_hold;
  assign hold[ANGLE]          = angle_hold;
  assign hold_head[DOPPLER]   = doppler_head;
  assign hold_head[ANGLE]     = angle_head;
  assign hold_cycles[DOPPLER] = doppler_cycles;
  assign hold_cycles[ANGLE]   = angle_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else begin
      run_q <= ctrl_head_run;
    end
  end

  assign clear  = ctrl_head_run & ~run_q;
  assign single = (head_enable != '0) && ((head_enable & (head_enable - 1'b1)) == '0);

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    // Every enabled head backlogged in this cycle
    assign all_now[e] = (head_enable != '0) && ((backlog[e] | ~head_enable) == '1);

    // A decision for a lower head than the last one, or any decision of a lone head, starts a
    // round. The jobs before the first such decision after reset belong to no whole round.
    assign round_start[e] = decide[e] && started_q[e]
                         && (single || (decide_head[e] < last_head_q[e]));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        started_q[e]          <= 1'b0;
        last_head_q[e]        <= '0;
        round_whole_q[e]      <= 1'b0;
        round_backlogged_q[e] <= 1'b0;
      end else begin
        if (decide[e]) begin
          started_q[e]   <= 1'b1;
          last_head_q[e] <= decide_head[e];
        end
        if (round_start[e]) begin
          round_whole_q[e]      <= 1'b1;
          round_backlogged_q[e] <= all_now[e];
        end else begin
          round_backlogged_q[e] <= round_backlogged_q[e] && all_now[e];
        end
      end
    end

    // The first job of a round carries the verdict of the round before it, which ends in the
    // job's own decision cycle
    assign mark_in[e].first      = round_start[e];
    assign mark_in[e].backlogged = round_whole_q[e] && round_backlogged_q[e] && all_now[e];

    localparam int MARK_DEPTH = (e == DOPPLER) ? DOPPLER_JOBS : ANGLE_JOBS;

    /* verilator lint_off UNUSEDSIGNAL */
    // Marks follow the jobs in dispatch order, as the charges do, so they need no room check
    logic                            mark_room;
    logic [$clog2(MARK_DEPTH+1)-1:0] mark_count;
    /* verilator lint_on UNUSEDSIGNAL */

    sfr_fifo #(
      .T     (round_mark_t),
      .DEPTH (MARK_DEPTH)
    ) u_marks (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .in_valid  (decide[e]),
      .in_ready  (mark_room),
      .in_data   (mark_in[e]),
      .out_valid (mark_valid[e]),
      .out_ready (hold[e]),
      .out_data  (mark_out[e]),
      .count     (mark_count)
    );

    assign commit[e] = hold[e] && mark_valid[e] && mark_out[e].first;

    // Hold the engine times of the current round until the next round's first report
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        held_q[e] <= '0;
      end else begin
        for (int h = 0; h < NUM_HEADS; h++) begin
          logic here;
          here = hold[e] && (hold_head[e] == HEAD_W'(h));
          if (clear[h]) begin
            held_q[e][h] <= '0;
          end else if (commit[e]) begin
            held_q[e][h] <= here ? 32'(hold_cycles[e]) : 32'd0;
          end else if (here) begin
            held_q[e][h] <= held_q[e][h] + 32'(hold_cycles[e]);
          end
        end
      end
    end
  end

  // Range costs at dispatch, hold times at their reports and whole backlogged rounds at their
  // commit, cleared when the head is started
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (clear[h]) begin
          stat_q[h] <= '0;
        end else begin
          if (range_sent[h]) begin
            stat_q[h].range_time <= stat_q[h].range_time + 32'(range_cost);
          end
          if (doppler_hold && (doppler_head == HEAD_W'(h))) begin
            stat_q[h].doppler_time <= stat_q[h].doppler_time + 32'(doppler_cycles);
          end
          if (commit[DOPPLER] && mark_out[DOPPLER].backlogged) begin
            stat_q[h].doppler_backlog_time <= stat_q[h].doppler_backlog_time + held_q[DOPPLER][h];
          end
          if (angle_hold && (angle_head == HEAD_W'(h))) begin
            stat_q[h].angle_time <= stat_q[h].angle_time + 32'(angle_cycles);
          end
          if (commit[ANGLE] && mark_out[ANGLE].backlogged) begin
            stat_q[h].angle_backlog_time <= stat_q[h].angle_backlog_time + held_q[ANGLE][h];
          end
        end
      end
    end
  end

  assign sched_ctrl_stat = stat_q;

endmodule
