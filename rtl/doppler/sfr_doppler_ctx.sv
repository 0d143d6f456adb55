// Doppler tile contexts

module sfr_doppler_ctx
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                                                         clk,
  input  logic                                                         rst_n,
  input  logic             [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic             [NUM_HEADS-1:0]                             sched_head_purge,
  input  logic                                                         sched_doppler_valid,
  input  sfr_tag_t                                                     sched_doppler_tag,
  output logic                                                         doppler_sched_ready,
  output logic             [NUM_HEADS-1:0][NUM_SLOTS-1:0]              doppler_sched_busy,

  // Acceptance and tile settings
  output logic                                                         accept,
  output logic             [CTX_W-1:0]                                 accept_ctx,
  output logic                                                         accept_buffer,
  input  sfr_dop_tile_t                                                setup_done_tile,

  // Stage reports, indexed by sfr_dop_stage_e
  input  logic             [STAGE_NUM-1:0]                             stage_done_valid,
  input  logic             [STAGE_NUM-1:0][CTX_W-1:0]                  stage_done_ctx,
  input  logic                                                         feed_done_skip,
  input  logic                                                         reader_err_valid,
  input  logic             [CTX_W-1:0]                                 reader_err_ctx,
  input  logic             [CTX_NUM-1:0]                               write_idle,

  // Fence queues
  input  logic             [NUM_HEADS-1:0][NUM_SLOTS-1:0]              fence_ctx_busy,
  input  logic             [NUM_HEADS-1:0]                             fence_ctx_failed,

  // Context state
  output logic             [CTX_NUM-1:0]                               ctx_alloc,
  output logic             [CTX_NUM-1:0]                               ctx_valid,
  output logic             [STAGE_NUM-1:0][CTX_NUM-1:0]                ctx_done,
  output logic             [CTX_NUM-1:0]                               ctx_abandon,
  output sfr_tag_t         [CTX_NUM-1:0]                               ctx_tag,
  output sfr_dop_tile_t    [CTX_NUM-1:0]                               ctx_tile
);

  logic [CTX_NUM-1:0]                  ctx_valid_q;
  logic [STAGE_NUM-1:0][CTX_NUM-1:0]   ctx_done_q;
  logic [CTX_NUM-1:0]                  ctx_abandon_q;
  sfr_tag_t [CTX_NUM-1:0]              ctx_tag_q;
  sfr_dop_tile_t [CTX_NUM-1:0]         ctx_tile_q;
  logic [STAGE_NUM-1:0][CTX_NUM-1:0]   stage_hit;
  logic [CTX_NUM-1:0]                  ctx_retire;
  logic [CTX_NUM-1:0]                  ctx_valid_next;
  logic [CTX_W-1:0]                    alloc_ptr_q;
  logic                                buffer_ptr_q;
  logic [1:0]                          buffer_free_q;
  logic [1:0]                          buffer_free_next;
  logic                                ready_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0] busy_q;

  // Decode the stage reports per context
  always_comb begin
    for (int stage = 0; stage < STAGE_NUM; stage++) begin
      for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
        stage_hit[stage][ctx] = stage_done_valid[stage] && (stage_done_ctx[stage] == CTX_W'(ctx));
      end
    end
  end

  // Accept a tile when a context and a tile buffer are free
  assign accept = sched_doppler_valid && ready_q;

  // Retire once every stage is done and the tile's beats have left
  always_comb begin
    for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
      logic all_done;
      all_done = 1'b1;
      for (int stage = 0; stage < STAGE_NUM; stage++) begin
        all_done = all_done && ctx_done_q[stage][ctx];
      end
      ctx_alloc[ctx]      = accept && (alloc_ptr_q == CTX_W'(ctx));
      ctx_retire[ctx]     = ctx_valid_q[ctx] && all_done && write_idle[ctx];
      ctx_valid_next[ctx] = (ctx_valid_q[ctx] && !ctx_retire[ctx]) || ctx_alloc[ctx];
    end
    buffer_free_next = buffer_free_q;
    if (stage_done_valid[STAGE_FEED]) begin
      buffer_free_next[ctx_tile_q[stage_done_ctx[STAGE_FEED]].buffer] = 1'b1;
    end
    if (accept) begin
      buffer_free_next[buffer_ptr_q] = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_ptr_q   <= '0;
      buffer_ptr_q  <= 1'b0;
      buffer_free_q <= 2'b11;
      ready_q       <= 1'b0;
    end else begin
      buffer_free_q <= buffer_free_next;
      if (accept) begin
        alloc_ptr_q  <= alloc_ptr_q + 1'b1;
        buffer_ptr_q <= !buffer_ptr_q;
      end
      ready_q <= !ctx_valid_next[accept ? alloc_ptr_q + 1'b1 : alloc_ptr_q]
              && buffer_free_next[accept ? !buffer_ptr_q : buffer_ptr_q];
    end
  end

  assign doppler_sched_ready = ready_q;

  // Stale epoch, purge of the head or a failed write response of the head
  logic [CTX_NUM-1:0] ctx_stale;

  always_comb begin
    for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
      int head;
      head           = (int'(ctx_tag_q[ctx].head) < NUM_HEADS) ? int'(ctx_tag_q[ctx].head) : 0;
      ctx_stale[ctx] = ctx_valid_q[ctx]
                    && ((sched_slot_epoch[head][ctx_tag_q[ctx].slot] != ctx_tag_q[ctx].epoch)
                        || sched_head_purge[head] || fence_ctx_failed[head]);
    end
  end

  // Context state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q   <= '0;
      ctx_done_q    <= '0;
      ctx_abandon_q <= '0;
      ctx_tag_q     <= '0;
    end else begin
      ctx_valid_q <= ctx_valid_next;
      for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
        if (ctx_alloc[ctx]) begin
          ctx_tag_q[ctx]     <= sched_doppler_tag;
          ctx_abandon_q[ctx] <= 1'b0;
          for (int stage = 0; stage < STAGE_NUM; stage++) begin
            ctx_done_q[stage][ctx] <= 1'b0;
          end
        end else begin
          for (int stage = 0; stage < STAGE_NUM; stage++) begin
            if (stage_hit[stage][ctx]) begin
              ctx_done_q[stage][ctx] <= 1'b1;
            end
          end

          // A skipped tile makes no cells and no VC data
          if (stage_hit[STAGE_FEED][ctx] && feed_done_skip) begin
            ctx_done_q[STAGE_NCI][ctx] <= 1'b1;
            ctx_done_q[STAGE_VC][ctx]  <= 1'b1;
          end
          if (ctx_stale[ctx] || (reader_err_valid && reader_err_ctx == CTX_W'(ctx))) begin
            ctx_abandon_q[ctx] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
      if (stage_hit[STAGE_SETUP][ctx]) begin
        ctx_tile_q[ctx] <= setup_done_tile;
      end
    end
  end

  // Busy while a context or a fence queue entry of the slot is held
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0] busy_next;

  always_comb begin
    busy_next = fence_ctx_busy;
    for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
      logic [HEAD_W-1:0] tag_head;
      logic              tag_slot;
      tag_head = ctx_alloc[ctx] ? sched_doppler_tag.head : ctx_tag_q[ctx].head;
      tag_slot = ctx_alloc[ctx] ? sched_doppler_tag.slot : ctx_tag_q[ctx].slot;
      for (int head = 0; head < NUM_HEADS; head++) begin
        if (ctx_valid_next[ctx] && int'(tag_head) == head) begin
          busy_next[head][tag_slot] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_next;
    end
  end

  assign doppler_sched_busy = busy_q;

  assign accept_ctx    = alloc_ptr_q;
  assign accept_buffer = buffer_ptr_q;
  assign ctx_valid     = ctx_valid_q;
  assign ctx_done      = ctx_done_q;
  assign ctx_abandon   = ctx_abandon_q;
  assign ctx_tag       = ctx_tag_q;
  assign ctx_tile      = ctx_tile_q;

endmodule
