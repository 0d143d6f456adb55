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
  input  logic                              doppler_hold,
  input  logic            [HEAD_W-1:0]      doppler_head,
  input  logic            [HOLD_W-1:0]      doppler_cycles,
  input  logic            [NUM_HEADS-1:0]   angle_backlog,
  input  logic                              angle_hold,
  input  logic            [HEAD_W-1:0]      angle_head,
  input  logic            [HOLD_W-1:0]      angle_cycles,
  output sfr_sched_stat_t [NUM_HEADS-1:0]   sched_ctrl_stat
);

  logic            [NUM_HEADS-1:0]  run_q;
  logic                             doppler_all;
  logic                             angle_all;
  sfr_sched_stat_t [NUM_HEADS-1:0]  stat_q;

  // Backlog of every enabled head in the cycle a hold time is counted
  assign doppler_all = ((doppler_backlog | ~head_enable) == '1) && (head_enable != '0);
  assign angle_all   = ((angle_backlog | ~head_enable) == '1) && (head_enable != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= '0;
    end else begin
      run_q <= ctrl_head_run;
    end
  end

  // Range costs at dispatch and hold times at their reports, cleared when the head is started
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (ctrl_head_run[h] && !run_q[h]) begin
          stat_q[h] <= '0;
        end else begin
          if (range_sent[h]) begin
            stat_q[h].range_time <= stat_q[h].range_time + 32'(range_cost);
          end
          if (doppler_hold && (doppler_head == HEAD_W'(h))) begin
            stat_q[h].doppler_time <= stat_q[h].doppler_time + 32'(doppler_cycles);
            if (doppler_all) begin
              stat_q[h].doppler_backlog_time <= stat_q[h].doppler_backlog_time
                                              + 32'(doppler_cycles);
            end
          end
          if (angle_hold && (angle_head == HEAD_W'(h))) begin
            stat_q[h].angle_time <= stat_q[h].angle_time + 32'(angle_cycles);
            if (angle_all) begin
              stat_q[h].angle_backlog_time <= stat_q[h].angle_backlog_time + 32'(angle_cycles);
            end
          end
        end
      end
    end
  end

  assign sched_ctrl_stat = stat_q;

endmodule
