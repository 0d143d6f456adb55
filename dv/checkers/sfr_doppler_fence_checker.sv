// Doppler fence queue checker

module sfr_doppler_fence_checker
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input logic                                                         clk,
  input logic                                                         rst_n,
  input logic             [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input logic             [NUM_HEADS-1:0]                             sched_head_purge,
  input logic                                                         writer_fence_issue_valid,
  input logic             [HEAD_W-1:0]                                writer_fence_issue_head,
  input logic                                                         writer_fence_push_valid,
  input sfr_doppler_job_t                                             writer_fence_push,
  input logic                                                         fabric_doppler_bresp_valid,
  input sfr_mem_bresp_t                                               fabric_doppler_bresp,
  input logic                                                         doppler_sched_fence_valid,
  input sfr_doppler_job_t                                             doppler_sched_fence,
  input logic             [NUM_HEADS-1:0][NUM_SLOTS-1:0]              fence_ctx_busy,
  input logic             [NUM_HEADS-1:0]                             fence_ctx_failed,

  // Internal state
  input logic             [NUM_HEADS-1:0]                             push_hit,
  input logic             [NUM_HEADS-1:0]                             queue_ready,
  input logic             [NUM_HEADS-1:0][$clog2(FENCE_DEPTH+1)-1:0]  queue_count,
  input logic             [NUM_HEADS-1:0][SEQ_W-1:0]                  issued_q,
  input logic             [NUM_HEADS-1:0][SEQ_W-1:0]                  answered_q,
  input logic             [NUM_HEADS-1:0]                             complete
);

  localparam int ENTRY_BOUND = 10;
  localparam int FENCE_DELAY_MAX = 3;

  // Queues never overflow and stay within their stated bound
  for (genvar head = 0; head < NUM_HEADS; head++) begin : g_head
    a_push_room : assert property (@(posedge clk) disable iff (!rst_n)
      push_hit[head] |-> queue_ready[head]);

    a_entry_bound : assert property (@(posedge clk) disable iff (!rst_n)
      32'(queue_count[head]) <= ENTRY_BOUND);

    // Every response belongs to an issued burst of its head
    a_resp_expected : assert property (@(posedge clk) disable iff (!rst_n)
      fabric_doppler_bresp_valid && int'(fabric_doppler_bresp.head) == head
        |-> issued_q[head] != answered_q[head]);

    a_outstanding_bound : assert property (@(posedge clk) disable iff (!rst_n)
      SEQ_W'(issued_q[head] - answered_q[head]) <= SEQ_W'(32));

    // A slot with an entry is busy
    a_busy_covers_entries : assert property (@(posedge clk) disable iff (!rst_n)
      queue_count[head] != '0 |-> fence_ctx_busy[head] != '0);
  end

  // At most two complete front entries wait at once
  a_complete_backlog : assert property (@(posedge clk) disable iff (!rst_n)
    $countones(complete) <= 2);

  // A fence is pushed only with a burst of its own head
  a_push_with_burst : assert property (@(posedge clk) disable iff (!rst_n)
    writer_fence_push_valid |-> writer_fence_issue_valid
      && writer_fence_issue_head == writer_fence_push.tag.head);

  // Reference of the responses each fence waits for, built from the bursts in issue order
  typedef struct {
    logic             last;
    sfr_doppler_job_t job;
  } burst_t;

  typedef struct {
    sfr_doppler_job_t job;
    longint unsigned  due;
  } due_t;

  burst_t          bursts    [NUM_HEADS][$];
  due_t            expected  [NUM_HEADS][$];
  longint unsigned cycle;

  // Tell whether a head's due fence may be suppressed
  function automatic bit excused(input int head, input sfr_doppler_job_t job);
    return sched_head_purge[head] || fence_ctx_failed[head]
        || sched_slot_epoch[head][job.tag.slot] != job.tag.epoch;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int head = 0; head < NUM_HEADS; head++) begin
        bursts[head].delete();
        expected[head].delete();
      end
    end else begin
      cycle <= cycle + 1;

      // Check the fence against the oldest due tile of its head, skipping excused ones
      if (doppler_sched_fence_valid) begin
        int   head;
        logic found;
        head  = int'(doppler_sched_fence.tag.head);
        found = 1'b0;
        while (expected[head].size() != 0 && !found) begin
          if (expected[head][0].job == doppler_sched_fence) begin
            found = 1'b1;
          end
          void'(expected[head].pop_front());
        end
        a_fence_due : assert (found)
        else $error("fence of head %0d slot %0d tile %0d before its last response", head,
                    doppler_sched_fence.tag.slot, doppler_sched_fence.tile);
      end

      // A due fence of a live tile goes out within three cycles of its last response
      for (int head = 0; head < NUM_HEADS; head++) begin
        if (expected[head].size() != 0 && cycle > expected[head][0].due + longint'(FENCE_DELAY_MAX)) begin
          a_fence_in_time : assert (excused(head, expected[head][0].job))
          else $error("fence of head %0d tile %0d missing %0d cycles after its last response",
                      head, expected[head][0].job.tile, cycle - expected[head][0].due);
          void'(expected[head].pop_front());
        end
      end

      if (writer_fence_issue_valid) begin
        burst_t burst;
        burst.last = writer_fence_push_valid;
        burst.job  = writer_fence_push;
        bursts[int'(writer_fence_issue_head)].push_back(burst);
      end

      if (fabric_doppler_bresp_valid && int'(fabric_doppler_bresp.head) < NUM_HEADS) begin
        int head;
        head = int'(fabric_doppler_bresp.head);
        if (bursts[head].size() != 0) begin
          if (bursts[head][0].last) begin
            due_t entry;
            entry.job = bursts[head][0].job;
            entry.due = cycle;
            expected[head].push_back(entry);
          end
          void'(bursts[head].pop_front());
        end
      end
    end
  end

  // Late responses of one head while another head's fences go out
  logic [NUM_HEADS-1:0] waiting;

  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      waiting[head] = (queue_count[head] != '0) && !complete[head];
    end
  end

  c_fence_past_waiting_head : cover property (@(posedge clk) disable iff (!rst_n)
    doppler_sched_fence_valid && waiting != '0
      && !waiting[doppler_sched_fence.tag.head]);

  // Two tiles of one head whose write-back has left wait for their responses. The front entry
  // is not complete, so the entry behind it, whose last burst is later, is not complete either.
  logic two_waiting;

  always_comb begin
    two_waiting = 1'b0;
    for (int head = 0; head < NUM_HEADS; head++) begin
      if (waiting[head] && 32'(queue_count[head]) >= 2) begin
        two_waiting = 1'b1;
      end
    end
  end

  c_two_contexts_waiting : cover property (@(posedge clk) disable iff (!rst_n)
    two_waiting);

  c_two_complete : cover property (@(posedge clk) disable iff (!rst_n)
    $countones(complete) == 2);

  c_failed_head : cover property (@(posedge clk) disable iff (!rst_n)
    fence_ctx_failed != '0);

endmodule

bind sfr_doppler_fence sfr_doppler_fence_checker #(
  .NUM_HEADS(NUM_HEADS)
) u_sfr_doppler_fence_checker (
  .clk                        (clk),
  .rst_n                      (rst_n),
  .sched_slot_epoch           (sched_slot_epoch),
  .sched_head_purge           (sched_head_purge),
  .writer_fence_issue_valid   (writer_fence_issue_valid),
  .writer_fence_issue_head    (writer_fence_issue_head),
  .writer_fence_push_valid    (writer_fence_push_valid),
  .writer_fence_push          (writer_fence_push),
  .fabric_doppler_bresp_valid (fabric_doppler_bresp_valid),
  .fabric_doppler_bresp       (fabric_doppler_bresp),
  .doppler_sched_fence_valid  (doppler_sched_fence_valid),
  .doppler_sched_fence        (doppler_sched_fence),
  .fence_ctx_busy             (fence_ctx_busy),
  .fence_ctx_failed           (fence_ctx_failed),
  .push_hit                   (push_hit),
  .queue_ready                (queue_ready),
  .queue_count                (queue_count),
  .issued_q                   (issued_q),
  .answered_q                 (answered_q),
  .complete                   (complete)
);
