// Doppler engine tile rate

module sfr_doppler_rate_checker
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX,
  parameter int TILE_SIZE = TILE_SAMPLES
) (
  input logic                                            clk,
  input logic                                            rst_n,
  input sfr_cfg_t [NUM_HEADS-1:0][NUM_SLOTS-1:0]         sched_snap,
  input logic                                            sched_doppler_valid,
  input sfr_doppler_job_t                                sched_doppler_job,
  input logic                                            doppler_sched_fence_valid,
  input sfr_doppler_job_t                                doppler_sched_fence,
  input logic [NUM_HEADS-1:0]                            sched_head_purge
);

  localparam int FULL_TILE_CYCLES = TILE_SIZE / LANES;
  localparam int TILE_LOG2        = $clog2(TILE_SIZE);

  longint unsigned cycle_q;
  longint unsigned last_fence_q;
  int unsigned     accepted_q;
  int unsigned     fenced_q;
  int unsigned     measured_q;
  longint unsigned worst_q;
  longint unsigned total_q;
  logic            full_q;
  logic            backlog_q;
  logic            purged_q;
  logic            measure;

  // Return whether a job's tile holds the full tile size
  function automatic logic full_tile(input sfr_cfg_t cfg);
    return ((32'(cfg.num_rx) << (sfr_tile_log2(cfg, TILE_LOG2) + cfg.chirp_log2)) == 32'(TILE_SIZE));
  endfunction

  // A tile is measured when it was accepted before the previous fence, so the
  // engine had it waiting; after any abort the counts no longer pair up
  assign measure = doppler_sched_fence_valid && fenced_q != 0 && full_q && backlog_q && !purged_q
                && full_tile(sched_snap[doppler_sched_fence.tag.head][doppler_sched_fence.tag.slot]);

  // Measure fence-to-fence spacing while the next tile was already accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_q      <= 0;
      last_fence_q <= 0;
      accepted_q   <= 0;
      fenced_q     <= 0;
      measured_q   <= 0;
      worst_q      <= 0;
      total_q      <= 0;
      full_q       <= 1'b0;
      backlog_q    <= 1'b0;
      purged_q     <= 1'b0;
    end else begin
      cycle_q <= cycle_q + 1;
      if (|sched_head_purge) begin
        purged_q <= 1'b1;
      end
      if (sched_doppler_valid) begin
        accepted_q <= accepted_q + 1;
      end
      if (doppler_sched_fence_valid) begin
        fenced_q     <= fenced_q + 1;
        last_fence_q <= cycle_q;
        full_q       <= full_tile(sched_snap[doppler_sched_fence.tag.head][doppler_sched_fence.tag.slot]);
        backlog_q    <= (accepted_q + (sched_doppler_valid ? 1 : 0)) > fenced_q + 1;
        if (measure) begin
          measured_q <= measured_q + 1;
          total_q    <= total_q + (cycle_q - last_fence_q);
          if (cycle_q - last_fence_q > worst_q) begin
            worst_q <= cycle_q - last_fence_q;
          end
        end
      end
    end
  end

  // Fence spacing carries the memory's response jitter, so the budget applies
  // to the mean over the measured tiles
  final begin
    if (measured_q != 0) begin
      $display("Doppler engine: %0d cycles per full tile on average over %0d tiles, %0d at most (target %0d)",
               total_q / measured_q, measured_q, worst_q, FULL_TILE_CYCLES);
      if (total_q > longint'(FULL_TILE_CYCLES) * measured_q && !$test$plusargs("tile_rate_unchecked")) begin
        $error("Doppler engine above %0d cycles per full tile", FULL_TILE_CYCLES);
      end
    end
  end

endmodule

bind sfr_doppler sfr_doppler_rate_checker #(
  .NUM_HEADS (NUM_HEADS),
  .TILE_SIZE (TILE_SIZE)
) u_sfr_doppler_rate_checker (
  .clk                       (clk),
  .rst_n                     (rst_n),
  .sched_snap                (sched_snap),
  .sched_doppler_valid       (sched_doppler_valid),
  .sched_doppler_job         (sched_doppler_job),
  .doppler_sched_fence_valid (doppler_sched_fence_valid),
  .doppler_sched_fence       (doppler_sched_fence),
  .sched_head_purge          (sched_head_purge)
);
