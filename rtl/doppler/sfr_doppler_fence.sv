// Doppler write responses and fences per head

module sfr_doppler_fence
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                                                         clk,
  input  logic                                                         rst_n,
  input  logic             [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic             [NUM_HEADS-1:0]                             sched_head_purge,

  // Bursts taken by the fabric, and the last burst of every live tile
  input  logic                                                         writer_fence_issue_valid,
  input  logic             [HEAD_W-1:0]                                writer_fence_issue_head,
  input  logic                                                         writer_fence_push_valid,
  input  sfr_doppler_job_t                                             writer_fence_push,

  // Write responses
  input  logic                                                         fabric_doppler_bresp_valid,
  input  sfr_mem_bresp_t                                               fabric_doppler_bresp,

  // Fences and head state
  output logic                                                         doppler_sched_fence_valid,
  output sfr_doppler_job_t                                             doppler_sched_fence,
  output logic             [NUM_HEADS-1:0][NUM_SLOTS-1:0]              fence_ctx_busy,
  output logic             [NUM_HEADS-1:0]                             fence_ctx_failed
);

  localparam int COUNT_W = $clog2(FENCE_DEPTH + 1);

  typedef struct packed {
    sfr_doppler_job_t  job;
    logic [SEQ_W-1:0]  last;
  } entry_t;

  logic [NUM_HEADS-1:0][SEQ_W-1:0]                 issued_q;
  logic [NUM_HEADS-1:0][SEQ_W-1:0]                 answered_q;
  logic [NUM_HEADS-1:0]                            failed_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][COUNT_W-1:0] slot_entries_q;
  logic [HEAD_W-1:0]                               rr_q;
  logic                                            fence_valid_q;
  sfr_doppler_job_t                                fence_q;

  logic [NUM_HEADS-1:0]                            issue_hit;
  logic [NUM_HEADS-1:0]                            push_hit;
  logic [NUM_HEADS-1:0]                            resp_hit;
  logic [NUM_HEADS-1:0]                            queue_ready;
  logic [NUM_HEADS-1:0]                            front_valid;
  entry_t [NUM_HEADS-1:0]                          front;
  logic [NUM_HEADS-1:0][COUNT_W-1:0]               queue_count;
  logic [NUM_HEADS-1:0]                            complete;
  logic [NUM_HEADS-1:0]                            pop_hit;
  logic                                            pop;
  logic [HEAD_W-1:0]                               pop_head;
  logic                                            pop_send;
  logic                                            pop_slot;
  logic [EPOCH_W-1:0]                              pop_epoch;

  // Events of each head
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      issue_hit[head] = writer_fence_issue_valid && (int'(writer_fence_issue_head) == head);
      push_hit[head]  = writer_fence_push_valid && (int'(writer_fence_push.tag.head) == head);
      resp_hit[head]  = fabric_doppler_bresp_valid && (int'(fabric_doppler_bresp.head) == head);
    end
  end

  // Fence queues, one per head in issue order
  for (genvar head = 0; head < NUM_HEADS; head++) begin : g_queue
    entry_t push_entry;

    // The push comes with the tile's last burst, so that burst is counted in its last value
    assign push_entry.job  = writer_fence_push;
    assign push_entry.last = issued_q[head] + SEQ_W'(issue_hit[head]);

    sfr_fifo #(
      .T     (entry_t),
      .DEPTH (FENCE_DEPTH)
    ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .in_valid  (push_hit[head]),
      .in_ready  (queue_ready[head]),
      .in_data   (push_entry),
      .out_valid (front_valid[head]),
      .out_ready (pop_hit[head]),
      .out_data  (front[head]),
      .count     (queue_count[head])
    );

    // Complete once the response that brings the count to the entry's last value is in
    logic [SEQ_W-1:0] ahead;
    assign ahead          = front[head].last - answered_q[head];
    assign complete[head] = front_valid[head] && ((ahead == '0) || ahead[SEQ_W-1]);
  end

  // Take one complete front entry per cycle, round robin over the heads
  always_comb begin
    pop      = 1'b0;
    pop_head = rr_q;
    for (int offset = NUM_HEADS - 1; offset >= 0; offset--) begin
      int candidate;
      candidate = int'(rr_q) + offset;
      if (candidate >= NUM_HEADS) begin
        candidate = candidate - NUM_HEADS;
      end
      if (complete[candidate]) begin
        pop      = 1'b1;
        pop_head = HEAD_W'(candidate);
      end
    end
    for (int head = 0; head < NUM_HEADS; head++) begin
      pop_hit[head] = pop && (int'(pop_head) == head);
    end
  end

  // Send a fence only for a live tile of a head without a failed response
  assign pop_slot  = front[pop_head].job.tag.slot;
  assign pop_epoch = front[pop_head].job.tag.epoch;
  assign pop_send  = pop && !failed_q[pop_head] && !sched_head_purge[pop_head]
                  && (sched_slot_epoch[pop_head][pop_slot] == pop_epoch);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rr_q          <= '0;
      fence_valid_q <= 1'b0;
    end else begin
      fence_valid_q <= pop_send;
      if (pop) begin
        rr_q <= (int'(pop_head) == NUM_HEADS - 1) ? '0 : pop_head + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      fence_q <= front[pop_head].job;
    end
  end

  assign doppler_sched_fence_valid = fence_valid_q;
  assign doppler_sched_fence       = fence_q;

  // Burst and response counts, failed flag and entries per slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q       <= '0;
      answered_q     <= '0;
      failed_q       <= '0;
      slot_entries_q <= '0;
    end else begin
      for (int head = 0; head < NUM_HEADS; head++) begin
        issued_q[head]   <= issued_q[head] + SEQ_W'(issue_hit[head]);
        answered_q[head] <= answered_q[head] + SEQ_W'(resp_hit[head]);
        if (resp_hit[head] && fabric_doppler_bresp.err) begin
          failed_q[head] <= 1'b1;
        end else if (queue_count[head] == '0 && issued_q[head] == answered_q[head]) begin
          failed_q[head] <= 1'b0;
        end
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          logic enter;
          logic leave;
          enter = push_hit[head] && (int'(writer_fence_push.tag.slot) == slot);
          leave = pop_hit[head] && (int'(front[head].job.tag.slot) == slot);
          slot_entries_q[head][slot] <= slot_entries_q[head][slot]
                                      + COUNT_W'(enter) - COUNT_W'(leave);
        end
      end
    end
  end

  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        fence_ctx_busy[head][slot] = (slot_entries_q[head][slot] != '0);
      end
    end
  end

  assign fence_ctx_failed = failed_q;

  logic unused_ok;
  assign unused_ok = ^{queue_ready};

endmodule
