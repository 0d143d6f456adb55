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
  output logic                                                         doppler_sched_fence_valid,
  output sfr_doppler_job_t                                             doppler_sched_fence,
  output logic             [NUM_HEADS-1:0][NUM_SLOTS-1:0]              doppler_sched_busy,

  // Acceptance and tile settings
  output logic                                                         accept,
  output logic             [CTX_W-1:0]                                 accept_ctx,
  output logic                                                         accept_buffer,
  input  logic                                                         setup_done_valid,
  input  logic             [CTX_W-1:0]                                 setup_done_ctx,
  input  sfr_dop_tile_t                                                setup_done_tile,

  // Unit events
  input  logic                                                         reader_done_valid,
  input  logic             [CTX_W-1:0]                                 reader_done_ctx,
  input  logic                                                         reader_err_valid,
  input  logic             [CTX_W-1:0]                                 reader_err_ctx,
  input  logic                                                         feed_done_valid,
  input  logic             [CTX_W-1:0]                                 feed_done_ctx,
  input  logic                                                         feed_done_skip,
  input  logic                                                         nci_done_valid,
  input  logic             [CTX_W-1:0]                                 nci_done_ctx,
  input  logic                                                         vc_done_valid,
  input  logic             [CTX_W-1:0]                                 vc_done_ctx,
  input  logic                                                         write_done_valid,
  input  logic             [CTX_W-1:0]                                 write_done_ctx,
  input  logic                                                         write_err_valid,
  input  logic             [CTX_W-1:0]                                 write_err_ctx,
  input  logic             [CTX_NUM-1:0]                               write_idle,
  input  logic                                                         fence_valid,
  input  logic             [CTX_W-1:0]                                 fence_ctx,

  // Context state
  output logic             [CTX_NUM-1:0]                               ctx_alloc,
  output logic             [CTX_NUM-1:0]                               ctx_valid,
  output logic             [CTX_NUM-1:0]                               ctx_setup,
  output logic             [CTX_NUM-1:0]                               ctx_read_done,
  output logic             [CTX_NUM-1:0]                               ctx_feed_done,
  output logic             [CTX_NUM-1:0]                               ctx_vc_done,
  output logic             [CTX_NUM-1:0]                               ctx_write_done,
  output logic             [CTX_NUM-1:0]                               ctx_abandon,
  output sfr_tag_t         [CTX_NUM-1:0]                               ctx_tag,
  output sfr_dop_tile_t    [CTX_NUM-1:0]                               ctx_tile
);

  logic [CTX_NUM-1:0]           ctx_valid_q;
  logic [CTX_NUM-1:0]           ctx_setup_q;
  logic [CTX_NUM-1:0]           ctx_read_done_q;
  logic [CTX_NUM-1:0]           ctx_feed_done_q;
  logic [CTX_NUM-1:0]           ctx_nci_done_q;
  logic [CTX_NUM-1:0]           ctx_vc_done_q;
  logic [CTX_NUM-1:0]           ctx_write_done_q;
  logic [CTX_NUM-1:0]           ctx_fenced_q;
  logic [CTX_NUM-1:0]           ctx_abandon_q;
  sfr_tag_t [CTX_NUM-1:0]       ctx_tag_q;
  sfr_dop_tile_t [CTX_NUM-1:0]  ctx_tile_q;
  logic [CTX_NUM-1:0]           ctx_retire;
  logic [CTX_NUM-1:0]           ctx_valid_next;
  logic [CTX_W-1:0]             alloc_ptr_q;
  logic                         buffer_ptr_q;
  logic [1:0]                   buffer_free_q;
  logic [1:0]                   buffer_free_next;
  logic                         ready_q;
  logic                         fence_valid_q;
  sfr_doppler_job_t             fence_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0] busy_q;

  // Accept a tile when a context and a tile buffer are free
  assign accept = sched_doppler_valid && ready_q;

  always_comb begin
    for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
      ctx_alloc[ctx]  = accept && (alloc_ptr_q == CTX_W'(ctx));
      ctx_retire[ctx] = ctx_valid_q[ctx] && ctx_setup_q[ctx] && ctx_read_done_q[ctx]
                     && ctx_feed_done_q[ctx] && ctx_nci_done_q[ctx] && ctx_vc_done_q[ctx]
                     && ctx_write_done_q[ctx] && write_idle[ctx]
                     && (ctx_fenced_q[ctx] || ctx_abandon_q[ctx]);
      ctx_valid_next[ctx] = (ctx_valid_q[ctx] && !ctx_retire[ctx]) || ctx_alloc[ctx];
    end
    buffer_free_next = buffer_free_q;
    if (feed_done_valid) begin
      buffer_free_next[ctx_tile_q[feed_done_ctx].buffer] = 1'b1;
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

  // Stale epoch or purge of the head
  logic [CTX_NUM-1:0] ctx_stale;

  always_comb begin
    for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
      int head;
      head           = (int'(ctx_tag_q[ctx].head) < NUM_HEADS) ? int'(ctx_tag_q[ctx].head) : 0;
      ctx_stale[ctx] = ctx_valid_q[ctx]
                    && ((sched_slot_epoch[head][ctx_tag_q[ctx].slot] != ctx_tag_q[ctx].epoch)
                        || sched_head_purge[head]);
    end
  end

  // Context state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q      <= '0;
      ctx_setup_q      <= '0;
      ctx_read_done_q  <= '0;
      ctx_feed_done_q  <= '0;
      ctx_nci_done_q   <= '0;
      ctx_vc_done_q    <= '0;
      ctx_write_done_q <= '0;
      ctx_fenced_q     <= '0;
      ctx_abandon_q    <= '0;
      ctx_tag_q        <= '0;
    end else begin
      ctx_valid_q <= ctx_valid_next;
      for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
        if (ctx_alloc[ctx]) begin
          ctx_tag_q[ctx]        <= sched_doppler_tag;
          ctx_setup_q[ctx]      <= 1'b0;
          ctx_read_done_q[ctx]  <= 1'b0;
          ctx_feed_done_q[ctx]  <= 1'b0;
          ctx_nci_done_q[ctx]   <= 1'b0;
          ctx_vc_done_q[ctx]    <= 1'b0;
          ctx_write_done_q[ctx] <= 1'b0;
          ctx_fenced_q[ctx]     <= 1'b0;
          ctx_abandon_q[ctx]    <= 1'b0;
        end else begin
          if (setup_done_valid && setup_done_ctx == CTX_W'(ctx)) begin
            ctx_setup_q[ctx] <= 1'b1;
          end
          if (reader_done_valid && reader_done_ctx == CTX_W'(ctx)) begin
            ctx_read_done_q[ctx] <= 1'b1;
          end
          if (feed_done_valid && feed_done_ctx == CTX_W'(ctx)) begin
            ctx_feed_done_q[ctx] <= 1'b1;
            if (feed_done_skip) begin
              ctx_nci_done_q[ctx] <= 1'b1;
              ctx_vc_done_q[ctx]  <= 1'b1;
            end
          end
          if (nci_done_valid && nci_done_ctx == CTX_W'(ctx)) begin
            ctx_nci_done_q[ctx] <= 1'b1;
          end
          if (vc_done_valid && vc_done_ctx == CTX_W'(ctx)) begin
            ctx_vc_done_q[ctx] <= 1'b1;
          end
          if (write_done_valid && write_done_ctx == CTX_W'(ctx)) begin
            ctx_write_done_q[ctx] <= 1'b1;
          end
          if (fence_valid && fence_ctx == CTX_W'(ctx)) begin
            ctx_fenced_q[ctx] <= 1'b1;
          end
          if (ctx_stale[ctx]
              || (reader_err_valid && reader_err_ctx == CTX_W'(ctx))
              || (write_err_valid && write_err_ctx == CTX_W'(ctx))) begin
            ctx_abandon_q[ctx] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
      if (setup_done_valid && setup_done_ctx == CTX_W'(ctx)) begin
        ctx_tile_q[ctx] <= setup_done_tile;
      end
    end
  end

  // Busy while any context of the slot is held
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0] busy_next;

  always_comb begin
    busy_next = '0;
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

  // Fence pulse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fence_valid_q <= 1'b0;
      fence_q       <= '0;
    end else begin
      fence_valid_q <= fence_valid;
      if (fence_valid) begin
        fence_q.tag  <= ctx_tile_q[fence_ctx].tag;
        fence_q.tile <= ctx_tile_q[fence_ctx].tile;
      end
    end
  end

  assign doppler_sched_fence_valid = fence_valid_q;
  assign doppler_sched_fence       = fence_q;

  assign accept_ctx     = alloc_ptr_q;
  assign accept_buffer  = buffer_ptr_q;
  assign ctx_valid      = ctx_valid_q;
  assign ctx_setup      = ctx_setup_q;
  assign ctx_read_done  = ctx_read_done_q;
  assign ctx_feed_done  = ctx_feed_done_q;
  assign ctx_vc_done    = ctx_vc_done_q;
  assign ctx_write_done = ctx_write_done_q;
  assign ctx_abandon    = ctx_abandon_q;
  assign ctx_tag        = ctx_tag_q;
  assign ctx_tile       = ctx_tile_q;

endmodule
