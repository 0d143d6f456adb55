// Detection point limit and frame-end markers

module sfr_detect_push
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                                            clk,
  input  logic                                            rst_n,
  input  sfr_cfg_t [NUM_HEADS-1:0][NUM_SLOTS-1:0]         sched_snap,
  input  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic [NUM_HEADS-1:0]                            sched_head_purge,

  input  logic                                            cfar_push_valid,
  input  sfr_detect_ctx_t                                 cfar_push_ctx,
  input  logic                                            cfar_push_detect,
  input  logic [POWER_W-1:0]                              cfar_push_noise,

  input  logic                                            pick_push_valid,
  input  logic [HEAD_W-1:0]                               pick_push_head,
  input  logic [3:0]                                      pick_push_dprime_log2,

  input  logic [NUM_HEADS-1:0][QUEUE_CNT_W-1:0]           queue_push_fill,
  output logic [NUM_HEADS-1:0]                            push_queue_valid,
  output sfr_cell_t [NUM_HEADS-1:0]                       push_queue_cell,

  output logic [NUM_HEADS-1:0][QUEUE_CNT_W-1:0]           push_line_queue_free,
  output logic [NUM_HEADS-1:0]                            push_line_row_done,
  output logic [NUM_HEADS-1:0]                            push_line_marker_pending,
  output logic [NUM_HEADS-1:0]                            push_line_marker_done,
  output logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]             push_busy,
  output logic [NUM_HEADS-1:0]                            push_ctrl_point_excess
);

  logic [NUM_HEADS-1:0][QUEUE_CNT_W-1:0]  resv_q;
  logic [NUM_HEADS-1:0][POINT_CNT_W-1:0]  reported_q;
  logic [NUM_HEADS-1:0][POINT_CNT_W-1:0]  excess_q;
  logic [NUM_HEADS-1:0]                   marker_q;
  sfr_tag_t [NUM_HEADS-1:0]               marker_tag_q;

  // Cell of the datapath, seen by its own head
  logic                   cell_stale;
  logic                   frame_first;
  sfr_cfg_t               cell_cfg;
  logic [HEAD_W-1:0]      cell_head;

  assign cell_head   = cfar_push_ctx.tag.head;
  assign cell_cfg    = sched_snap[cell_head][cfar_push_ctx.tag.slot];
  assign cell_stale  = sched_head_purge[cell_head]
                     || (cfar_push_ctx.tag.epoch
                         != sched_slot_epoch[cell_head][cfar_push_ctx.tag.slot]);
  assign frame_first = (cfar_push_ctx.range_bin == '0) && (cfar_push_ctx.dprime == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_q                 <= '0;
      reported_q             <= '0;
      excess_q               <= '0;
      marker_q               <= '0;
      marker_tag_q           <= '0;
      push_queue_valid       <= '0;
      push_queue_cell        <= '0;
      push_line_row_done     <= '0;
      push_line_marker_done  <= '0;
      push_ctrl_point_excess <= '0;
      push_line_queue_free   <= '0;
    end else begin
      push_queue_valid       <= '0;
      push_line_row_done     <= '0;
      push_line_marker_done  <= '0;
      push_ctrl_point_excess <= '0;

      for (int h = 0; h < NUM_HEADS; h++) begin
        logic                   mine;
        logic [QUEUE_CNT_W-1:0] resv;
        logic [POINT_CNT_W-1:0] reported;
        logic [POINT_CNT_W-1:0] excess;
        logic                   det_push;
        int unsigned            used;
        mine     = cfar_push_valid && (cell_head == HEAD_W'(h));
        resv     = resv_q[h];
        reported = reported_q[h];
        excess   = excess_q[h];
        det_push = 1'b0;

        // Queue space promised to rows in the datapath
        if (pick_push_valid && pick_push_head == HEAD_W'(h)) begin
          resv = resv + (QUEUE_CNT_W'(1) << pick_push_dprime_log2);
        end
        if (mine && resv != '0) begin
          resv = resv - 1'b1;
        end

        // Detections up to the point limit, the rest counted as saturating excess
        if (mine) begin
          if (frame_first) begin
            reported = '0;
            excess   = '0;
          end
          push_line_row_done[h] <= cfar_push_ctx.row_end;
          if (cfar_push_detect && !cell_stale) begin
            if (reported < cell_cfg.point_limit) begin
              det_push = 1'b1;
              reported = reported + 1'b1;
            end else begin
              excess = (excess == '1) ? excess : excess + 1'b1;
              push_ctrl_point_excess[h] <= 1'b1;
            end
          end
          if (cfar_push_ctx.frame_end && !cell_stale) begin
            marker_q[h]     <= 1'b1;
            marker_tag_q[h] <= cfar_push_ctx.tag;
          end
        end

        if (det_push) begin
          push_queue_valid[h] <= 1'b1;
          push_queue_cell[h]  <= '{
            tag:       cfar_push_ctx.tag,
            frame_end: 1'b0,
            range_bin: cfar_push_ctx.range_bin,
            dprime:    cfar_push_ctx.dprime,
            shift:     cfar_push_ctx.shift,
            power:     cfar_push_ctx.power,
            noise:     cfar_push_noise,
            excess:    '0
          };
        end

        // Frame-end marker once the queue has a free entry
        if (marker_q[h]) begin
          if (sched_head_purge[h]
              || marker_tag_q[h].epoch != sched_slot_epoch[h][marker_tag_q[h].slot]) begin
            marker_q[h] <= 1'b0;
            reported    = '0;
            excess      = '0;
          end else if (!det_push && (32'(queue_push_fill[h]) + 32'(push_queue_valid[h])
                                     < CELL_QUEUE_DEPTH)) begin
            marker_q[h]              <= 1'b0;
            push_line_marker_done[h] <= 1'b1;
            push_queue_valid[h]      <= 1'b1;
            push_queue_cell[h]       <= '{
              tag:       marker_tag_q[h],
              frame_end: 1'b1,
              range_bin: '0,
              dprime:    '0,
              shift:     '0,
              power:     '0,
              noise:     '0,
              excess:    excess
            };
            reported = '0;
            excess   = '0;
          end
        end

        if (sched_head_purge[h]) begin
          marker_q[h] <= 1'b0;
          reported    = '0;
          excess      = '0;
        end

        resv_q[h]               <= resv;
        reported_q[h]           <= reported;
        excess_q[h]             <= excess;

        // Free count from registered terms only, so it lags the queue by one cycle.
        // The line buffer waits at least three cycles after each row it hands over.
        used = 32'(queue_push_fill[h]) + 32'(resv_q[h]) + 32'(push_queue_valid[h]);
        push_line_queue_free[h] <= (used >= CELL_QUEUE_DEPTH) ? '0
                                 : QUEUE_CNT_W'(CELL_QUEUE_DEPTH - used);
      end
    end
  end

  assign push_line_marker_pending = marker_q;

  // Pending markers hold their slot busy
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        push_busy[h][s] = (marker_q[h] && marker_tag_q[h].slot == 1'(s))
                        || (push_queue_valid[h] && push_queue_cell[h].tag.slot == 1'(s));
      end
    end
  end

  // Context fields used only by the CFAR datapath, and settings of other units
  logic unused_ok;
  assign unused_ok = ^{cfar_push_ctx, cell_cfg};

endmodule
