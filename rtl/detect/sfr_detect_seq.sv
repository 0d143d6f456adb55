// Detection row read sequencer

module sfr_detect_seq
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
#(
  parameter int NUM_HEADS   = NUM_HEADS_MAX,
  parameter int FEED_DEPTH  = 12,
  parameter int RANGE_DEPTH = 4,
  parameter int ROWQ_DEPTH  = 4,
  localparam int RAM_ADDR_W = HEAD_W + LINE_ADDR_W
) (
  input  logic                   clk,
  input  logic                   rst_n,

  input  logic                   pick_seq_valid,
  output logic                   pick_seq_ready,
  input  sfr_detect_row_t        pick_seq_row,

  output logic [LINE_BANKS-1:0]  seq_ram_rd_en,
  output logic [LINE_BANKS-1:0][RAM_ADDR_W-1:0] seq_ram_rd_addr,
  output logic [LINE_LANES-1:0]  seq_ram_rd_lanes,
  input  sfr_line_beat_t         ram_seq_rd_data,

  output logic                   seq_line_free_valid,
  output logic [HEAD_W-1:0]      seq_line_free_head,
  output logic [1:0]             seq_line_free_gen,
  output logic [LINE_BANKS-1:0][LINE_PTR_W-1:0] seq_line_free_ptr,

  output logic                   seq_cfar_row_valid,
  input  logic                   seq_cfar_row_ready,
  output sfr_detect_row_t        seq_cfar_row,
  output logic                   seq_cfar_feed_valid,
  input  logic                   seq_cfar_feed_ready,
  output sfr_line_word_t         seq_cfar_feed,
  output logic                   seq_cfar_range_valid,
  input  logic                   seq_cfar_range_ready,
  output sfr_sum_word_t          seq_cfar_range,

  input  sfr_ecc_ctl_t           ctrl_seq_ecc,
  output sfr_ecc_evt_t           seq_ctrl_ecc
);

  localparam int SUM_ADDR_W = HEAD_W + ROW_WORD_W;
  localparam int SUM_DEPTH = NUM_HEADS * ROW_WORDS_MAX;
  localparam int SUM_RAM_W = (SUM_DEPTH > 1) ? $clog2(SUM_DEPTH) : 1;
  localparam int FEED_CNT_W = $clog2(FEED_DEPTH + 1);
  localparam int RANGE_CNT_W = $clog2(RANGE_DEPTH + 1);
  localparam int ROWQ_CNT_W = $clog2(ROWQ_DEPTH + 1);
  localparam int JOBS = 4;
  localparam int JOB_IDX_W = $clog2(JOBS);
  localparam int RD_LATENCY = 2;

  // Current row
  logic                   cur_valid_q;
  sfr_detect_row_t        cur_q;
  logic [6:0]             feed_left_q;
  logic [ROW_WORD_W-1:0]  feed_word_q;
  logic [9:0]             feed_need_q;
  logic [ROW_WORD_W:0]    range_left_q;
  logic [ROW_WORD_W-1:0]  range_word_q;
  logic [9:0]             range_need_q;

  // Range job in progress
  logic                   job_active_q;
  logic [5:0]             job_init_left_q;
  logic [ROW_W-1:0]       job_init_row_q;
  logic [3:0]             job_steps_q;

  // FIFO levels and reads in flight
  logic [FEED_CNT_W-1:0]  feed_count;
  logic [RANGE_CNT_W-1:0] range_count;
  logic [ROWQ_CNT_W-1:0]  rowq_count;
  logic [FEED_CNT_W-1:0]  feed_inflight_q;
  logic [RANGE_CNT_W-1:0] range_resv_q;

  // Jobs between their summary read and their write-back
  logic [JOBS-1:0]                        job_busy_q;
  logic [JOBS-1:0][SUM_ADDR_W-1:0]        job_addr_q;
  logic [JOB_IDX_W-1:0]                   job_alloc_q;
  logic [JOB_IDX_W-1:0]                   job_retire_q;

  // Read tags beside the RAM latency
  logic [RD_LATENCY-1:0]                  rtag_valid_q;
  sfr_detect_rtag_t [RD_LATENCY-1:0]      rtag_q;

  logic                   row_done;
  logic                   row_load;
  logic                   rowq_ready;
  logic                   feed_pending;
  logic                   range_pending;
  logic                   prefer_range;
  logic                   job_room;
  logic                   job_hazard;
  logic                   job_start;
  logic                   job_issue;
  logic                   feed_issue;
  logic                   feed_room;
  logic [SUM_ADDR_W-1:0]  job_addr;

  // Row completes once every read is issued
  assign row_done = cur_valid_q && (feed_left_q == '0) && (range_left_q == '0) && !job_active_q;
  assign rowq_ready = (rowq_count != ROWQ_CNT_W'(ROWQ_DEPTH));
  assign row_load = pick_seq_valid && rowq_ready && (!cur_valid_q || row_done);
  assign pick_seq_ready = rowq_ready && (!cur_valid_q || row_done);

  // Choose the read that is needed first
  assign feed_pending  = cur_valid_q && (feed_left_q != '0);
  assign range_pending = cur_valid_q && (range_left_q != '0) && !job_active_q;
  assign prefer_range  = range_pending && (!feed_pending || range_need_q <= feed_need_q);
  assign job_addr      = {cur_q.head, range_word_q};

  always_comb begin
    job_hazard = 1'b0;
    for (int j = 0; j < JOBS; j++) begin
      if (job_busy_q[j] && job_addr_q[j] == job_addr) begin
        job_hazard = 1'b1;
      end
    end
  end

  assign job_room   = (32'(range_count) + 32'(range_resv_q) < RANGE_DEPTH)
                    && !job_busy_q[job_alloc_q] && !job_hazard;
  assign feed_room  = (32'(feed_count) + 32'(feed_inflight_q) < FEED_DEPTH);
  assign job_start  = prefer_range && job_room;
  assign job_issue  = job_active_q || job_start;
  assign feed_issue = !job_issue && !prefer_range && feed_pending && feed_room;

  // Current read of the range job. An order-statistic job reads four consecutive training
  // rows per beat, one from each bank, and jumps over the guard cells and the row itself.
  logic [5:0]             job_init_left;
  logic [ROW_W-1:0]       job_init_row;
  logic [3:0]             job_steps;
  logic                   job_first;
  logic [1:0]             step_index;
  logic                   read_init;
  logic                   read_step;
  logic [LINE_BANKS-1:0]  beat_valid;
  logic [2:0]             beat_count;
  logic                   beat_jump;
  logic [5:0]             init_after;
  logic [ROW_W-1:0]       init_next;
  logic [3:0]             steps_after;
  logic [ROW_W-1:0]       job_row;
  logic                   job_sub;

  assign job_first     = !job_active_q;
  assign job_init_left = job_first ? (cur_q.plan.init ? cur_q.plan.init_count : 6'd0)
                                   : job_init_left_q;
  assign job_init_row  = job_first ? cur_q.plan.init_first : job_init_row_q;
  assign job_steps     = job_first ? cur_q.plan.step_valid : job_steps_q;
  assign read_init     = (job_init_left != '0);
  assign read_step     = !read_init && (job_steps != '0);

  always_comb begin
    step_index = 2'd0;
    for (int i = 3; i >= 0; i--) begin
      if (job_steps[i]) begin
        step_index = 2'(i);
      end
    end
  end

  // Select the rows of this beat
  assign beat_jump = cur_q.plan.skip_valid && (job_init_row < cur_q.plan.skip_row)
                   && ((job_init_row + ROW_W'(LINE_BANKS)) >= cur_q.plan.skip_row);

  always_comb begin
    beat_count = '0;
    for (int i = 0; i < LINE_BANKS; i++) begin
      beat_valid[i] = read_init && (6'(i) < job_init_left) && (cur_q.plan.os || i == 0)
                    && !(cur_q.plan.skip_valid && (job_init_row < cur_q.plan.skip_row)
                         && ((job_init_row + ROW_W'(i)) >= cur_q.plan.skip_row));
      beat_count    = beat_count + 3'(beat_valid[i]);
    end
  end

  assign init_after  = job_init_left - 6'(beat_count);
  assign init_next   = !cur_q.plan.os ? job_init_row + 1'b1
                     : beat_jump ? cur_q.plan.skip_row + ROW_W'(cur_q.plan.skip)
                     : job_init_row + ROW_W'(LINE_BANKS);
  assign steps_after = read_step ? (job_steps & ~(4'b0001 << step_index)) : job_steps;
  assign job_row     = read_init ? job_init_row : cur_q.plan.step_row[step_index];
  assign job_sub     = read_step && cur_q.plan.step_sub[step_index];

  // Line RAM read requests, row r at word (r / 4) of its row in bank r mod 4
  logic [ROW_W-1:0]       read_row;
  logic [ROW_WORD_W-1:0]  read_word;
  logic                   read_single;
  logic [LINE_BANKS-1:0][LINE_PTR_W-1:0] read_ptr;

  assign read_row    = job_issue ? job_row : cur_q.row;
  assign read_word   = job_issue ? range_word_q : feed_word_q;
  assign read_single = feed_issue || (job_issue && read_step);

  always_comb begin
    for (int b = 0; b < LINE_BANKS; b++) begin
      logic [ROW_W-BANK_W-1:0] group;
      if (job_issue && read_init) begin
        group            = job_init_row[ROW_W-1:BANK_W]
                         + (ROW_W - BANK_W)'(BANK_W'(b) < job_init_row[BANK_W-1:0]);
        seq_ram_rd_en[b] = beat_valid[BANK_W'(BANK_W'(b) - job_init_row[BANK_W-1:0])];
      end else begin
        group            = read_row[ROW_W-1:BANK_W];
        seq_ram_rd_en[b] = read_single && (read_row[BANK_W-1:0] == BANK_W'(b));
      end
      read_ptr[b]        = cur_q.frame_base[b] + (LINE_PTR_W'(group) << cur_q.word_log2)
                         + LINE_PTR_W'(read_word);
      seq_ram_rd_addr[b] = {cur_q.head, read_ptr[b][LINE_ADDR_W-1:0]};
    end
  end

  // Mark the lanes that hold cells, a row shorter than a word leaves the upper lanes unwritten
  assign seq_ram_rd_lanes = (cur_q.dprime_log2 >= 4'(LANE_W)) ? '1
                          : LINE_LANES'((LINE_LANES'(1) << cur_q.dprime_log2) - 1'b1);

  // Row state and cursors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q     <= 1'b0;
      feed_left_q     <= '0;
      feed_word_q     <= '0;
      feed_need_q     <= '0;
      range_left_q    <= '0;
      range_word_q    <= '0;
      range_need_q    <= '0;
      job_active_q    <= 1'b0;
      job_init_left_q <= '0;
      job_init_row_q  <= '0;
      job_steps_q     <= '0;
    end else begin
      // Advance the feed cursor
      if (feed_issue) begin
        feed_left_q <= feed_left_q - 7'd1;
        feed_word_q <= (feed_word_q + 1'b1) & ROW_WORD_W'((1 << cur_q.word_log2) - 1);
        if (cur_q.dprime_log2 > 4'd3) begin
          feed_need_q <= feed_need_q + 10'd8 - (feed_need_q == '0 ? 10'(cur_q.feed_start[2:0]) : 10'd0);
        end else begin
          feed_need_q <= feed_need_q + (10'd1 << cur_q.dprime_log2)
                       - (feed_need_q == '0 ? 10'(cur_q.feed_start) : 10'd0);
        end
      end

      // Step through the range job
      if (job_issue) begin
        job_init_left_q <= init_after;
        job_init_row_q  <= init_next;
        job_steps_q     <= steps_after;
        job_active_q    <= (init_after != '0) || (steps_after != '0);
        if ((init_after == '0) && (steps_after == '0)) begin
          range_left_q <= range_left_q - 1'b1;
          range_word_q <= range_word_q + 1'b1;
          range_need_q <= range_need_q + 10'd8;
        end
      end

      // Take the next row
      if (row_load) begin
        cur_valid_q  <= 1'b1;
        feed_left_q  <= pick_seq_row.feed_words;
        feed_word_q  <= ROW_WORD_W'(pick_seq_row.feed_start >> LANE_W);
        feed_need_q  <= '0;
        range_left_q <= pick_seq_row.plan.enable ? (ROW_WORD_W + 1)'(1) << pick_seq_row.word_log2
                                                 : '0;
        range_word_q <= '0;
        range_need_q <= 10'(pick_seq_row.doppler_half) << 1;
        job_active_q <= 1'b0;
      end else if (row_done) begin
        cur_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (row_load) begin
      cur_q <= pick_seq_row;
    end
  end

  // Release rows the next row of the head no longer needs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_line_free_valid <= 1'b0;
      seq_line_free_head  <= '0;
      seq_line_free_gen   <= '0;
      seq_line_free_ptr   <= '0;
    end else begin
      seq_line_free_valid <= row_done;
      if (row_done) begin
        seq_line_free_head <= cur_q.head;
        seq_line_free_gen  <= cur_q.gen;
        for (int b = 0; b < LINE_BANKS; b++) begin
          seq_line_free_ptr[b] <= cur_q.frame_base[b]
                                + (LINE_PTR_W'((cur_q.free_row + ROW_W'(LINE_BANKS - 1 - b)) >> BANK_W)
                                   << cur_q.word_log2);
        end
      end
    end
  end

  // Read tags
  sfr_detect_rtag_t issue_tag;

  always_comb begin
    issue_tag.feed       = feed_issue;
    issue_tag.bank       = read_row[BANK_W-1:0];
    issue_tag.beat       = seq_ram_rd_en;
    issue_tag.job_first  = job_first;
    issue_tag.job_last   = (init_after == '0) && (steps_after == '0);
    issue_tag.use_data   = read_init || read_step;
    issue_tag.sub        = job_sub;
    issue_tag.from_ram   = job_first && !cur_q.plan.init;
    issue_tag.result     = (job_first && !cur_q.plan.init) || (read_init && init_after == '0);
    issue_tag.write_back = cur_q.plan.write_back;
    issue_tag.os         = cur_q.plan.os;
    issue_tag.os_pick    = cur_q.plan.os_pick;
    issue_tag.head       = cur_q.head;
    issue_tag.word       = range_word_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtag_valid_q <= '0;
    end else begin
      rtag_valid_q <= {rtag_valid_q[RD_LATENCY-2:0], job_issue || feed_issue};
    end
  end

  always_ff @(posedge clk) begin
    rtag_q[0] <= issue_tag;
    for (int i = 1; i < RD_LATENCY; i++) begin
      rtag_q[i] <= rtag_q[i-1];
    end
  end

  // Returning read
  sfr_detect_rtag_t ret_tag;
  logic             ret_feed;
  logic             ret_range;

  assign ret_tag   = rtag_q[RD_LATENCY-1];
  assign ret_feed  = rtag_valid_q[RD_LATENCY-1] && ret_tag.feed;
  assign ret_range = rtag_valid_q[RD_LATENCY-1] && !ret_tag.feed;

  // Single reads return from the bank of their row
  sfr_line_word_t ret_data;

  assign ret_data = ram_seq_rd_data[ret_tag.bank];

  // Training sum rows, one word per head and row word
  sfr_sum_word_t    sum_rd_data;
  sfr_sum_word_t    acc_q;
  sfr_sum_word_t    acc_base;
  sfr_sum_word_t    acc_next;
  logic             sum_wr_en;
  sfr_ecc_flip_t    sum_inject;
  logic             sum_ecc_corrected;
  logic             sum_ecc_uncorrected;

  always_comb begin
    for (int l = 0; l < LINE_LANES; l++) begin
      logic [SUM_W-1:0] value;
      value       = SUM_W'(ret_data[l][POWER_W-1:0]);
      acc_base[l] = ret_tag.job_first ? (ret_tag.from_ram ? sum_rd_data[l] : '0) : acc_q[l];
      if (!ret_tag.use_data) begin
        acc_next[l] = acc_base[l];
      end else if (ret_tag.sub) begin
        acc_next[l] = acc_base[l] - value;
      end else begin
        acc_next[l] = acc_base[l] + value;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ret_range) begin
      acc_q <= acc_next;
    end
  end

  // Order-statistic rows, ranked place taken from the list in the cycle after the last beat
  sfr_sum_word_t           os_value;
  logic [RANGE_PICK_W-1:0] range_pick_q;

  sfr_detect_rank u_rank (
    .clk            (clk),
    .seq_rank_valid (ret_range && ret_tag.os),
    .seq_rank_first (ret_tag.job_first),
    .seq_rank_used  (ret_tag.use_data ? ret_tag.beat : '0),
    .seq_rank_pick  (range_pick_q),
    .seq_rank_data  (ram_seq_rd_data),
    .rank_seq_value (os_value)
  );

  logic [SUM_ADDR_W-1:0] sum_wr_addr;
  logic                  sum_wr_en_q;
  logic [SUM_ADDR_W-1:0] sum_wr_addr_q;
  sfr_sum_word_t         sum_wr_data_q;

  assign sum_wr_addr = {ret_tag.head, ret_tag.word};
  assign sum_wr_en = ret_range && ret_tag.job_last && ret_tag.write_back && !ret_tag.os;

  // Register the updated sum before the write, so no path runs from the line RAM through the
  // adder into the sum RAM. The job's word stays busy one cycle longer to cover the write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_wr_en_q <= 1'b0;
    end else begin
      sum_wr_en_q <= sum_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (sum_wr_en) begin
      sum_wr_addr_q <= sum_wr_addr;
      sum_wr_data_q <= acc_next;
    end
  end

  sfr_ram_1r1w #(
    .WIDTH        (LINE_LANES * SUM_W),
    .DEPTH        (SUM_DEPTH),
    .READ_LATENCY (RD_LATENCY)
  ) u_sum_ram (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (sum_wr_en_q),
    .wr_addr         (sum_wr_addr_q[SUM_RAM_W-1:0]),
    .wr_data         (sum_wr_data_q),
    .rd_en           (job_start && !cur_q.plan.os),
    .rd_addr         (job_addr[SUM_RAM_W-1:0]),
    .rd_data         (sum_rd_data),
    .ecc_inject      (sum_inject),
    .ecc_corrected   (sum_ecc_corrected),
    .ecc_uncorrected (sum_ecc_uncorrected)
  );

  // Report only the reads whose sums are used, since a first row's read may find no sums
  sfr_ram_ecc_tap #(
    .DEPTH        (SUM_DEPTH),
    .READ_LATENCY (RD_LATENCY),
    .RAM_INDEX    (ECC_RAM_DETECT_SUM),
    .HEAD_STRIDE  (ROW_WORDS_MAX)
  ) u_sum_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_seq_ecc),
    .wr_en               (sum_wr_en),
    .wr_addr             (sum_wr_addr[SUM_RAM_W-1:0]),
    .rd_en               (job_start && !cur_q.plan.os),
    .rd_addr             (job_addr[SUM_RAM_W-1:0]),
    .rd_written          (!cur_q.plan.init),
    .tap_ram_inject      (sum_inject),
    .ram_tap_corrected   (sum_ecc_corrected),
    .ram_tap_uncorrected (sum_ecc_uncorrected),
    .tap_ctrl_event      (seq_ctrl_ecc)
  );

  // Job scoreboard and FIFO reservations
  logic range_result;
  logic range_push_q;
  logic job_retire;
  logic job_retire_valid_q;

  assign range_result = ret_range && ret_tag.result;
  assign job_retire = ret_range && ret_tag.job_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_busy_q      <= '0;
      job_addr_q      <= '0;
      job_alloc_q     <= '0;
      job_retire_q    <= '0;
      job_retire_valid_q <= 1'b0;
      range_resv_q    <= '0;
      feed_inflight_q <= '0;
    end else begin
      if (job_start) begin
        job_busy_q[job_alloc_q] <= 1'b1;
        job_addr_q[job_alloc_q] <= job_addr;
        job_alloc_q             <= job_alloc_q + 1'b1;
      end
      job_retire_valid_q <= job_retire;
      if (job_retire_valid_q) begin
        job_busy_q[job_retire_q] <= 1'b0;
        job_retire_q             <= job_retire_q + 1'b1;
      end
      if (job_start && !range_push_q) begin
        range_resv_q <= range_resv_q + 1'b1;
      end else if (!job_start && range_push_q) begin
        range_resv_q <= range_resv_q - 1'b1;
      end
      if (feed_issue && !ret_feed) begin
        feed_inflight_q <= feed_inflight_q + 1'b1;
      end else if (!feed_issue && ret_feed) begin
        feed_inflight_q <= feed_inflight_q - 1'b1;
      end
    end
  end

  // Register a job's result before the range FIFO, so the merge and the rank selection take
  // a cycle each
  sfr_sum_word_t range_sum_q;
  logic          range_os_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_push_q <= 1'b0;
    end else begin
      range_push_q <= range_result;
    end
  end

  always_ff @(posedge clk) begin
    if (range_result) begin
      range_os_q   <= ret_tag.os;
      range_pick_q <= ret_tag.os_pick;
      range_sum_q  <= ret_tag.from_ram ? acc_base : acc_next;
    end
  end

  // Hand-over FIFOs to the CFAR datapath
  sfr_sum_word_t range_value;
  logic          rowq_in_ready;
  logic          feed_in_ready;
  logic          range_in_ready;
  logic          unused_ready;

  assign unused_ready = rowq_in_ready ^ feed_in_ready ^ range_in_ready;

  assign range_value = range_os_q ? os_value : range_sum_q;

  sfr_fifo #(
    .T     (sfr_detect_row_t),
    .DEPTH (ROWQ_DEPTH)
  ) u_row_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (row_load),
    .in_ready  (rowq_in_ready),
    .in_data   (pick_seq_row),
    .out_valid (seq_cfar_row_valid),
    .out_ready (seq_cfar_row_ready),
    .out_data  (seq_cfar_row),
    .count     (rowq_count)
  );

  sfr_fifo #(
    .T     (sfr_line_word_t),
    .DEPTH (FEED_DEPTH)
  ) u_feed_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (ret_feed),
    .in_ready  (feed_in_ready),
    .in_data   (ret_data),
    .out_valid (seq_cfar_feed_valid),
    .out_ready (seq_cfar_feed_ready),
    .out_data  (seq_cfar_feed),
    .count     (feed_count)
  );

  sfr_fifo #(
    .T     (sfr_sum_word_t),
    .DEPTH (RANGE_DEPTH)
  ) u_range_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (range_push_q),
    .in_ready  (range_in_ready),
    .in_data   (range_value),
    .out_valid (seq_cfar_range_valid),
    .out_ready (seq_cfar_range_ready),
    .out_data  (seq_cfar_range),
    .count     (range_count)
  );

  // Row fields used only by the CFAR datapath, and the pointer wrap bit
  logic unused_ok;
  assign unused_ok = ^{cur_q, read_ptr, job_addr, sum_wr_addr_q};

endmodule
