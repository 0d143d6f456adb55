// Doppler engine tile rate

module sfr_doppler_rate_checker
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS = NUM_HEADS_MAX,
  parameter int  TILE_SIZE = TILE_SAMPLES,
  localparam int TURN_W    = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1
) (
  input logic                                    clk,
  input logic                                    rst_n,
  input sfr_cfg_t [NUM_HEADS-1:0][NUM_SLOTS-1:0] sched_snap,
  input logic                                    sched_doppler_valid,
  input sfr_doppler_job_t                        sched_doppler_job,
  input logic                                    doppler_sched_ready,
  input logic                                    doppler_sched_fence_valid,
  input sfr_doppler_job_t                        doppler_sched_fence,
  input logic [NUM_HEADS-1:0]                    sched_head_purge,
  input logic                                    doppler_sched_hold_valid,
  input sfr_doppler_hold_t                       doppler_sched_hold,
  input logic                                    doppler_fabric_req_valid,
  input logic                                    doppler_fabric_req_ready,
  input logic                                    doppler_fabric_req_write,
  input sfr_mem_req_t                            doppler_fabric_req,
  input logic                                    fabric_doppler_rdat_valid,
  input sfr_mem_rdat_t                           fabric_doppler_rdat,
  input logic [TURN_W-1:0]                       sched_doppler_turn
);

  localparam int TILE_LOG2 = $clog2(TILE_SIZE);

  // Return whether a job's tile has the full height the tile size allows
  function automatic logic full_tile(input sfr_cfg_t cfg);
    return ((32'(1) << (sfr_tile_log2(cfg, TILE_LOG2) + cfg.chirp_log2 + sfr_clog2_rx(cfg.num_rx)))
            == 32'(TILE_SIZE));
  endfunction

  // Return the transform time of a tile at four samples per cycle
  function automatic longint unsigned tile_cycles(input sfr_cfg_t cfg);
    return longint'(cfg.num_rx) << (sfr_tile_log2(cfg, TILE_LOG2) + cfg.chirp_log2 - 2);
  endfunction

  longint unsigned cycle;
  logic            purged;
  int              trace;
  logic            ready_seen;
  int unsigned     minimum;

  initial begin
    string path;
    cycle      = 0;
    purged     = 1'b0;
    ready_seen = 1'b0;
    if ($value$plusargs("doppler_trace=%s", path)) trace = $fopen(path, "w");
    else trace = 0;
  end

  // Tile starts at the engine's ports. Once both tile buffers are in use, the
  // engine raises its ready when the tile two starts back has left the
  // transform, so the next rise of the ready after a start comes when the tile
  // before that start has left it. The distance between those two rises is
  // the engine time of that tile when its read data had all returned by the
  // first rise. A tile is measured through the pair of starts made of its own
  // and the next one, which must be of one head with no other head's turn
  // between them.
  typedef struct {
    longint unsigned cycle;
    int unsigned     head;
    logic            full;
    longint unsigned budget;
    logic            gated;
    logic            split;
  } start_t;

  start_t          starts[$];
  longint unsigned read_left[$];
  longint unsigned read_done[int];
  int unsigned     started;
  int unsigned     read_count;
  longint unsigned rise_cycle;
  logic            low_since_start;
  logic            other_turn;
  logic            pending;
  longint unsigned pending_rise;
  longint unsigned pending_budget;
  int unsigned     pair_measured;
  int unsigned     pair_split;
  int unsigned     pair_waited;
  int unsigned     pair_partial;
  longint unsigned pair_total;
  longint unsigned pair_budget;
  longint unsigned pair_worst;
  longint unsigned pair_worst_excess;

  initial begin
    started           = 0;
    read_count        = 0;
    rise_cycle        = 0;
    low_since_start   = 1'b0;
    other_turn        = 1'b0;
    pending           = 1'b0;
    pending_rise      = 0;
    pending_budget    = 0;
    pair_measured     = 0;
    pair_split        = 0;
    pair_waited       = 0;
    pair_partial      = 0;
    pair_total        = 0;
    pair_budget       = 0;
    pair_worst        = 0;
    pair_worst_excess = 0;
  end

  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    // Stop measuring after any abort, since the counts no longer pair up
    if (rst_n && |sched_head_purge) purged = 1'b1;

    if (rst_n && !purged) begin
      // Close a measurement at the next rise of the ready
      if (doppler_sched_ready && !ready_seen) begin
        rise_cycle = cycle;
        if (pending) begin
          longint unsigned spacing;
          spacing = cycle - pending_rise;
          pair_measured++;
          pair_total  += spacing;
          pair_budget += pending_budget;
          if (spacing > pair_worst) pair_worst = spacing;
          if (spacing > pending_budget + pair_worst_excess) begin
            pair_worst_excess = spacing - pending_budget;
          end
          pending = 1'b0;
        end
      end
      if (!doppler_sched_ready) low_since_start = 1'b1;

      // Mark a tile read when its last beat returns, tiles being read one at a time
      if (fabric_doppler_rdat_valid && read_left.size() != 0) begin
        read_left[0]--;
        if (read_left[0] == 0) begin
          void'(read_left.pop_front());
          read_done[read_count] = cycle;
          read_count++;
        end
      end

      // Note another head's turn between two starts
      if (!sched_doppler_valid && starts.size() != 0
          && int'(sched_doppler_turn) != starts[$].head) begin
        other_turn = 1'b1;
      end

      // Take a start and judge the pair that it closes
      if (sched_doppler_valid && doppler_sched_ready) begin
        start_t   start;
        sfr_cfg_t cfg;
        cfg          = sched_snap[sched_doppler_job.tag.head][sched_doppler_job.tag.slot];
        start.cycle  = cycle;
        start.head   = int'(sched_doppler_job.tag.head);
        start.full   = full_tile(cfg);
        start.budget = tile_cycles(cfg);
        start.gated  = low_since_start;
        start.split  = other_turn || (starts.size() != 0 && starts[$].head != start.head);
        read_left.push_back(tile_cycles(cfg) / 2);

        // A start before the awaited rise means the engine had a free buffer
        if (pending) pair_waited++;
        pending = 1'b0;
        if (starts.size() != 0) begin
          if (start.split) begin
            pair_split++;
          end else if (!starts[$].full) begin
            pair_partial++;
          end else if (!start.gated || !read_done.exists(started - 1)
                       || read_done[started - 1] >= rise_cycle) begin
            pair_waited++;
          end else begin
            pending        = 1'b1;
            pending_rise   = rise_cycle;
            pending_budget = starts[$].budget;
          end
        end
        starts.push_back(start);
        if (starts.size() > 2) void'(starts.pop_front());
        started++;
        low_since_start = 1'b0;
        other_turn      = 1'b0;
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  // Fence spacing, printed for comparison. It carries the write-back's
  // response latency and the write arbiter's order, so it is not checked.
  longint unsigned last_fence_q;
  int unsigned     accepted_q;
  int unsigned     fenced_q;
  int unsigned     fence_measured_q;
  longint unsigned fence_worst_q;
  longint unsigned fence_total_q;
  longint unsigned fence_budget_q;
  logic            fence_full_q;
  logic            fence_backlog_q;
  logic            fence_measure;

  assign fence_measure = doppler_sched_fence_valid && fenced_q != 0 && fence_full_q
                      && fence_backlog_q && !purged
                      && full_tile(sched_snap[doppler_sched_fence.tag.head][doppler_sched_fence.tag.slot]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_fence_q     <= 0;
      accepted_q       <= 0;
      fenced_q         <= 0;
      fence_measured_q <= 0;
      fence_worst_q    <= 0;
      fence_total_q    <= 0;
      fence_budget_q   <= 0;
      fence_full_q     <= 1'b0;
      fence_backlog_q  <= 1'b0;
    end else begin
      if (sched_doppler_valid) begin
        accepted_q <= accepted_q + 1;
      end
      if (doppler_sched_fence_valid) begin
        fenced_q        <= fenced_q + 1;
        last_fence_q    <= cycle;
        fence_full_q    <= full_tile(sched_snap[doppler_sched_fence.tag.head][doppler_sched_fence.tag.slot]);
        fence_backlog_q <= (accepted_q + (sched_doppler_valid ? 1 : 0)) > fenced_q + 1;
        if (fence_measure) begin
          fence_measured_q <= fence_measured_q + 1;
          fence_total_q    <= fence_total_q + (cycle - last_fence_q);
          fence_budget_q   <= fence_budget_q
                            + tile_cycles(sched_snap[doppler_sched_fence.tag.head][doppler_sched_fence.tag.slot]);
          if (cycle - last_fence_q > fence_worst_q) begin
            fence_worst_q <= cycle - last_fence_q;
          end
        end
      end
    end
  end

  // Write the engine's events when a trace file is named. The cycle count
  // starts at time zero like the testbench's, so the lines line up with its
  // AXI trace.
  always @(posedge clk) begin
    if (trace != 0 && rst_n) begin
      if (doppler_sched_ready != ready_seen) begin
        $fdisplay(trace, "rdy %0d %0d", cycle, doppler_sched_ready);
      end
      if (sched_doppler_valid) begin
        $fdisplay(trace, "job %0d %0d %0d %0d", cycle, sched_doppler_job.tag.head,
                  sched_doppler_job.tag.slot, sched_doppler_job.tile);
      end
      if (doppler_fabric_req_valid && doppler_fabric_req_ready) begin
        $fdisplay(trace, "%s %0d %0d %0d", doppler_fabric_req_write ? "wreq" : "rreq", cycle,
                  doppler_fabric_req.tag.head, doppler_fabric_req.len);
      end
      if (fabric_doppler_rdat_valid && fabric_doppler_rdat.last) begin
        $fdisplay(trace, "rlast %0d %0d", cycle, fabric_doppler_rdat.head);
      end
      if (doppler_sched_hold_valid) begin
        $fdisplay(trace, "hold %0d %0d %0d %0d", cycle, doppler_sched_hold.tag.head,
                  doppler_sched_hold.tag.slot, doppler_sched_hold.cycles);
      end
      if (doppler_sched_fence_valid) begin
        $fdisplay(trace, "fence %0d %0d %0d %0d", cycle, doppler_sched_fence.tag.head,
                  doppler_sched_fence.tag.slot, doppler_sched_fence.tile);
      end
    end
  end

  // Advance the cycle count after every block above has used it
  always @(posedge clk) begin
    ready_seen <= doppler_sched_ready;
    cycle      <= cycle + 1;
  end

  // Check the start spacing over the measured pairs. A run that asks for a
  // minimum count fails when fewer pairs were measured.
  final begin
    if (!$value$plusargs("tile_rate_min=%d", minimum)) begin
      minimum = 0;
    end

    $display("Doppler engine: %0d cycles for %0d tiles measured at the engine's ports against %0d at four samples per cycle, %0d at most per tile, worst tile %0d cycles over its own; %0d pairs skipped as split by another head's turn, %0d as not back to back, %0d as not full height",
             pair_total, pair_measured, pair_budget, pair_worst, pair_worst_excess, pair_split,
             pair_waited, pair_partial);
    if (fence_measured_q != 0) begin
      $display("Doppler engine: %0d cycles between the fences of %0d full-height tiles against %0d at four samples per cycle, %0d at most per tile (not checked)",
               fence_total_q, fence_measured_q, fence_budget_q, fence_worst_q);
    end

    if (pair_measured != 0 && pair_total > pair_budget && !$test$plusargs("tile_rate_unchecked")) begin
      $error("Doppler engine below four samples per cycle at its ports");
    end
    if (pair_measured < minimum) begin
      $error("Doppler engine: %0d tiles measured at its ports, at least %0d required", pair_measured,
           minimum);
    end
    if (trace != 0) $fclose(trace);
  end

endmodule

bind sfr_top sfr_doppler_rate_checker #(
  .NUM_HEADS (NUM_HEADS),
  .TILE_SIZE (TILE_SIZE)
) u_sfr_doppler_rate_checker (
  .clk                       (clk),
  .rst_n                     (rst_n),
  .sched_snap                (sched_snap),
  .sched_doppler_valid       (sched_doppler_valid),
  .sched_doppler_job         (sched_doppler_job),
  .doppler_sched_ready       (doppler_sched_ready),
  .doppler_sched_fence_valid (doppler_sched_fence_valid),
  .doppler_sched_fence       (doppler_sched_fence),
  .sched_head_purge          (sched_head_purge),
  .doppler_sched_hold_valid  (doppler_sched_hold_valid),
  .doppler_sched_hold        (doppler_sched_hold),
  .doppler_fabric_req_valid  (client_fabric_req_valid[CLIENT_DOPPLER]),
  .doppler_fabric_req_ready  (client_fabric_req_ready[CLIENT_DOPPLER]),
  .doppler_fabric_req_write  (client_fabric_req_write[CLIENT_DOPPLER]),
  .doppler_fabric_req        (client_fabric_req[CLIENT_DOPPLER]),
  .fabric_doppler_rdat_valid (fabric_client_rdat_valid[CLIENT_DOPPLER]),
  .fabric_doppler_rdat       (fabric_client_rdat),
  .sched_doppler_turn        (u_sched.doppler_decide_head)
);
