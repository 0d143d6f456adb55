// Doppler write-back

module sfr_doppler_writer
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int  WFIFO_DEPTH   = 32,
  localparam int WFIFO_COUNT_W = $clog2(WFIFO_DEPTH + 1)
) (
  input  logic                                clk,
  input  logic                                rst_n,

  // Tile contexts
  input  logic [CTX_NUM-1:0]                  ctx_valid,
  input  logic [CTX_NUM-1:0]                  ctx_setup,
  input  logic [CTX_NUM-1:0]                  ctx_alloc,
  input  logic [CTX_NUM-1:0]                  ctx_write_done,
  input  logic [CTX_NUM-1:0]                  ctx_abandon,
  input  sfr_dop_tile_t [CTX_NUM-1:0]         ctx_tile,
  output logic                                write_done_valid,
  output logic [CTX_W-1:0]                    write_done_ctx,
  output logic [CTX_NUM-1:0]                  write_idle,

  // Beats from the extraction
  input  logic                                vcgen_beat_valid,
  input  sfr_dop_beat_t                       vcgen_beat,
  output logic [WFIFO_COUNT_W-1:0]            wfifo_count,

  // Fabric write client
  output logic                                writer_req_valid,
  input  logic                                writer_req_offered,
  input  logic                                writer_req_ready,
  output sfr_mem_req_t                        writer_req,
  output logic                                doppler_fabric_wdat_valid,
  input  logic                                doppler_fabric_wdat_ready,
  output sfr_mem_wdat_t                       doppler_fabric_wdat,

  // Bursts and tiles for the fence queues
  output logic                                writer_fence_issue_valid,
  output logic [HEAD_W-1:0]                   writer_fence_issue_head,
  output logic                                writer_fence_push_valid,
  output sfr_doppler_job_t                    writer_fence_push,
  input  sfr_ecc_ctl_t                        ctrl_writer_ecc,
  output sfr_ecc_evt_t                        writer_ctrl_ecc
);

  localparam int BURSTS_DEPTH = 4;
  localparam int INFIFO_W = WFIFO_COUNT_W;

  typedef struct packed {
    logic [CTX_W-1:0] ctx;
    logic [3:0]       len;
  } burst_t;

  // Request side
  logic [CTX_W-1:0]                    ctx_q;
  logic [BEATS_W-1:0]                  requested_q;
  logic                                hold_q;
  logic [CTX_NUM-1:0][BEATS_W-1:0]     pushed_q;
  logic [CTX_NUM-1:0][INFIFO_W-1:0]    infifo_q;
  logic [BEATS_W-1:0]                  remaining;
  logic [BEATS_W-1:0]                  available;
  logic [4:0]                          burst_beats;
  logic                                current;
  logic                                req_fire;
  logic                                abandon;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields of the tile are needed here
  sfr_dop_tile_t                       tile;
  /* verilator lint_on UNUSEDSIGNAL */

  // Beat queue and bursts in flight
  logic                                fifo_in_ready;
  logic                                fifo_out_valid;
  logic                                fifo_out_ready;
  sfr_dop_beat_t                       fifo_out;
  logic                                bursts_in_ready;
  logic                                bursts_out_valid;
  logic                                bursts_out_ready;
  burst_t                              bursts_out;
  logic [$clog2(BURSTS_DEPTH+1)-1:0]   bursts_count;
  logic [3:0]                          beat_q;
  logic                                send;
  logic                                drop;
  logic                                pop;

  assign tile        = ctx_tile[ctx_q];
  assign abandon     = ctx_abandon[ctx_q];
  assign current     = ctx_valid[ctx_q] && ctx_setup[ctx_q] && !ctx_write_done[ctx_q];
  assign remaining   = tile.vc_beats - requested_q;
  assign available   = pushed_q[ctx_q] - requested_q;
  assign burst_beats = (remaining > BEATS_W'(BURST_BEATS_MAX)) ? 5'(BURST_BEATS_MAX) : 5'(remaining);

  // Issue a burst once all of its beats are queued
  assign writer_req_valid = current && (remaining != '0) && bursts_in_ready
                         && (hold_q || (!abandon && available >= BEATS_W'(burst_beats)));
  assign writer_req.addr  = tile.base + (AXI_ADDR_W'(requested_q) << $clog2(BEAT_BYTES));
  assign writer_req.len   = 4'(burst_beats - 5'd1);
  assign writer_req.tag   = tile.tag;
  assign req_fire         = writer_req_valid && writer_req_ready;

  assign write_done_valid = current && !writer_req_valid && ((remaining == '0) || abandon);
  assign write_done_ctx   = ctx_q;

  // Count every burst for its head, and queue a live tile's fence with its last burst
  assign writer_fence_issue_valid = req_fire;
  assign writer_fence_issue_head  = tile.tag.head;
  assign writer_fence_push_valid  = req_fire && !abandon && (remaining == BEATS_W'(burst_beats));
  assign writer_fence_push.tag    = tile.tag;
  assign writer_fence_push.tile   = tile.tile;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q       <= '0;
      requested_q <= '0;
      hold_q      <= 1'b0;
    end else begin
      hold_q <= writer_req_offered && !writer_req_ready;
      if (write_done_valid) begin
        ctx_q       <= ctx_q + 1'b1;
        requested_q <= '0;
      end else if (req_fire) begin
        requested_q <= requested_q + BEATS_W'(burst_beats);
      end
    end
  end

  sfr_fifo #(
    .T     (burst_t),
    .DEPTH (BURSTS_DEPTH)
  ) u_bursts (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (req_fire),
    .in_ready  (bursts_in_ready),
    .in_data   ({ctx_q, writer_req.len}),
    .out_valid (bursts_out_valid),
    .out_ready (bursts_out_ready),
    .out_data  (bursts_out),
    .count     (bursts_count)
  );

  // Beat queue, the extraction holds credits for every beat it can still push
  sfr_doppler_beatq #(
    .DEPTH(WFIFO_DEPTH)
  ) u_beats (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (vcgen_beat_valid),
    .in_ready       (fifo_in_ready),
    .in_data        (vcgen_beat),
    .out_valid      (fifo_out_valid),
    .out_ready      (fifo_out_ready),
    .out_data       (fifo_out),
    .count          (wfifo_count),
    .ctrl_beatq_ecc (ctrl_writer_ecc),
    .beatq_ctrl_ecc (writer_ctrl_ecc)
  );

  // Send beats of issued bursts, drop beats that a stale tile will never request
  assign send = fifo_out_valid && bursts_out_valid && (fifo_out.ctx == bursts_out.ctx);
  assign drop = fifo_out_valid && !send && ctx_abandon[fifo_out.ctx];
  assign pop  = (send && doppler_fabric_wdat_ready) || drop;

  assign fifo_out_ready   = pop;
  assign bursts_out_ready = send && doppler_fabric_wdat_ready && (beat_q == bursts_out.len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (send && doppler_fabric_wdat_ready) begin
      beat_q <= (beat_q == bursts_out.len) ? '0 : beat_q + 1'b1;
    end
  end

  assign doppler_fabric_wdat_valid = send;

  always_comb begin
    doppler_fabric_wdat.data = fifo_out.data;
    doppler_fabric_wdat.last = (beat_q == bursts_out.len);
    for (int sample = 0; sample < SAMPLES_PER_BEAT; sample ++) begin
      doppler_fabric_wdat.strb[4*sample +: 4] = {4{fifo_out.mask[sample]}};
    end
  end

  // Per-context events
  logic [CTX_NUM-1:0] push_hit;
  logic [CTX_NUM-1:0] pop_hit;

  always_comb begin
    for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
      push_hit[ctx] = vcgen_beat_valid && (vcgen_beat.ctx == CTX_W'(ctx));
      pop_hit[ctx]  = pop && (fifo_out.ctx == CTX_W'(ctx));
    end
  end

  // Per-context counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      infifo_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
        if (ctx_alloc[ctx]) begin
          pushed_q[ctx] <= '0;
        end else begin
          pushed_q[ctx] <= pushed_q[ctx] + BEATS_W'(push_hit[ctx]);
        end
        infifo_q[ctx] <= infifo_q[ctx] + INFIFO_W'(push_hit[ctx]) - INFIFO_W'(pop_hit[ctx]);
      end
    end
  end

  // Idle once none of the tile's beats is left in the queue
  always_comb begin
    for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
      write_idle[ctx] = (infifo_q[ctx] == '0);
    end
  end

  logic unused_ok;
  assign unused_ok = ^{fifo_in_ready, bursts_count};

endmodule
