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

  localparam int TILE_LOG2 = $clog2(TILE_SIZE);

  longint unsigned cycle_q;
  longint unsigned last_fence_q;
  int unsigned     accepted_q;
  int unsigned     fenced_q;
  int unsigned     measured_q;
  longint unsigned worst_q;
  longint unsigned total_q;
  longint unsigned budget_q;
  longint unsigned worst_excess_q;
  int unsigned     minimum;
  logic            full_q;
  logic            backlog_q;
  logic            purged_q;
  logic            measure;

  // Return whether a job's tile has the full height the tile size allows
  function automatic logic full_tile(input sfr_cfg_t cfg);
    return ((32'(1) << (sfr_tile_log2(cfg, TILE_LOG2) + cfg.chirp_log2 + sfr_clog2_rx(cfg.num_rx)))
            == 32'(TILE_SIZE));
  endfunction

  // Return the transform time of a tile at four samples per cycle
  function automatic longint unsigned tile_cycles(input sfr_cfg_t cfg);
    return longint'(cfg.num_rx) << (sfr_tile_log2(cfg, TILE_LOG2) + cfg.chirp_log2 - 2);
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
      budget_q     <= 0;
      worst_excess_q <= 0;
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
          longint unsigned budget;
          budget     = tile_cycles(sched_snap[doppler_sched_fence.tag.head][doppler_sched_fence.tag.slot]);
          measured_q <= measured_q + 1;
          total_q    <= total_q + (cycle_q - last_fence_q);
          budget_q   <= budget_q + budget;
          if (cycle_q - last_fence_q > worst_q) begin
            worst_q <= cycle_q - last_fence_q;
          end
          if (cycle_q - last_fence_q > budget + worst_excess_q) begin
            worst_excess_q <= cycle_q - last_fence_q - budget;
          end
        end
      end
    end
  end

  // Fence spacing carries the memory's response jitter, so the budget applies
  // to the sum over the measured tiles. A run that asks for a minimum count
  // fails when fewer tiles were measured.
  final begin
    if (!$value$plusargs("tile_rate_min=%d", minimum)) begin
      minimum = 0;
    end
    if (measured_q != 0) begin
      $display("Doppler engine: %0d cycles over %0d full-height tiles against %0d at four samples per cycle, %0d at most per tile, worst tile %0d cycles over its own",
               total_q, measured_q, budget_q, worst_q, worst_excess_q);
      if (total_q > budget_q && !$test$plusargs("tile_rate_unchecked")) begin
        $error("Doppler engine below four samples per cycle over its full-height tiles");
      end
    end
    if (measured_q < minimum) begin
      $error("Doppler engine: %0d full-height tiles measured, at least %0d required", measured_q, minimum);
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
