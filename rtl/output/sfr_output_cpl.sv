// Point output write completions

module sfr_output_cpl
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS  = NUM_HEADS_MAX,
  localparam int HEAD_IDX_W = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1,
  localparam int ENTRIES_W  = $clog2(2 * BURST_BEATS_MAX) + 1
) (
  input  logic                                         clk,
  input  logic                                         rst_n,

  input  logic                                         pack_cpl_push,
  input  logic          [HEAD_IDX_W-1:0]               pack_cpl_head,
  input  logic          [ENTRIES_W-1:0]                pack_cpl_entries,
  input  logic                                         pack_cpl_summary,
  input  sfr_tag_t                                     pack_cpl_tag,
  output logic          [NUM_HEADS-1:0]                cpl_pack_room,

  input  logic                                         fabric_output_bresp_valid,
  input  sfr_mem_bresp_t                               fabric_output_bresp,

  output logic                                         output_sched_summary_valid,
  output sfr_tag_t                                     output_sched_summary,
  output logic          [NUM_HEADS-1:0][31:0]          output_ctrl_wr_ptr,
  output logic          [NUM_HEADS-1:0]                cpl_frame_done,
  output logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0] cpl_busy
);

  localparam int BURSTS_MAX = 8;
  localparam int COUNT_W = $clog2(BURSTS_MAX + 1);

  // A burst with no entries marks a summary dropped on a full ring
  typedef struct packed {
    logic [ENTRIES_W-1:0] entries;
    logic                 summary;
    sfr_tag_t             tag;
  } burst_t;

  burst_t                                        push_burst;
  logic [NUM_HEADS-1:0]                          fifo_in_ready;
  logic [NUM_HEADS-1:0]                          fifo_valid;
  logic [NUM_HEADS-1:0]                          fifo_pop;
  burst_t [NUM_HEADS-1:0]                        fifo_front;
  logic [NUM_HEADS-1:0][COUNT_W-1:0]             fifo_count;

  logic                                          resp_head_ok;
  logic [HEAD_IDX_W-1:0]                         resp_head;
  logic                                          marker_found;
  logic [HEAD_IDX_W-1:0]                         marker_head;
  logic                                          pop_valid;
  logic [HEAD_IDX_W-1:0]                         pop_head;
  logic                                          pop_err;
  burst_t                                        pop_burst;

  logic [NUM_HEADS-1:0]                          marker_q;
  logic [NUM_HEADS-1:0][31:0]                    wr_ptr_q;
  logic                                          summary_valid_q;
  sfr_tag_t                                      summary_q;
  logic [NUM_HEADS-1:0]                          frame_done_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][COUNT_W-1:0] slot_count_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][COUNT_W-1:0] slot_count_next;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]           busy_q;

  assign push_burst.entries = pack_cpl_entries;
  assign push_burst.summary = pack_cpl_summary;
  assign push_burst.tag     = pack_cpl_tag;

  // Bursts of each head in issue order
  for (genvar head = 0; head < NUM_HEADS; head++) begin : g_head
    sfr_fifo #(
      .T     (burst_t),
      .DEPTH (BURSTS_MAX)
    ) u_bursts (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .in_valid  (pack_cpl_push && (pack_cpl_head == HEAD_IDX_W'(head))),
      .in_ready  (fifo_in_ready[head]),
      .in_data   (push_burst),
      .out_valid (fifo_valid[head]),
      .out_ready (fifo_pop[head]),
      .out_data  (fifo_front[head]),
      .count     (fifo_count[head])
    );
  end

  // Hold a head's next burst while its dropped summary waits, so no response meets it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      marker_q <= '0;
    end else begin
      for (int head = 0; head < NUM_HEADS; head++) begin
        if (pack_cpl_push && (pack_cpl_head == HEAD_IDX_W'(head)) && (pack_cpl_entries == '0)) begin
          marker_q[head] <= 1'b1;
        end else if (fifo_pop[head] && (fifo_front[head].entries == '0)) begin
          marker_q[head] <= 1'b0;
        end
      end
    end
  end

  assign cpl_pack_room = fifo_in_ready & ~marker_q;

  // A response retires the head's oldest burst, a dropped summary retires in a free cycle
  assign resp_head_ok = (32'(fabric_output_bresp.head) < NUM_HEADS);
  assign resp_head    = fabric_output_bresp.head[HEAD_IDX_W-1:0];

  always_comb begin
    marker_found = 1'b0;
    marker_head  = '0;
    for (int head = NUM_HEADS - 1; head >= 0; head--) begin
      if (fifo_valid[head] && (fifo_front[head].entries == '0)) begin
        marker_found = 1'b1;
        marker_head  = HEAD_IDX_W'(head);
      end
    end
  end

  assign pop_valid = (fabric_output_bresp_valid && resp_head_ok) || marker_found;
  assign pop_head  = (fabric_output_bresp_valid && resp_head_ok) ? resp_head : marker_head;
  assign pop_err   = fabric_output_bresp_valid && fabric_output_bresp.err;
  assign pop_burst = fifo_front[pop_head];

  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      fifo_pop[head] = pop_valid && (pop_head == HEAD_IDX_W'(head)) && fifo_valid[head];
    end
  end

  // Entries per slot still waiting for their response
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        slot_count_next[head][slot] = slot_count_q[head][slot];
        if (pack_cpl_push && (pack_cpl_head == HEAD_IDX_W'(head)) && (pack_cpl_tag.slot == 1'(slot))) begin
          slot_count_next[head][slot] = slot_count_next[head][slot] + 1'b1;
        end
        if (fifo_pop[head] && (fifo_front[head].tag.slot == 1'(slot))) begin
          slot_count_next[head][slot] = slot_count_next[head][slot] - 1'b1;
        end
      end
    end
  end

  // Write pointers, summaries and events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q        <= '0;
      summary_valid_q <= 1'b0;
      summary_q       <= '0;
      frame_done_q    <= '0;
      slot_count_q    <= '0;
      busy_q          <= '0;
    end else begin
      summary_valid_q <= 1'b0;
      frame_done_q    <= '0;
      if (pop_valid && fifo_valid[pop_head]) begin
        wr_ptr_q[pop_head] <= wr_ptr_q[pop_head] + 32'(pop_burst.entries);
        if (pop_burst.summary) begin
          summary_valid_q <= 1'b1;
          summary_q       <= pop_burst.tag;
          if ((pop_burst.entries != '0) && !pop_err) begin
            frame_done_q[pop_head] <= 1'b1;
          end
        end
      end
      slot_count_q <= slot_count_next;
      for (int head = 0; head < NUM_HEADS; head++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          busy_q[head][slot] <= (slot_count_next[head][slot] != '0);
        end
      end
    end
  end

  assign output_sched_summary_valid = summary_valid_q;
  assign output_sched_summary       = summary_q;
  assign output_ctrl_wr_ptr         = wr_ptr_q;
  assign cpl_frame_done             = frame_done_q;
  assign cpl_busy                   = busy_q;

  logic unused_ok;
  assign unused_ok = ^fifo_count;

endmodule
