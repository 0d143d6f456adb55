// Cube writer burst reader

module sfr_cube_reader
  import sfr_pkg::*;
  import sfr_cube_pkg::*;
#(
  parameter int  NUM_HEADS   = NUM_HEADS_MAX,
  parameter int  BANK_ADDR_W = 12,
  parameter int  QUEUE_DEPTH = 64,
  parameter int  REQ_DEPTH   = 16
) (
  input  logic                                                  clk,
  input  logic                                                  rst_n,

  // Bursts from the heads' generators
  input  logic            [NUM_HEADS-1:0]                       burst_valid,
  output logic            [NUM_HEADS-1:0]                       burst_ready,
  input  sfr_cube_burst_t [NUM_HEADS-1:0]                       burst,
  output logic            [NUM_HEADS-1:0]                       burst_start,
  output logic            [CUBE_SLOT_W-1:0]                     burst_start_buffer,
  output logic            [NUM_HEADS-1:0]                       burst_end,
  output logic            [CUBE_SLOT_W-1:0]                     burst_end_buffer,

  // Chirp buffer read port
  output logic            [NUM_HEADS-1:0]                       rd_en,
  output logic            [BANK_ADDR_W-1:0]                     rd_addr,
  input  logic            [NUM_HEADS-1:0][CUBE_BANKS-1:0][CUBE_SAMPLE_W-1:0] rd_data,

  // Write queue
  input  logic            [$clog2(QUEUE_DEPTH+1)-1:0]           queue_space,
  input  logic            [$clog2(REQ_DEPTH+1)-1:0]             req_space,
  output logic                                                  wdat_push,
  output logic            [AXI_DATA_W-1:0]                      wdat,
  output logic                                                  req_push,
  output sfr_cube_req_t                                         req
);

  localparam int SLOT_ROW_W = BANK_ADDR_W - CUBE_SLOT_W;
  localparam int ROW_W = SLOT_ROW_W + 1;
  localparam int BLOCK_W = CUBE_OFFSET_W - 3;
  localparam int INFLIGHT_W = 4;

  typedef struct packed {
    logic [HEAD_W-1:0]                head;
    logic [CUBE_SLOT_W-1:0]           buffer;
    logic                             emit;
    logic                             first;
    logic                             last;
    logic [2:0]                       rotate;
    logic [1:0]                       quarter;
    logic [CUBE_BANKS-1:0]            lanes;
    sfr_mem_req_t                     req;
    logic                             chirp_last;
  } sfr_read_ctl_t;

  // Current burst
  logic                             cur_valid_q;
  sfr_cube_burst_t                  cur_q;
  logic [HEAD_W-1:0]                cur_head_q;
  logic [4:0]                       read_index_q;
  logic [4:0]                       read_last_q;
  logic [3:0]                       emit_index_q;
  logic signed [CUBE_OFFSET_W-1:0]  emit_base_q;
  logic [2:0]                       rotate_q;
  logic [CUBE_QUARTER_W+1:0]        quarter_two_q;
  logic [CUBE_QUARTER_W+1:0]        quarter_three_q;

  logic                             issue;
  logic                             issue_done;
  logic                             accept;
  logic [HEAD_W-1:0]                grant;
  logic [HEAD_W-1:0]                rr_q;
  logic [INFLIGHT_W-1:0]            beats_inflight_q;
  logic [INFLIGHT_W-1:0]            bursts_inflight_q;
  logic                             space_ok;

  // Stages after the read
  logic          [4:1]              valid_q;
  sfr_read_ctl_t [3:1]              ctl_q;

  // Round-robin pick among the heads, rr_q stays below NUM_HEADS
  always_comb begin
    grant = rr_q;
    for (int offset = NUM_HEADS - 1; offset >= 0; offset--) begin
      int candidate;
      candidate = int'(rr_q) + offset;
      if (candidate >= NUM_HEADS) begin
        candidate = candidate - NUM_HEADS;
      end
      if (burst_valid[HEAD_W'(candidate)]) begin
        grant = HEAD_W'(candidate);
      end
    end
  end

  assign space_ok   = (32'(beats_inflight_q) + 2 < 32'(queue_space));
  assign issue      = cur_valid_q && space_ok;
  assign issue_done = issue && (read_index_q == read_last_q);
  assign accept     = burst_valid[grant] && (!cur_valid_q || issue_done)
                   && (32'(bursts_inflight_q) + 1 < 32'(req_space));

  always_comb begin
    burst_ready = '0;
    burst_start = '0;
    if (accept) begin
      burst_ready[grant] = 1'b1;
      burst_start[grant] = 1'b1;
    end
  end

  assign burst_start_buffer = burst[grant].buffer;

  // Load a burst: blocks of eight samples from the one holding its first sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q <= 1'b0;
      rr_q        <= '0;
    end else begin
      if (accept) begin
        cur_valid_q <= 1'b1;
        rr_q        <= (int'(grant) == NUM_HEADS - 1) ? '0 : grant + 1'b1;
      end else if (issue_done) begin
        cur_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      cur_q           <= burst[grant];
      cur_head_q      <= grant;
      read_index_q    <= '0;
      read_last_q     <= 5'(burst[grant].len) + 5'((burst[grant].first_sample[2:0] != '0) ? 1 : 0);
      emit_index_q    <= '0;
      emit_base_q     <= burst[grant].first_sample;
      rotate_q        <= burst[grant].first_sample[2:0];
      quarter_two_q   <= (CUBE_QUARTER_W+2)'(burst[grant].quarter) << 1;
      quarter_three_q <= (CUBE_QUARTER_W+2)'(burst[grant].quarter)
                       + ((CUBE_QUARTER_W+2)'(burst[grant].quarter) << 1);
    end else if (issue) begin
      read_index_q <= read_index_q + 1'b1;
      if ((rotate_q == '0) || (read_index_q != '0)) begin
        emit_index_q <= emit_index_q + 1'b1;
        emit_base_q  <= emit_base_q + CUBE_OFFSET_W'(8);
      end
    end
  end

  // Read one block
  logic signed [BLOCK_W-1:0]  block;
  logic signed [CUBE_OFFSET_W-1:0] block_sample;
  logic [1:0]                 block_quarter;
  logic                       block_used;
  logic                       emit;
  logic [CUBE_BANKS-1:0]      lanes;

  always_comb begin
    block        = BLOCK_W'(cur_q.first_sample >>> 3) + BLOCK_W'(read_index_q);
    block_sample = CUBE_OFFSET_W'(block) <<< 3;
    block_quarter = '0;
    if (block_sample >= $signed(CUBE_OFFSET_W'(cur_q.quarter))) begin
      block_quarter = 2'd1;
    end
    if (block_sample >= $signed(CUBE_OFFSET_W'(quarter_two_q))) begin
      block_quarter = 2'd2;
    end
    if (block_sample >= $signed(CUBE_OFFSET_W'(quarter_three_q))) begin
      block_quarter = 2'd3;
    end
    if (block_sample < 0) begin
      block_quarter = '0;
    end

    // Skip the read of a block that holds none of the segment's samples. At a
    // segment that starts or ends in mid-beat such a block lies outside the
    // chirp, and its words may never have been written, so a read would report
    // a false ECC error. Its lanes are left out of the strobes anyway.
    block_used = ((CUBE_OFFSET_W+1)'(block_sample) + (CUBE_OFFSET_W+1)'(8)
                  > $signed({1'b0, cur_q.seg_lo}))
              && ((CUBE_OFFSET_W+1)'(block_sample) < $signed({1'b0, cur_q.seg_hi}));

    emit = (rotate_q == '0) || (read_index_q != '0);
    for (int lane = 0; lane < CUBE_BANKS; lane++) begin
      logic signed [CUBE_OFFSET_W:0] sample;
      sample      = (CUBE_OFFSET_W+1)'(emit_base_q) + (CUBE_OFFSET_W+1)'(lane);
      lanes[lane] = (sample >= $signed({1'b0, cur_q.seg_lo}))
                 && (sample < $signed({1'b0, cur_q.seg_hi}));
    end
  end

  always_comb begin
    rd_en = '0;
    if (issue && block_used) begin
      rd_en[cur_head_q] = 1'b1;
    end
  end

  // A slot is half a chirp-sized region rounded up to a power of two of rows, and a wide chirp
  // starts on an even slot
  assign rd_addr = (BANK_ADDR_W'(cur_q.buffer) << SLOT_ROW_W) + BANK_ADDR_W'(ROW_W'(block));

  // Control alongside the two-cycle read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:1], issue};
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      ctl_q[1].head               <= cur_head_q;
      ctl_q[1].buffer             <= cur_q.buffer;
      ctl_q[1].emit               <= emit;
      ctl_q[1].first              <= emit && (emit_index_q == '0);
      ctl_q[1].last               <= emit && (emit_index_q == cur_q.len);
      ctl_q[1].rotate             <= rotate_q;
      ctl_q[1].quarter            <= block_quarter;
      ctl_q[1].lanes              <= lanes;
      ctl_q[1].req.addr           <= {cur_q.beat_addr, 5'b00000};
      ctl_q[1].req.len            <= cur_q.len;
      ctl_q[1].req.tag            <= cur_q.tag;
      ctl_q[1].chirp_last         <= cur_q.chirp_last;
    end
    for (int stage = 2; stage <= 3; stage++) begin
      if (valid_q[stage-1]) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
    end
  end

  // Undo the bank rotation of the block's quarter
  logic [CUBE_BANKS-1:0][CUBE_SAMPLE_W-1:0] block_s3;
  logic [CUBE_BANKS-1:0][CUBE_SAMPLE_W-1:0] prev_s3;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int position = 0; position < CUBE_BANKS; position++) begin
        block_s3[position] <= rd_data[ctl_q[2].head][3'(position + 2 * int'(ctl_q[2].quarter))];
      end
      prev_s3 <= block_s3;
    end
  end

  // Form the beat from this block and the one before it. Strobes leave with the
  // request, as the lanes of the burst's first and last beats, and never pass
  // through the write data RAM.
  logic [AXI_DATA_W-1:0] beat_s4;
  logic          push_s4;
  sfr_cube_req_t req_s4;
  logic          end_s4;
  logic [HEAD_W-1:0] end_head_s4;
  logic [CUBE_SLOT_W-1:0] end_buffer_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_s4 <= 1'b0;
      end_s4  <= 1'b0;
    end else begin
      push_s4 <= valid_q[3] && ctl_q[3].emit;
      end_s4  <= valid_q[3] && ctl_q[3].emit && ctl_q[3].last;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3] && ctl_q[3].emit) begin
      logic [2*CUBE_BANKS-1:0][CUBE_SAMPLE_W-1:0] pair;
      pair = {block_s3, prev_s3};
      for (int lane = 0; lane < CUBE_BANKS; lane++) begin
        if (ctl_q[3].rotate == '0) begin
          beat_s4[CUBE_SAMPLE_W*lane +: CUBE_SAMPLE_W] <= block_s3[lane];
        end else begin
          beat_s4[CUBE_SAMPLE_W*lane +: CUBE_SAMPLE_W] <= pair[4'(ctl_q[3].rotate) + 4'(lane)];
        end
      end
      req_s4.req        <= ctl_q[3].req;
      req_s4.chirp_last <= ctl_q[3].chirp_last;
      req_s4.last_lanes <= ctl_q[3].lanes;
      if (ctl_q[3].first) begin
        req_s4.first_lanes <= ctl_q[3].lanes;
      end
      end_head_s4   <= ctl_q[3].head;
      end_buffer_s4 <= ctl_q[3].buffer;
    end
  end

  assign wdat_push = push_s4;
  assign wdat      = beat_s4;
  assign req_push  = end_s4;
  assign req       = req_s4;

  always_comb begin
    burst_end = '0;
    if (end_s4) begin
      burst_end[end_head_s4] = 1'b1;
    end
  end

  assign burst_end_buffer = end_buffer_s4;

  // Beats and bursts between the read and the write queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_inflight_q  <= '0;
      bursts_inflight_q <= '0;
    end else begin
      beats_inflight_q  <= beats_inflight_q + INFLIGHT_W'(issue && emit) - INFLIGHT_W'(push_s4);
      bursts_inflight_q <= bursts_inflight_q + INFLIGHT_W'(accept) - INFLIGHT_W'(end_s4);
    end
  end

endmodule
