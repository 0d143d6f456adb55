// Point output ring packer

module sfr_output_pack
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS  = NUM_HEADS_MAX,
  localparam int HEAD_IDX_W = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1,
  localparam int PTR_W      = $clog2(RECORD_STAGE_DEPTH) + 1,
  localparam int ENTRIES_W  = $clog2(2 * BURST_BEATS_MAX) + 1
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  sfr_ring_cfg_t [NUM_HEADS-1:0]                        ctrl_ring,
  input  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0]         sched_slot_sat,
  input  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0]         sched_slot_late,
  input  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0][13:0]   ingest_slot_wide,
  input  logic          [NUM_HEADS-1:0]                        sched_head_purge,

  output logic                                                 pack_stage_read,
  output logic          [HEAD_IDX_W-1:0]                       pack_stage_head,
  input  sfr_rec_msg_t                                         stage_pack_msg,
  output logic                                                 pack_stage_consume,
  output logic                                                 pack_stage_consume_slot,
  input  logic          [NUM_HEADS-1:0][PTR_W-1:0]             stage_pack_count,

  output logic                                                 pack_wdata_write,
  output logic          [AXI_DATA_W-1:0]                       pack_wdata_data,
  output logic          [1:0]                                  pack_wdata_half,
  output logic                                                 pack_wdata_last,
  input  logic                                                 wdata_pack_room,

  output logic                                                 pack_cpl_push,
  output logic          [HEAD_IDX_W-1:0]                       pack_cpl_head,
  output logic          [ENTRIES_W-1:0]                        pack_cpl_entries,
  output logic                                                 pack_cpl_summary,
  output sfr_tag_t                                             pack_cpl_tag,
  input  logic          [NUM_HEADS-1:0]                        cpl_pack_room,

  output logic                                                 output_fabric_req_valid,
  input  logic                                                 output_fabric_req_ready,
  output sfr_mem_req_t                                         output_fabric_req,

  output logic          [NUM_HEADS-1:0]                        pack_ring_drop,
  output logic          [NUM_HEADS-1:0]                        pack_summary_drop,
  output logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0]         pack_busy
);

  localparam int REQ_DEPTH = 4;
  localparam int RING_LOG2_MIN = 6;
  localparam int RING_LOG2_MAX = 16;
  localparam int RING_W = RING_LOG2_MAX + 1;
  localparam int REC_W = 128;

  typedef enum logic [2:0] {
    PACK_IDLE  = 3'd0,
    PACK_READ  = 3'd1,
    PACK_WAIT  = 3'd2,
    PACK_PROC  = 3'd3,
    PACK_CLOSE = 3'd4
  } pack_state_e;

  pack_state_e state_q;
  pack_state_e state_next;

  logic [HEAD_IDX_W-1:0]                head_q;
  logic [HEAD_IDX_W-1:0]                last_head_q;
  logic [NUM_HEADS-1:0][31:0]           alloc_q;
  logic [NUM_HEADS-1:0][31:0]           used_q;
  logic [NUM_HEADS-1:0][RING_W-1:0]     size_q;
  logic [NUM_HEADS-1:0]                 room_point_q;
  logic [NUM_HEADS-1:0]                 room_summary_q;
  logic [AXI_ADDR_W-1:0]                next_addr_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][POINT_CNT_W-1:0] written_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][POINT_CNT_W-1:0] dropped_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0]     epoch_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]                  count_clear;
  logic [POINT_CNT_W-1:0]                               written_base;
  logic [POINT_CNT_W-1:0]                               dropped_base;

  logic                          open_q;
  sfr_tag_t                      burst_tag_q;
  logic [AXI_ADDR_W-1:0]         burst_addr_q;
  logic [4:0]                    burst_beats_q;
  logic [ENTRIES_W-1:0]          burst_entries_q;
  logic                          burst_summary_q;
  logic [AXI_DATA_W-1:0]         beat_data_q;
  logic [1:0]                    beat_half_q;
  logic [NUM_HEADS-1:0]          ring_drop_q;
  logic [NUM_HEADS-1:0]          summary_drop_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0] busy_q;

  // Selection
  logic [NUM_HEADS-1:0]  select_ok;
  logic                  select_found;
  logic [HEAD_IDX_W-1:0] select_head;
  logic                  req_in_ready;
  sfr_mem_req_t          req_in;
  logic [$clog2(REQ_DEPTH+1)-1:0] req_count;

  // Entry decision
  sfr_rec_msg_t          entry;
  logic [RING_W-1:0]     entry_index;
  logic [RING_W-1:0]     ring_mask;
  logic                  entry_stale;
  logic                  entry_odd;
  logic                  entry_break;
  logic                  do_append;
  logic                  do_drop_point;
  logic                  do_drop_summary;
  logic                  do_consume;
  logic                  do_close;
  logic                  last_entry;
  logic [REC_W-1:0]      append_record;
  sfr_summary_rec_t      summary;
  logic [POINT_CNT_W:0]  dropped_sum;
  logic [RING_W-1:0]     ring_size;

  // Choose the next head with staged records
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      select_ok[head] = (stage_pack_count[head] != '0) && cpl_pack_room[head];
    end
  end

  always_comb begin
    logic [HEAD_IDX_W-1:0] index;
    select_found = 1'b0;
    select_head  = last_head_q;
    for (int step = NUM_HEADS; step >= 1; step--) begin
      index = last_head_q + HEAD_IDX_W'(step);
      if ((32'(index) < NUM_HEADS) && select_ok[index]) begin
        select_found = 1'b1;
        select_head  = index;
      end
    end
  end

  // Ring occupancy, two register stages behind the allocation pointer
  always_ff @(posedge clk) begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      if (ctrl_ring[head].size_log2 < 5'(RING_LOG2_MIN)) begin
        size_q[head] <= RING_W'(1) << RING_LOG2_MIN;
      end else if (ctrl_ring[head].size_log2 > 5'(RING_LOG2_MAX)) begin
        size_q[head] <= RING_W'(1) << RING_LOG2_MAX;
      end else begin
        size_q[head] <= RING_W'(1) << ctrl_ring[head].size_log2;
      end
      used_q[head]         <= alloc_q[head] - ctrl_ring[head].rd_ptr;
      room_point_q[head]   <= (used_q[head][31:RING_W] == '0)
                           && (used_q[head][RING_W-1:0] + RING_W'(2) <= size_q[head]);
      room_summary_q[head] <= (used_q[head][31:RING_W] == '0)
                           && (used_q[head][RING_W-1:0] + RING_W'(1) <= size_q[head]);
    end
  end

  // Ring address of the next entry of the current head
  assign ring_size   = size_q[head_q];
  assign ring_mask   = ring_size - 1'b1;
  assign entry_index = alloc_q[head_q][RING_W-1:0];

  always_ff @(posedge clk) begin
    next_addr_q <= {ctrl_ring[head_q].base[AXI_ADDR_W-1:5], 5'b0}
                 + (AXI_ADDR_W'(entry_index & ring_mask) << 4);
  end

  // Summary of the frame closed by a marker
  assign dropped_sum = (POINT_CNT_W + 1)'(entry.excess) + (POINT_CNT_W + 1)'(dropped_base);

  always_comb begin
    summary                = '0;
    summary.rec_type       = REC_SUMMARY;
    summary.head           = entry.record[3:2];
    summary.frame          = entry.record[23:8];
    summary.points_written = written_base;
    summary.points_dropped = dropped_sum[POINT_CNT_W] ? '1 : dropped_sum[POINT_CNT_W-1:0];
    summary.flag_saturated = sched_slot_sat[head_q][entry.tag.slot];
    summary.flag_truncated = (entry.excess != '0);
    summary.flag_ring_drop = (dropped_base != '0);
    summary.flag_deadline  = sched_slot_late[head_q][entry.tag.slot];
    summary.intf_wide      = ingest_slot_wide[head_q][entry.tag.slot];
  end

  // Decide what the entry under the read port becomes
  assign entry       = stage_pack_msg;
  assign entry_stale = (entry.tag.epoch != sched_slot_epoch[head_q][entry.tag.slot])
                    || sched_head_purge[head_q];
  assign entry_odd   = entry_index[0];
  assign entry_break = open_q
                    && ((entry.tag.slot != burst_tag_q.slot)
                        || ((entry_index & ring_mask) == '0)
                        || (!entry_odd && (next_addr_q[11:0] == '0))
                        || (!entry_odd && (burst_beats_q == 5'(BURST_BEATS_MAX))));
  assign last_entry  = (stage_pack_count[head_q] == PTR_W'(1));

  always_comb begin
    do_append       = 1'b0;
    do_drop_point   = 1'b0;
    do_drop_summary = 1'b0;
    do_consume      = 1'b0;
    do_close        = 1'b0;
    if (state_q == PACK_PROC) begin
      if (entry_stale) begin
        do_consume = 1'b1;
        do_close   = open_q && last_entry;
      end else if (!entry.frame_end) begin
        if (entry_break) begin
          do_close = 1'b1;
        end else if (room_point_q[head_q]) begin
          do_append  = 1'b1;
          do_consume = 1'b1;
          do_close   = last_entry;
        end else begin
          do_drop_point = 1'b1;
          do_consume    = 1'b1;
          do_close      = open_q && last_entry;
        end
      end else if (room_summary_q[head_q]) begin
        if (entry_break) begin
          do_close = 1'b1;
        end else begin
          do_append  = 1'b1;
          do_consume = 1'b1;
          do_close   = 1'b1;
        end
      end else if (open_q) begin
        do_close = 1'b1;
      end else begin
        do_drop_summary = 1'b1;
        do_consume      = 1'b1;
      end
    end
  end

  assign append_record = entry.frame_end ? REC_W'(summary) : entry.record;

  // Sequence
  always_comb begin
    state_next = state_q;
    case (state_q)
      PACK_IDLE: begin
        if (select_found && wdata_pack_room && req_in_ready) begin
          state_next = PACK_READ;
        end
      end
      PACK_READ: state_next = PACK_WAIT;
      PACK_WAIT: state_next = PACK_PROC;
      PACK_PROC: begin
        if (do_close) begin
          state_next = PACK_CLOSE;
        end else if (do_drop_summary || (do_consume && last_entry)) begin
          state_next = PACK_IDLE;
        end else begin
          state_next = PACK_READ;
        end
      end
      PACK_CLOSE: state_next = PACK_IDLE;
      default: state_next = PACK_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= PACK_IDLE;
      head_q      <= '0;
      last_head_q <= '0;
    end else begin
      state_q <= state_next;
      if ((state_q == PACK_IDLE) && (state_next == PACK_READ)) begin
        head_q      <= select_head;
        last_head_q <= select_head;
      end
    end
  end

  assign pack_stage_read         = (state_q == PACK_READ);
  assign pack_stage_head         = head_q;
  assign pack_stage_consume      = do_consume;
  assign pack_stage_consume_slot = entry.tag.slot;

  // Allocation pointers and frame counters
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q        <= '0;
      ring_drop_q    <= '0;
      summary_drop_q <= '0;
    end else begin
      ring_drop_q    <= '0;
      summary_drop_q <= '0;
      if (do_append) begin
        alloc_q[head_q] <= alloc_q[head_q] + 1'b1;
      end
      if (do_drop_point) begin
        ring_drop_q[head_q] <= 1'b1;
      end
      if (do_drop_summary) begin
        summary_drop_q[head_q] <= 1'b1;
      end
    end
  end

  // Count each slot's records until its summary. A purge or a new epoch of the
  // slot clears the count, so a summary never counts an abandoned frame's records.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_q <= '0;
    end else begin
      epoch_q <= sched_slot_epoch;
    end
  end

  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        count_clear[head][slot] = sched_head_purge[head]
                               || (sched_slot_epoch[head][slot] != epoch_q[head][slot]);
      end
    end
  end

  assign written_base = count_clear[head_q][entry.tag.slot] ? '0 : written_q[head_q][entry.tag.slot];
  assign dropped_base = count_clear[head_q][entry.tag.slot] ? '0 : dropped_q[head_q][entry.tag.slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
      dropped_q <= '0;
    end else begin
      for (int head = 0; head < NUM_HEADS; head++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (count_clear[head][slot]) begin
            written_q[head][slot] <= '0;
            dropped_q[head][slot] <= '0;
          end
        end
      end
      if (do_append && !entry.frame_end && (written_base != '1)) begin
        written_q[head_q][entry.tag.slot] <= written_base + 1'b1;
      end
      if (do_drop_point && (dropped_base != '1)) begin
        dropped_q[head_q][entry.tag.slot] <= dropped_base + 1'b1;
      end
      if ((do_append || do_drop_summary) && entry.frame_end) begin
        written_q[head_q][entry.tag.slot] <= '0;
        dropped_q[head_q][entry.tag.slot] <= '0;
      end
    end
  end

  // Burst being built
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q          <= 1'b0;
      burst_summary_q <= 1'b0;
    end else begin
      if (state_q == PACK_CLOSE) begin
        open_q          <= 1'b0;
        burst_summary_q <= 1'b0;
      end else if (do_append) begin
        open_q <= 1'b1;
        if (entry.frame_end) begin
          burst_summary_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (do_append) begin
      if (!open_q) begin
        burst_tag_q     <= entry.tag;
        burst_addr_q    <= {next_addr_q[AXI_ADDR_W-1:5], 5'b0};
        burst_beats_q   <= 5'd1;
        burst_entries_q <= ENTRIES_W'(1);
        beat_data_q     <= entry_odd ? {append_record, REC_W'(0)} : {REC_W'(0), append_record};
        beat_half_q     <= entry_odd ? 2'b10 : 2'b01;
      end else if (entry_odd) begin
        burst_entries_q            <= burst_entries_q + 1'b1;
        beat_data_q[2*REC_W-1:REC_W] <= append_record;
        beat_half_q[1]             <= 1'b1;
      end else begin
        burst_beats_q   <= burst_beats_q + 1'b1;
        burst_entries_q <= burst_entries_q + 1'b1;
        beat_data_q     <= {REC_W'(0), append_record};
        beat_half_q     <= 2'b01;
      end
    end
  end

  // Beat buffer writes, the open beat goes out when the next one starts or at close
  assign pack_wdata_write = (do_append && open_q && !entry_odd) || (state_q == PACK_CLOSE);
  assign pack_wdata_data  = beat_data_q;
  assign pack_wdata_half  = beat_half_q;
  assign pack_wdata_last  = (state_q == PACK_CLOSE);

  // Request and completion entry at close
  assign req_in.addr = burst_addr_q;
  assign req_in.len  = 4'(burst_beats_q - 1'b1);
  assign req_in.tag  = burst_tag_q;

  sfr_fifo #(
    .T     (sfr_mem_req_t),
    .DEPTH (REQ_DEPTH)
  ) u_req_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (state_q == PACK_CLOSE),
    .in_ready  (req_in_ready),
    .in_data   (req_in),
    .out_valid (output_fabric_req_valid),
    .out_ready (output_fabric_req_ready),
    .out_data  (output_fabric_req),
    .count     (req_count)
  );

  assign pack_cpl_push    = (state_q == PACK_CLOSE) || do_drop_summary;
  assign pack_cpl_head    = head_q;
  assign pack_cpl_entries = (state_q == PACK_CLOSE) ? burst_entries_q : '0;
  assign pack_cpl_summary = (state_q == PACK_CLOSE) ? burst_summary_q : 1'b1;
  assign pack_cpl_tag     = (state_q == PACK_CLOSE) ? burst_tag_q : entry.tag;

  // Open burst per slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int head = 0; head < NUM_HEADS; head++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          busy_q[head][slot] <= (head_q == HEAD_IDX_W'(head))
                             && ((open_q && (state_q != PACK_CLOSE) && (burst_tag_q.slot == 1'(slot)))
                                 || (do_append && !open_q && (entry.tag.slot == 1'(slot))));
        end
      end
    end
  end

  logic unused_ok;
  assign unused_ok = ^req_count;

  assign pack_ring_drop    = ring_drop_q;
  assign pack_summary_drop = summary_drop_q;
  assign pack_busy         = busy_q;

endmodule
