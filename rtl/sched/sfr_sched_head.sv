// Scheduler context of one head

module sfr_sched_head
  import sfr_pkg::*;
#(
  parameter logic [HEAD_W-1:0] HEAD = '0,
  parameter int DRAIN_TIMEOUT_LOG2  = 20,
  parameter int TILE_SIZE           = TILE_SAMPLES,
  localparam int BYTES_W            = 18
) (
  input  logic                                    clk,
  input  logic                                    rst_n,
  input  sfr_cfg_t                                ctrl_cfg_next,
  input  logic                                    ctrl_head_run,
  input  logic                                    ctrl_abort,

  // Frame events from ingest
  input  logic                                    ingest_frame_start,
  input  logic                                    ingest_frame_accept,
  input  logic                                    ingest_frame_end,
  input  logic                                    ingest_frame_drop,

  // Progress reports, already filtered to this head
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                                    cube_written_valid,
  input  sfr_tag_t                                cube_written,
  input  logic                                    doppler_fence_valid,
  input  sfr_doppler_job_t                        doppler_fence,
  input  logic                                    angle_done_valid,
  input  sfr_tag_t                                angle_done,
  input  logic                                    output_summary_valid,
  input  sfr_tag_t                                output_summary,
  input  logic [3:0]                              sat_valid,
  input  sfr_tag_t [3:0]                          sat_tag,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [NUM_SLOTS-1:0]                    slot_busy,

  // Hold report of one of this head's angle items
  input  logic                                    angle_hold_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  input  sfr_angle_hold_t                         angle_hold,
  /* verilator lint_on UNUSEDSIGNAL */

  // Dispatches of this head
  input  logic                                    range_sent,
  input  logic                                    doppler_sent,
  input  logic                                    doppler_sent_slot,

  // Slot views
  output sfr_cfg_t        [NUM_SLOTS-1:0]         slot_snap,
  output logic            [NUM_SLOTS-1:0][EPOCH_W-1:0] slot_epoch,
  output logic            [NUM_SLOTS-1:0][FRAME_W-1:0] slot_frame,
  output sfr_slot_state_e [NUM_SLOTS-1:0]         slot_state,
  output logic            [NUM_SLOTS-1:0]         slot_sat,
  output logic            [NUM_SLOTS-1:0]         slot_late,
  output logic                                    head_purge,
  output logic                                    head_drained,
  output logic                                    evt_deadline_miss,
  output logic                                    evt_drain_timeout,
  output logic                                    ingest_slot_free,
  output logic                                    ingest_slot,

  // Range candidate
  output logic                                    range_tag_valid,
  output sfr_tag_t                                range_tag,
  output logic [15:0]                             range_cost,

  // Doppler candidate
  output logic                                    doppler_valid,
  output sfr_doppler_job_t                        doppler_job,
  output logic [15:0]                             doppler_cost,
  output logic [BYTES_W-1:0]                      doppler_bytes,

  // Angle admission of the cell at the head of the queue
  /* verilator lint_off UNUSEDSIGNAL */
  input  sfr_cell_t                               detect_cell,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                                    angle_cell_ok,
  output logic                                    angle_stale,
  output logic [15:0]                             angle_cost,
  output logic [BYTES_W-1:0]                      angle_bytes
);

  localparam int TILE_CNT_W = TILE_IDX_W + 1;
  localparam int ANGLE_MARKER_COST = 16;
  localparam int ANGLE_MARKER_BYTES = 16;
  localparam int CC_CNT_W = 14;
  localparam int DRAIN_W = DRAIN_TIMEOUT_LOG2 + 1;

  // Slot registers
  sfr_slot_state_e [NUM_SLOTS-1:0]                  state_q;
  sfr_slot_state_e [NUM_SLOTS-1:0]                  state_next;
  logic            [NUM_SLOTS-1:0][EPOCH_W-1:0]     epoch_q;
  logic            [NUM_SLOTS-1:0][EPOCH_W-1:0]     epoch_next;
  logic            [NUM_SLOTS-1:0][FRAME_W-1:0]     frame_q;
  sfr_cfg_t        [NUM_SLOTS-1:0]                  snap_q;
  logic            [NUM_SLOTS-1:0]                  sat_q;
  logic            [NUM_SLOTS-1:0]                  late_q;
  logic            [NUM_SLOTS-1:0]                  done_q;
  logic            [NUM_SLOTS-1:0][TILE_CNT_W-1:0]  next_tile_q;
  logic            [NUM_SLOTS-1:0][TILE_CNT_W-1:0]  fenced_q;
  logic            [NUM_SLOTS-1:0][CC_CNT_W-1:0]    cc_sent_q;
  logic            [NUM_SLOTS-1:0]                  timing_q;
  logic            [NUM_SLOTS-1:0][31:0]            remaining_q;

  // Geometry derived from the snapshots
  logic            [NUM_SLOTS-1:0][3:0]             tile_log2_q;
  logic            [NUM_SLOTS-1:0][3:0]             tiles_log2_q;
  logic            [NUM_SLOTS-1:0][15:0]            tile_cost_q;
  logic            [NUM_SLOTS-1:0][CC_CNT_W-1:0]    cc_total_q;
  logic            [NUM_SLOTS-1:0][15:0]            range_cost_q;
  logic            [NUM_SLOTS-1:0][8:0]             vc_product_q;
  logic            [NUM_SLOTS-1:0][8:0]             vc_count_q;
  logic            [NUM_SLOTS-1:0][BYTES_W-1:0]     tile_bytes_q;
  logic            [NUM_SLOTS-1:0][BYTES_W-1:0]     cell_bytes_q;
  logic            [NUM_SLOTS-1:0][15:0]            cell_cost_q;
  logic            [NUM_SLOTS-1:0]                  cell_cost_set_q;

  // Head registers
  logic                       older_q;
  logic                       open_valid_q;
  logic                       open_slot_q;
  logic                       purge_q;
  logic                       purge_next;
  logic [DRAIN_W-1:0]         drain_count_q;
  logic                       drain_late_q;
  logic                       run_q;
  logic [FRAME_W-1:0]         frame_count_q;
  logic                       slot_free_q;
  logic                       slot_sel_q;
  logic                       drained_q;
  logic                       miss_q;
  logic                       drain_timeout_q;

  // Per-slot event decode
  logic [NUM_SLOTS-1:0]       accept_here;
  logic [NUM_SLOTS-1:0]       abort_here;
  logic [NUM_SLOTS-1:0]       drop_here;
  logic [NUM_SLOTS-1:0]       written_here;
  logic [NUM_SLOTS-1:0]       fence_here;
  logic [NUM_SLOTS-1:0]       done_here;
  logic [NUM_SLOTS-1:0]       summary_here;
  logic [NUM_SLOTS-1:0]       sent_here;
  logic [NUM_SLOTS-1:0]       range_here;
  logic [NUM_SLOTS-1:0]       sat_here;
  logic [NUM_SLOTS-1:0]       release_here;
  logic [NUM_SLOTS-1:0]       end_here;
  logic [NUM_SLOTS-1:0]       miss_here;
  logic [NUM_SLOTS-1:0]       tiles_left;
  logic [NUM_SLOTS-1:0]       last_fence;
  logic [NUM_SLOTS-1:0]       doppler_cand;
  logic [NUM_SLOTS-1:0]       range_cand;
  logic                       run_rise;
  logic                       newer;
  logic                       older_yields;
  logic                       doppler_slot;
  logic                       range_slot;
  logic                       cell_slot;
  logic                       cell_stale;
  logic [RANGE_BIN_W-1:0]     cell_tile;

  assign run_rise = ctrl_head_run && !run_q;
  assign newer    = !older_q;

  // Decode events per slot
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      accept_here[s]  = ingest_frame_start && ingest_frame_accept && (slot_sel_q == 1'(s));
      abort_here[s]   = ctrl_abort && ((state_q[s] != SLOT_FREE) || accept_here[s]);
      drop_here[s]    = ingest_frame_drop && open_valid_q && (open_slot_q == 1'(s))
                     && (state_q[s] == SLOT_FILLING);
      written_here[s] = cube_written_valid && (cube_written.slot == 1'(s))
                     && (cube_written.epoch == epoch_q[s]) && (state_q[s] == SLOT_FILLING);
      fence_here[s]   = doppler_fence_valid && (doppler_fence.tag.slot == 1'(s))
                     && (doppler_fence.tag.epoch == epoch_q[s])
                     && (state_q[s] == SLOT_TRANSFORMING)
                     && (TILE_CNT_W'(doppler_fence.tile) == fenced_q[s]);
      done_here[s]    = angle_done_valid && (angle_done.slot == 1'(s))
                     && (angle_done.epoch == epoch_q[s]) && (state_q[s] == SLOT_GATHERING);
      summary_here[s] = output_summary_valid && (output_summary.slot == 1'(s))
                     && (output_summary.epoch == epoch_q[s]);
      sent_here[s]    = doppler_sent && (doppler_sent_slot == 1'(s));
      range_here[s]   = range_sent && (range_slot == 1'(s));
      end_here[s]     = ingest_frame_end && open_valid_q && (open_slot_q == 1'(s))
                     && (state_q[s] == SLOT_FILLING);
      sat_here[s]     = 1'b0;
      for (int k = 0; k < 4; k++) begin
        if (sat_valid[k] && (sat_tag[k].slot == 1'(s)) && (sat_tag[k].epoch == epoch_q[s])
            && (state_q[s] != SLOT_FREE)) begin
          sat_here[s] = 1'b1;
        end
      end
      tiles_left[s]   = (next_tile_q[s] >> tiles_log2_q[s]) == '0;
      last_fence[s]   = (fenced_q[s] + 1'b1) == (TILE_CNT_W'(1) << tiles_log2_q[s]);
      release_here[s] = (slot_busy[s] == 1'b0)
                     && (((state_q[s] == SLOT_GATHERING) && done_q[s])
                      || (state_q[s] == SLOT_ABORTING));
      miss_here[s]    = timing_q[s] && (remaining_q[s] == '0) && !late_q[s]
                     && !accept_here[s] && !abort_here[s] && !drop_here[s]
                     && (state_next[s] != SLOT_FREE);
    end
  end

  // Slot state and epoch
  always_comb begin
    state_next = state_q;
    epoch_next = epoch_q;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (abort_here[s] || drop_here[s]) begin
        state_next[s] = SLOT_ABORTING;
        epoch_next[s] = epoch_q[s] + 1'b1;
      end else if (accept_here[s]) begin
        state_next[s] = SLOT_FILLING;
      end else begin
        unique case (state_q[s])
          SLOT_FILLING: begin
            if (written_here[s]) begin
              state_next[s] = SLOT_WRITTEN;
            end
          end
          SLOT_WRITTEN: begin
            if (sent_here[s]) begin
              state_next[s] = SLOT_TRANSFORMING;
            end
          end
          SLOT_TRANSFORMING: begin
            if (fence_here[s] && last_fence[s]) begin
              state_next[s] = SLOT_GATHERING;
            end
          end
          SLOT_GATHERING, SLOT_ABORTING: begin
            if (release_here[s]) begin
              state_next[s] = SLOT_FREE;
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= '{default: SLOT_FREE};
      epoch_q <= '0;
    end else begin
      state_q <= state_next;
      epoch_q <= epoch_next;
    end
  end

  // Snapshot and frame number at accept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_q  <= '0;
      frame_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (accept_here[s]) begin
          snap_q[s]  <= ctrl_cfg_next;
          frame_q[s] <= run_rise ? '0 : frame_count_q;
        end
      end
    end
  end

  // Derive the slot geometry one cycle after the snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tile_log2_q  <= '0;
      tiles_log2_q <= '0;
      tile_cost_q  <= '0;
      cc_total_q   <= '0;
      range_cost_q <= '0;
      vc_product_q <= '0;
      vc_count_q   <= '0;
      tile_bytes_q <= '0;
      cell_bytes_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic [3:0]  tile_log2;
        logic [15:0] feed_cycles;
        logic [31:0] vc_samples;
        tile_log2       = sfr_tile_log2(snap_q[s], $clog2(TILE_SIZE));
        // Extraction never takes longer than the transform of a range bin, so a tile's
        // estimate is its feed time
        feed_cycles     = 16'((32'(snap_q[s].num_rx) << (tile_log2 + snap_q[s].chirp_log2)) >> 2);
        vc_samples      = 32'(vc_count_q[s]) << (tile_log2_q[s] + sfr_dprime_log2(snap_q[s]));
        tile_log2_q[s]  <= tile_log2;
        tiles_log2_q[s] <= snap_q[s].range_log2 - tile_log2;
        tile_cost_q[s]  <= feed_cycles;
        cc_total_q[s]   <= CC_CNT_W'(32'(snap_q[s].num_rx) << snap_q[s].chirp_log2);
        range_cost_q[s] <= 16'((32'd1 << snap_q[s].range_log2) >> 2);

        // Channels per cell, through two registers as every product
        vc_product_q[s] <= 9'(snap_q[s].num_tx * snap_q[s].num_rx);
        vc_count_q[s]   <= vc_product_q[s];

        // Byte costs of a tile (reads and write-back beats) and of a cell (gather and record)
        tile_bytes_q[s] <= BYTES_W'((32'(snap_q[s].num_rx) << (tile_log2_q[s]
                                                              + snap_q[s].chirp_log2 + 4'd2))
                                    + (((vc_samples + 32'd7) >> 3) << 5));
        cell_bytes_q[s] <= BYTES_W'((((32'(vc_count_q[s]) << 2) + 32'd59) >> 5 << 5) + 32'd16);
      end
    end
  end

  // Angle estimate of each slot: a lower bound until the first cell with data reports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cell_cost_q     <= '0;
      cell_cost_set_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic [15:0] pairs;
        logic [15:0] row_beats;
        pairs     = 16'((32'(vc_count_q[s]) + 32'd1) >> 1);
        row_beats = 16'(32'd1 << (snap_q[s].az_log2 - 3'd2));
        if (accept_here[s]) begin
          cell_cost_set_q[s] <= 1'b0;
        end else if (angle_hold_valid && angle_hold.data && (angle_hold.slot == 1'(s))
                     && !cell_cost_set_q[s]) begin
          cell_cost_set_q[s] <= 1'b1;
          cell_cost_q[s]     <= angle_hold.cycles;
        end else if (!cell_cost_set_q[s]) begin
          cell_cost_q[s] <= (pairs > row_beats) ? pairs : row_beats;
        end
      end
    end
  end

  // Tile, fence and channel-chirp counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_tile_q <= '0;
      fenced_q    <= '0;
      cc_sent_q   <= '0;
      done_q      <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (accept_here[s]) begin
          next_tile_q[s] <= '0;
          fenced_q[s]    <= '0;
          cc_sent_q[s]   <= '0;
          done_q[s]      <= 1'b0;
        end else begin
          if (sent_here[s]) begin
            next_tile_q[s] <= next_tile_q[s] + 1'b1;
          end
          if (fence_here[s]) begin
            fenced_q[s] <= fenced_q[s] + 1'b1;
          end
          if (range_here[s]) begin
            cc_sent_q[s] <= cc_sent_q[s] + 1'b1;
          end
          if (done_here[s] && !abort_here[s]) begin
            done_q[s] <= 1'b1;
          end
        end
      end
    end
  end

  // Sticky saturation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (accept_here[s]) begin
          sat_q[s] <= 1'b0;
        end else if (sat_here[s]) begin
          sat_q[s] <= 1'b1;
        end
      end
    end
  end

  // Deadline monitors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timing_q    <= '0;
      remaining_q <= '0;
      late_q      <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (accept_here[s]) begin
          timing_q[s] <= 1'b0;
          late_q[s]   <= 1'b0;
        end else if (abort_here[s] || drop_here[s] || (state_next[s] == SLOT_FREE)) begin
          timing_q[s] <= 1'b0;
        end else if (end_here[s]) begin
          timing_q[s]    <= 1'b1;
          remaining_q[s] <= snap_q[s].deadline;
        end else if (timing_q[s]) begin
          if (remaining_q[s] == '0) begin
            timing_q[s] <= 1'b0;
            late_q[s]   <= 1'b1;
          end else if (summary_here[s]) begin
            timing_q[s] <= 1'b0;
          end else begin
            remaining_q[s] <= remaining_q[s] - 1'b1;
          end
        end
      end
    end
  end

  // Frame counter and ingest's open frame
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q         <= 1'b0;
      frame_count_q <= '0;
      open_valid_q  <= 1'b0;
      open_slot_q   <= 1'b0;
      older_q       <= 1'b0;
    end else begin
      run_q <= ctrl_head_run;
      if (run_rise) begin
        frame_count_q <= ingest_frame_start ? FRAME_W'(1) : '0;
      end else if (ingest_frame_start) begin
        frame_count_q <= frame_count_q + 1'b1;
      end
      if (ingest_frame_start && ingest_frame_accept) begin
        open_valid_q <= 1'b1;
        open_slot_q  <= slot_sel_q;
        older_q      <= (state_q[!slot_sel_q] == SLOT_FREE) ? slot_sel_q : !slot_sel_q;
      end else if (ingest_frame_start || ingest_frame_end || ingest_frame_drop || purge_q) begin
        open_valid_q <= 1'b0;
      end
    end
  end

  // Purge and drain
  always_comb begin
    purge_next = purge_q;
    if (ctrl_abort) begin
      purge_next = 1'b1;
    end else if (purge_q && (state_q[0] == SLOT_FREE) && (state_q[1] == SLOT_FREE)) begin
      purge_next = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      purge_q         <= 1'b0;
      drained_q       <= 1'b0;
      drain_count_q   <= '0;
      drain_late_q    <= 1'b0;
      drain_timeout_q <= 1'b0;
    end else begin
      purge_q         <= purge_next;
      drained_q       <= purge_q && !purge_next;
      drain_timeout_q <= 1'b0;
      if (ctrl_abort && !purge_q) begin
        drain_count_q <= '0;
        drain_late_q  <= 1'b0;
      end else if (purge_q && !drain_late_q) begin
        drain_count_q <= drain_count_q + 1'b1;
        if (drain_count_q == DRAIN_W'((1 << DRAIN_TIMEOUT_LOG2) - 1)) begin
          drain_late_q    <= 1'b1;
          drain_timeout_q <= 1'b1;
        end
      end
    end
  end

  // Deadline miss pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_q <= 1'b0;
    end else begin
      miss_q <= |miss_here;
    end
  end

  // Free slot shown to ingest, from the next state so that back-to-back starts see it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_q <= 1'b0;
      slot_sel_q  <= 1'b0;
    end else begin
      slot_free_q <= !purge_next
                  && ((state_next[0] == SLOT_FREE) || (state_next[1] == SLOT_FREE));
      slot_sel_q  <= (state_next[0] == SLOT_FREE) ? 1'b0 : 1'b1;
    end
  end

  // Range tag: the older filling slot until all its channel-chirps are sent
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      range_cand[s] = (state_q[s] == SLOT_FILLING) && (cc_sent_q[s] < cc_total_q[s]);
    end
    range_slot      = range_cand[older_q] ? older_q : newer;
    range_tag_valid = (range_cand[older_q] || range_cand[newer]) && !purge_q;
    range_tag.head  = HEAD;
    range_tag.slot  = range_slot;
    range_tag.epoch = epoch_q[range_slot];
    range_cost      = range_cost_q[range_slot];
  end

  // Doppler candidate: the older frame's tiles first, in order
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      doppler_cand[s] = ((state_q[s] == SLOT_WRITTEN) || (state_q[s] == SLOT_TRANSFORMING))
                     && tiles_left[s];
    end
    older_yields = (state_q[older_q] == SLOT_FREE) || (state_q[older_q] == SLOT_ABORTING)
                || (state_q[older_q] == SLOT_GATHERING)
                || ((state_q[older_q] == SLOT_TRANSFORMING) && !tiles_left[older_q]);
    doppler_slot          = doppler_cand[older_q] ? older_q : newer;
    doppler_valid         = !purge_q
                         && (doppler_cand[older_q] || (doppler_cand[newer] && older_yields));
    doppler_job.tag.head  = HEAD;
    doppler_job.tag.slot  = doppler_slot;
    doppler_job.tag.epoch = epoch_q[doppler_slot];
    doppler_job.tile      = TILE_IDX_W'(next_tile_q[doppler_slot]);
    doppler_cost          = tile_cost_q[doppler_slot];
    doppler_bytes         = tile_bytes_q[doppler_slot];
  end

  // Angle admission: a stale item passes at once, a marker needs the whole frame fenced
  always_comb begin
    cell_slot     = detect_cell.tag.slot;
    cell_stale    = (detect_cell.tag.epoch != epoch_q[cell_slot])
                 || (state_q[cell_slot] == SLOT_FREE);
    cell_tile     = detect_cell.range_bin >> tile_log2_q[cell_slot];
    angle_stale   = cell_stale;
    angle_cost    = detect_cell.frame_end ? 16'(ANGLE_MARKER_COST) : cell_cost_q[cell_slot];
    angle_bytes   = detect_cell.frame_end ? BYTES_W'(ANGLE_MARKER_BYTES) : cell_bytes_q[cell_slot];
    angle_cell_ok = cell_stale
                 || (detect_cell.frame_end && (state_q[cell_slot] == SLOT_GATHERING))
                 || (!detect_cell.frame_end
                     && (TILE_CNT_W'(cell_tile) < fenced_q[cell_slot])
                     && ((state_q[cell_slot] == SLOT_TRANSFORMING)
                      || (state_q[cell_slot] == SLOT_GATHERING)));
  end

  assign slot_snap         = snap_q;
  assign slot_epoch        = epoch_q;
  assign slot_frame        = frame_q;
  assign slot_state        = state_q;
  assign slot_sat          = sat_q;
  assign slot_late         = late_q;
  assign head_purge        = purge_q;
  assign head_drained      = drained_q;
  assign evt_deadline_miss = miss_q;
  assign evt_drain_timeout = drain_timeout_q;
  assign ingest_slot_free  = slot_free_q;
  assign ingest_slot       = slot_sel_q;

endmodule
