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
  input  logic            [NUM_HEADS-1:0]   doppler_sent,
  input  logic            [15:0]            doppler_cost,
  input  logic            [NUM_HEADS-1:0]   angle_backlog,
  input  logic            [NUM_HEADS-1:0]   angle_sent,
  input  logic            [15:0]            angle_cost,
  output sfr_sched_stat_t [NUM_HEADS-1:0]   sched_ctrl_stat
);

  logic            [NUM_HEADS-1:0]  run_q;
  logic                             doppler_all_q;
  logic                             angle_all_q;
  sfr_sched_stat_t [NUM_HEADS-1:0]  stat_q;

  // Sample backlog in the decision cycle, one cycle before the dispatch it gates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      doppler_all_q <= 1'b0;
      angle_all_q   <= 1'b0;
      run_q         <= '0;
    end else begin
      doppler_all_q <= ((doppler_backlog | ~head_enable) == '1) && (head_enable != '0);
      angle_all_q   <= ((angle_backlog | ~head_enable) == '1) && (head_enable != '0);
      run_q         <= ctrl_head_run;
    end
  end

  // Accumulate job costs at dispatch, cleared when the head is started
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
          if (doppler_sent[h]) begin
            stat_q[h].doppler_time <= stat_q[h].doppler_time + 32'(doppler_cost);
            if (doppler_all_q) begin
              stat_q[h].doppler_backlog_time <= stat_q[h].doppler_backlog_time
                                              + 32'(doppler_cost);
            end
          end
          if (angle_sent[h]) begin
            stat_q[h].angle_time <= stat_q[h].angle_time + 32'(angle_cost);
            if (angle_all_q) begin
              stat_q[h].angle_backlog_time <= stat_q[h].angle_backlog_time + 32'(angle_cost);
            end
          end
        end
      end
    end
  end

  assign sched_ctrl_stat = stat_q;

endmodule
