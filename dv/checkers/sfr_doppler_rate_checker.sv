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
  input logic [NUM_HEADS-1:0]                            sched_head_purge,
  input logic                                            doppler_sched_ready,
  input logic                                            doppler_sched_hold_valid,
  input sfr_doppler_hold_t                               doppler_sched_hold,
  input logic                                            doppler_fabric_req_valid,
  input logic                                            doppler_fabric_req_ready,
  input logic                                            doppler_fabric_req_write,
  input sfr_mem_req_t                                    doppler_fabric_req,
  input logic                                            fabric_doppler_rdat_valid,
  input sfr_mem_rdat_t                                   fabric_doppler_rdat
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

  // Engine events, written only when a trace file is named. The cycle count starts at time
  // zero like the testbench's, so the lines line up with its AXI trace.
  int              trace;
  longint unsigned trace_cycle;
  logic            ready_seen;

  initial begin
    string path;
    trace_cycle = 0;
    ready_seen = 1'b0;
    if ($value$plusargs("doppler_trace=%s", path)) trace = $fopen(path, "w");
    else trace = 0;
  end

  // Hold report spacing. The engine feeds the columns of a tile whose reads are
  // complete right after those of the tile before, so two reports of one head's
  // full-height tiles are a transform time apart when the later tile's read data
  // had all returned by the earlier report. This measures the engine without the
  // write responses that the fence waits for.
  longint unsigned read_left [$];
  longint unsigned read_done [int];
  logic            tile_full [int];
  logic [HEAD_W-1:0] tile_head [int];
  longint unsigned tile_budget [int];
  int unsigned     hold_accepted;
  int unsigned     hold_read;
  int unsigned     hold_seen;
  longint unsigned hold_last;
  int unsigned     hold_measured;
  longint unsigned hold_total;
  longint unsigned hold_budget;
  longint unsigned hold_worst;

  initial begin
    hold_accepted = 0;
    hold_read     = 0;
    hold_seen     = 0;
    hold_last     = 0;
    hold_measured = 0;
    hold_total    = 0;
    hold_budget   = 0;
    hold_worst    = 0;
  end

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (rst_n && !purged_q) begin
      // Note each accepted tile's read beats, eight samples each
      if (sched_doppler_valid) begin
        read_left.push_back(
          tile_cycles(sched_snap[sched_doppler_job.tag.head][sched_doppler_job.tag.slot]) / 2);
        tile_full[hold_accepted] =
          full_tile(sched_snap[sched_doppler_job.tag.head][sched_doppler_job.tag.slot]);
        tile_head[hold_accepted] = sched_doppler_job.tag.head;
        tile_budget[hold_accepted] =
          tile_cycles(sched_snap[sched_doppler_job.tag.head][sched_doppler_job.tag.slot]);
        hold_accepted++;
      end

      // Mark a tile read when its last beat returns, tiles being read one at a time
      if (fabric_doppler_rdat_valid && read_left.size() != 0) begin
        read_left[0]--;
        if (read_left[0] == 0) begin
          void'(read_left.pop_front());
          read_done[hold_read] = trace_cycle;
          hold_read++;
        end
      end

      // Measure a report's distance from the one before
      if (doppler_sched_hold_valid) begin
        if (hold_seen != 0 && tile_full[hold_seen] && tile_full[hold_seen - 1]
            && tile_head[hold_seen] == tile_head[hold_seen - 1]
            && read_done.exists(hold_seen) && read_done[hold_seen] < hold_last) begin
          hold_measured++;
          hold_total  += trace_cycle - hold_last;
          hold_budget += tile_budget[hold_seen];
          if (trace_cycle - hold_last > hold_worst) hold_worst = trace_cycle - hold_last;
        end
        hold_last = trace_cycle;
        hold_seen++;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Write the engine's events
  always @(posedge clk) begin
    if (trace != 0 && rst_n) begin
      if (doppler_sched_ready != ready_seen) begin
        $fdisplay(trace, "rdy %0d %0d", trace_cycle, doppler_sched_ready);
      end
      if (sched_doppler_valid) begin
        $fdisplay(trace, "job %0d %0d %0d %0d", trace_cycle, sched_doppler_job.tag.head,
                  sched_doppler_job.tag.slot, sched_doppler_job.tile);
      end
      if (doppler_fabric_req_valid && doppler_fabric_req_ready) begin
        $fdisplay(trace, "%s %0d %0d %0d", doppler_fabric_req_write ? "wreq" : "rreq", trace_cycle,
                  doppler_fabric_req.tag.head, doppler_fabric_req.len);
      end
      if (fabric_doppler_rdat_valid && fabric_doppler_rdat.last) begin
        $fdisplay(trace, "rlast %0d %0d", trace_cycle, fabric_doppler_rdat.head);
      end
      if (doppler_sched_hold_valid) begin
        $fdisplay(trace, "hold %0d %0d %0d %0d", trace_cycle, doppler_sched_hold.tag.head,
                  doppler_sched_hold.tag.slot, doppler_sched_hold.cycles);
      end
      if (doppler_sched_fence_valid) begin
        $fdisplay(trace, "fence %0d %0d %0d %0d", trace_cycle, doppler_sched_fence.tag.head,
                  doppler_sched_fence.tag.slot, doppler_sched_fence.tile);
      end
    end
    ready_seen  <= doppler_sched_ready;
    trace_cycle <= trace_cycle + 1;
  end

  // Fence spacing carries the memory's response jitter, so the budget applies
  // to the sum over the measured tiles. A run that asks for a minimum count
  // fails when fewer tiles were measured.
  final begin
    if (!$value$plusargs("tile_rate_min=%d", minimum)) begin
      minimum = 0;
    end

    // Print both measurements before any check stops the run
    if (measured_q != 0) begin
      $display("Doppler engine: %0d cycles over %0d full-height tiles against %0d at four samples per cycle, %0d at most per tile, worst tile %0d cycles over its own",
               total_q, measured_q, budget_q, worst_q, worst_excess_q);
    end
    if (hold_measured != 0) begin
      $display("Doppler engine: %0d cycles between the hold reports of %0d full-height tiles whose reads were complete, against %0d at four samples per cycle, %0d at most per tile",
               hold_total, hold_measured, hold_budget, hold_worst);
    end

    if (measured_q != 0 && total_q > budget_q && !$test$plusargs("tile_rate_unchecked")) begin
      $error("Doppler engine below four samples per cycle over its full-height tiles");
    end
    if ($test$plusargs("tile_hold_rate")) begin
      if (hold_measured == 0) begin
        $error("Doppler engine: no hold report spacing measured");
      end else if (hold_total > hold_budget) begin
        $error("Doppler engine below four samples per cycle between hold reports");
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
  .sched_head_purge          (sched_head_purge),
  .doppler_sched_ready       (doppler_sched_ready),
  .doppler_sched_hold_valid  (doppler_sched_hold_valid),
  .doppler_sched_hold        (doppler_sched_hold),
  .doppler_fabric_req_valid  (doppler_fabric_req_valid),
  .doppler_fabric_req_ready  (doppler_fabric_req_ready),
  .doppler_fabric_req_write  (doppler_fabric_req_write),
  .doppler_fabric_req        (doppler_fabric_req),
  .fabric_doppler_rdat_valid (fabric_doppler_rdat_valid),
  .fabric_doppler_rdat       (fabric_doppler_rdat)
);
