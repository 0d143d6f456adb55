// Detection

module sfr_detect
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
#(
  parameter int NUM_HEADS  = NUM_HEADS_MAX,
  parameter int POINTS_NUM = POINTS_MAX,
  parameter int TILE_SIZE  = TILE_SAMPLES
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  sfr_cfg_t      [NUM_HEADS-1:0][NUM_SLOTS-1:0]         sched_snap,
  input  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic          [NUM_HEADS-1:0]                        sched_head_purge,
  input  logic                                                 sched_doppler_valid,
  input  sfr_doppler_job_t                                     sched_doppler_job,
  input  logic                                                 doppler_detect_valid,
  output logic                                                 doppler_detect_ready,
  input  sfr_nci_t                                             doppler_detect_nci,
  output logic          [NUM_HEADS-1:0]                        detect_sched_line_room,
  output logic          [NUM_HEADS-1:0]                        detect_sched_cell_valid,
  output sfr_cell_t     [NUM_HEADS-1:0]                        detect_sched_cell,
  input  logic                                                 sched_detect_pop_valid,
  input  logic          [HEAD_W-1:0]                           sched_detect_pop_head,
  output logic                                                 detect_angle_valid,
  output sfr_cell_t                                            detect_angle_cell,
  output logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0]         detect_sched_busy,
  output sfr_head_evt_t [NUM_HEADS-1:0]                        detect_ctrl_evt,
  input  sfr_ecc_ctl_t                                         ctrl_detect_ecc,
  output sfr_ecc_evt_t  [2:0]                                  detect_ctrl_ecc
);

  localparam int RAM_ADDR_W = HEAD_W + LINE_ADDR_W;
  localparam int HEAD_IDX_W = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1;

  // Input register, never backpressures once out of reset
  logic      ready_q;
  logic      in_valid_q;
  sfr_nci_t  in_cell_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q    <= 1'b0;
      in_valid_q <= 1'b0;
    end else begin
      ready_q    <= 1'b1;
      in_valid_q <= doppler_detect_valid && ready_q;
    end
  end

  always_ff @(posedge clk) begin
    if (doppler_detect_valid && ready_q) begin
      in_cell_q <= doppler_detect_nci;
    end
  end

  assign doppler_detect_ready = ready_q;

  // Per-head line buffer state
  logic [NUM_HEADS-1:0]                   line_wr_en;
  logic [NUM_HEADS-1:0][BANK_W-1:0]       line_wr_bank;
  logic [NUM_HEADS-1:0][LINE_ADDR_W-1:0]  line_wr_word;
  logic [NUM_HEADS-1:0][LANE_W-1:0]       line_wr_lane;
  logic [NUM_HEADS-1:0]                   line_pick_ready;
  sfr_detect_row_t [NUM_HEADS-1:0]        line_pick_row;
  logic [NUM_HEADS-1:0]                   pick_line_take;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]    line_busy;
  logic [NUM_HEADS-1:0][QUEUE_CNT_W-1:0]  push_line_queue_free;
  logic [NUM_HEADS-1:0]                   push_line_row_done;
  logic [NUM_HEADS-1:0]                   push_line_marker_pending;
  logic [NUM_HEADS-1:0]                   push_line_marker_done;
  logic                                   seq_line_free_valid;
  logic [HEAD_W-1:0]                      seq_line_free_head;
  logic [1:0]                             seq_line_free_gen;
  logic [LINE_BANKS-1:0][LINE_PTR_W-1:0]  seq_line_free_ptr;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_line
    sfr_detect_line #(
      .HEAD      (HEAD_W'(h)),
      .TILE_SIZE (TILE_SIZE)
    ) u_line (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .sched_snap                (sched_snap[h]),
      .sched_slot_epoch          (sched_slot_epoch[h]),
      .sched_head_purge          (sched_head_purge[h]),
      .sched_line_dispatch_valid (sched_doppler_valid
                                  && sched_doppler_job.tag.head == HEAD_W'(h)),
      .sched_line_dispatch_job   (sched_doppler_job),
      .input_line_valid          (in_valid_q && in_cell_q.tag.head == HEAD_W'(h)),
      .input_line_cell           (in_cell_q),
      .line_ram_wr_en            (line_wr_en[h]),
      .line_ram_wr_bank          (line_wr_bank[h]),
      .line_ram_wr_word          (line_wr_word[h]),
      .line_ram_wr_lane          (line_wr_lane[h]),
      .push_line_queue_free      (push_line_queue_free[h]),
      .push_line_marker_pending  (push_line_marker_pending[h]),
      .push_line_marker_done     (push_line_marker_done[h]),
      .push_line_row_done        (push_line_row_done[h]),
      .line_pick_ready           (line_pick_ready[h]),
      .line_pick_row             (line_pick_row[h]),
      .pick_line_take            (pick_line_take[h]),
      .seq_line_free_valid       (seq_line_free_valid && seq_line_free_head == HEAD_W'(h)),
      .seq_line_free_gen         (seq_line_free_gen),
      .seq_line_free_ptr         (seq_line_free_ptr),
      .line_sched_room           (detect_sched_line_room[h]),
      .line_busy                 (line_busy[h])
    );
  end

  // Line RAM write, registered from the head that owns the cell
  logic                   wr_en_q;
  logic [RAM_ADDR_W-1:0]  wr_addr_q;
  logic [BANK_W-1:0]      wr_bank_q;
  logic [LANE_W-1:0]      wr_lane_q;
  logic [CELL_W-1:0]      wr_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= |line_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    wr_data_q <= {in_cell_q.shift, in_cell_q.power};
    for (int h = 0; h < NUM_HEADS; h++) begin
      if (line_wr_en[h]) begin
        wr_addr_q <= {HEAD_W'(h), line_wr_word[h]};
        wr_bank_q <= line_wr_bank[h];
        wr_lane_q <= line_wr_lane[h];
      end
    end
  end

  // Line RAM, one RAM per row bank and lane so that a beat reads four rows of a word at once
  localparam int BANK_DEPTH = NUM_HEADS * BANK_WORDS;
  localparam int BANK_ADDR_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam int LINE_RAMS = LINE_BANKS * LINE_LANES;

  logic [LINE_BANKS-1:0]  seq_ram_rd_en;
  logic [LINE_BANKS-1:0][RAM_ADDR_W-1:0] seq_ram_rd_addr;
  logic [LINE_LANES-1:0]  seq_ram_rd_lanes;
  sfr_line_beat_t         ram_seq_rd_data;
  sfr_ecc_flip_t [LINE_RAMS-1:0] bank_inject;
  logic [LINE_RAMS-1:0]   bank_ecc_corrected;
  logic [LINE_RAMS-1:0]   bank_ecc_uncorrected;
  sfr_ecc_evt_t [LINE_RAMS-1:0] bank_ecc;

  for (genvar k = 0; k < LINE_BANKS; k++) begin : g_row_bank
    for (genvar b = 0; b < LINE_LANES; b++) begin : g_bank
      logic ram_wr_en;

      assign ram_wr_en = wr_en_q && wr_bank_q == BANK_W'(k) && wr_lane_q == LANE_W'(b);

      sfr_ram_1r1w #(
        .WIDTH        (CELL_W),
        .DEPTH        (BANK_DEPTH),
        .READ_LATENCY (2)
      ) u_ram (
        .clk             (clk),
        .rst_n           (rst_n),
        .wr_en           (ram_wr_en),
        .wr_addr         (wr_addr_q[BANK_ADDR_W-1:0]),
        .wr_data         (wr_data_q),
        .rd_en           (seq_ram_rd_en[k]),
        .rd_addr         (seq_ram_rd_addr[k][BANK_ADDR_W-1:0]),
        .rd_data         (ram_seq_rd_data[k][b]),
        .ecc_inject      (bank_inject[k*LINE_LANES+b]),
        .ecc_corrected   (bank_ecc_corrected[k*LINE_LANES+b]),
        .ecc_uncorrected (bank_ecc_uncorrected[k*LINE_LANES+b])
      );

      sfr_ram_ecc_tap #(
        .DEPTH        (BANK_DEPTH),
        .READ_LATENCY (2),
        .RAM_INDEX    (ECC_RAM_DETECT_LINE),
        .HEAD_STRIDE  (BANK_WORDS)
      ) u_ram_ecc (
        .clk                 (clk),
        .rst_n               (rst_n),
        .ctrl_ecc_control    (ctrl_detect_ecc),
        .wr_en               (ram_wr_en),
        .wr_addr             (wr_addr_q[BANK_ADDR_W-1:0]),
        .rd_en               (seq_ram_rd_en[k]),
        .rd_addr             (seq_ram_rd_addr[k][BANK_ADDR_W-1:0]),
        .rd_written          (seq_ram_rd_lanes[b]),
        .tap_ram_inject      (bank_inject[k*LINE_LANES+b]),
        .ram_tap_corrected   (bank_ecc_corrected[k*LINE_LANES+b]),
        .ram_tap_uncorrected (bank_ecc_uncorrected[k*LINE_LANES+b]),
        .tap_ctrl_event      (bank_ecc[k*LINE_LANES+b])
      );
    end
  end

  // Row picker, round robin over heads with a row ready
  logic                   pick_valid_q;
  sfr_detect_row_t        pick_row_q;
  logic [HEAD_IDX_W-1:0]  pick_last_q;
  logic                   pick_seq_ready;
  logic                   pick_load;
  logic                   pick_found;
  logic [HEAD_IDX_W-1:0]  pick_head;

  always_comb begin
    pick_found = 1'b0;
    pick_head  = '0;
    for (int i = 1; i <= NUM_HEADS; i++) begin
      int                    index;
      logic [HEAD_IDX_W-1:0] h;

      // Wrap past the last head
      index = int'(pick_last_q) + i;
      if (index >= NUM_HEADS) begin
        index = index - NUM_HEADS;
      end
      h = HEAD_IDX_W'(index);
      if (!pick_found && line_pick_ready[h]) begin
        pick_found = 1'b1;
        pick_head  = HEAD_IDX_W'(h);
      end
    end
  end

  assign pick_load = pick_found && (!pick_valid_q || pick_seq_ready);

  always_comb begin
    pick_line_take = '0;
    if (pick_load) begin
      pick_line_take[pick_head] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_last_q  <= '0;
    end else begin
      if (pick_load) begin
        pick_valid_q <= 1'b1;
        pick_last_q  <= pick_head;
      end else if (pick_seq_ready) begin
        pick_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pick_load) begin
      pick_row_q <= line_pick_row[pick_head];
    end
  end

  // Reserve the picked row's queue space one cycle after the pick
  logic pick_push_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_push_valid_q <= 1'b0;
    end else begin
      pick_push_valid_q <= pick_load;
    end
  end

  // Row reads and the CFAR datapath
  logic              seq_cfar_row_valid;
  logic              seq_cfar_row_ready;
  sfr_detect_row_t   seq_cfar_row;
  logic              seq_cfar_feed_valid;
  logic              seq_cfar_feed_ready;
  sfr_line_word_t    seq_cfar_feed;
  logic              seq_cfar_range_valid;
  logic              seq_cfar_range_ready;
  sfr_sum_word_t     seq_cfar_range;
  logic              cfar_push_valid;
  sfr_detect_ctx_t   cfar_push_ctx;
  logic              cfar_push_detect;
  sfr_ecc_evt_t [0:0] sum_ecc;
  logic [POWER_W-1:0] cfar_push_noise;

  sfr_detect_seq #(
    .NUM_HEADS(NUM_HEADS)
  ) u_seq (
    .clk                  (clk),
    .rst_n                (rst_n),
    .pick_seq_valid       (pick_valid_q),
    .pick_seq_ready       (pick_seq_ready),
    .pick_seq_row         (pick_row_q),
    .seq_ram_rd_en        (seq_ram_rd_en),
    .seq_ram_rd_addr      (seq_ram_rd_addr),
    .ram_seq_rd_data      (ram_seq_rd_data),
    .seq_line_free_valid  (seq_line_free_valid),
    .seq_line_free_head   (seq_line_free_head),
    .seq_line_free_gen    (seq_line_free_gen),
    .seq_line_free_ptr    (seq_line_free_ptr),
    .seq_cfar_row_valid   (seq_cfar_row_valid),
    .seq_cfar_row_ready   (seq_cfar_row_ready),
    .seq_cfar_row         (seq_cfar_row),
    .seq_cfar_feed_valid  (seq_cfar_feed_valid),
    .seq_cfar_feed_ready  (seq_cfar_feed_ready),
    .seq_cfar_feed        (seq_cfar_feed),
    .seq_cfar_range_valid (seq_cfar_range_valid),
    .seq_cfar_range_ready (seq_cfar_range_ready),
    .seq_cfar_range       (seq_cfar_range),
    .ctrl_seq_ecc         (ctrl_detect_ecc),
    .seq_ctrl_ecc         (sum_ecc),
    .seq_ram_rd_lanes     (seq_ram_rd_lanes)
  );

  sfr_detect_cfar u_cfar (
    .clk                  (clk),
    .rst_n                (rst_n),
    .seq_cfar_row_valid   (seq_cfar_row_valid),
    .seq_cfar_row_ready   (seq_cfar_row_ready),
    .seq_cfar_row         (seq_cfar_row),
    .seq_cfar_feed_valid  (seq_cfar_feed_valid),
    .seq_cfar_feed_ready  (seq_cfar_feed_ready),
    .seq_cfar_feed        (seq_cfar_feed),
    .seq_cfar_range_valid (seq_cfar_range_valid),
    .seq_cfar_range_ready (seq_cfar_range_ready),
    .seq_cfar_range       (seq_cfar_range),
    .cfar_push_valid      (cfar_push_valid),
    .cfar_push_ctx        (cfar_push_ctx),
    .cfar_push_detect     (cfar_push_detect),
    .cfar_push_noise      (cfar_push_noise)
  );

  // Point limit, markers and cell queues
  logic [NUM_HEADS-1:0][QUEUE_CNT_W-1:0]  queue_push_fill;
  logic [NUM_HEADS-1:0]                   push_queue_valid;
  sfr_cell_t [NUM_HEADS-1:0]              push_queue_cell;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]    push_busy;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]    queue_busy;
  logic [NUM_HEADS-1:0]                   push_ctrl_point_excess;

  sfr_detect_push #(
    .NUM_HEADS(NUM_HEADS)
  ) u_push (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .sched_snap               (sched_snap),
    .sched_slot_epoch         (sched_slot_epoch),
    .sched_head_purge         (sched_head_purge),
    .cfar_push_valid          (cfar_push_valid),
    .cfar_push_ctx            (cfar_push_ctx),
    .cfar_push_detect         (cfar_push_detect),
    .cfar_push_noise          (cfar_push_noise),
    .pick_push_valid          (pick_push_valid_q),
    .pick_push_head           (pick_row_q.head),
    .pick_push_dprime_log2    (pick_row_q.dprime_log2),
    .queue_push_fill          (queue_push_fill),
    .push_queue_valid         (push_queue_valid),
    .push_queue_cell          (push_queue_cell),
    .push_line_queue_free     (push_line_queue_free),
    .push_line_row_done       (push_line_row_done),
    .push_line_marker_pending (push_line_marker_pending),
    .push_line_marker_done    (push_line_marker_done),
    .push_busy                (push_busy),
    .push_ctrl_point_excess   (push_ctrl_point_excess)
  );

  sfr_ecc_evt_t [NUM_HEADS-1:0] queue_ecc;

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_queue
    sfr_detect_queue #(
      .HEAD_ID(h)
    ) u_queue (
      .clk               (clk),
      .rst_n             (rst_n),
      .sched_head_purge  (sched_head_purge[h]),
      .push_queue_valid  (push_queue_valid[h]),
      .push_queue_cell   (push_queue_cell[h]),
      .queue_push_fill   (queue_push_fill[h]),
      .queue_sched_valid (detect_sched_cell_valid[h]),
      .queue_sched_cell  (detect_sched_cell[h]),
      .sched_queue_pop   (sched_detect_pop_valid && sched_detect_pop_head == HEAD_W'(h)),
      .queue_busy        (queue_busy[h]),
      .ctrl_queue_ecc    (ctrl_detect_ecc),
      .queue_ctrl_ecc    (queue_ecc[h])
    );
  end

  // Merge the RAM reports, one port per group
  sfr_ram_ecc_merge #(
    .NUM_INPUTS(LINE_RAMS)
  ) u_line_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (bank_ecc),
    .merge_ctrl_event (detect_ctrl_ecc[0])
  );

  sfr_ram_ecc_merge #(
    .NUM_INPUTS(1)
  ) u_sum_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (sum_ecc),
    .merge_ctrl_event (detect_ctrl_ecc[1])
  );

  sfr_ram_ecc_merge #(
    .NUM_INPUTS(NUM_HEADS)
  ) u_queue_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (queue_ecc),
    .merge_ctrl_event (detect_ctrl_ecc[2])
  );

  // Popped cell to the angle engine one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      detect_angle_valid <= 1'b0;
    end else begin
      detect_angle_valid <= sched_detect_pop_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (sched_detect_pop_valid) begin
      detect_angle_cell <= detect_sched_cell[HEAD_IDX_W'(sched_detect_pop_head)];
    end
  end

  // Slot busy and events
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        detect_sched_busy[h][s] = line_busy[h][s] || queue_busy[h][s] || push_busy[h][s]
                                || (in_valid_q && in_cell_q.tag.head == HEAD_W'(h)
                                    && in_cell_q.tag.slot == 1'(s))
                                || (detect_angle_valid && detect_angle_cell.tag.head == HEAD_W'(h)
                                    && detect_angle_cell.tag.slot == 1'(s));
      end
      detect_ctrl_evt[h]              = '0;
      detect_ctrl_evt[h].point_excess = push_ctrl_point_excess[h];
    end
  end

  logic unused_ok;
  assign unused_ok = ^{bank_ecc_corrected, bank_ecc_uncorrected, POINTS_NUM, wr_addr_q,
                       seq_ram_rd_addr};

endmodule
