// Detection line buffer state of one head

module sfr_detect_line
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
#(
  parameter logic [HEAD_W-1:0] HEAD = '0,
  parameter int TILE_SIZE           = TILE_SAMPLES
) (
  input  logic                              clk,
  input  logic                              rst_n,
  input  sfr_cfg_t [NUM_SLOTS-1:0]          sched_snap,
  input  logic [NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic                              sched_head_purge,

  input  logic                              sched_line_dispatch_valid,
  input  sfr_doppler_job_t                  sched_line_dispatch_job,

  input  logic                              input_line_valid,
  input  sfr_nci_t                          input_line_cell,
  output logic                              line_ram_wr_en,
  output logic [BANK_W-1:0]                 line_ram_wr_bank,
  output logic [LINE_ADDR_W-1:0]            line_ram_wr_word,
  output logic [LANE_W-1:0]                 line_ram_wr_lane,

  input  logic [QUEUE_CNT_W-1:0]            push_line_queue_free,
  input  logic                              push_line_marker_pending,
  input  logic                              push_line_marker_done,
  input  logic                              push_line_row_done,
  output logic                              line_pick_ready,
  output sfr_detect_row_t                   line_pick_row,
  input  logic                              pick_line_take,

  input  logic                              seq_line_free_valid,
  input  logic [1:0]                        seq_line_free_gen,
  input  logic [LINE_BANKS-1:0][LINE_PTR_W-1:0] seq_line_free_ptr,

  output logic                              line_sched_room,
  output logic [NUM_SLOTS-1:0]              line_busy
);

  localparam int DESC_NUM = 2;
  localparam int RESV_W = LINE_PTR_W + 1;
  localparam int ROOM_W = LINE_PTR_W + 3;

  // Frame settings derived from a slot snapshot
  typedef struct packed {
    logic [3:0]        dprime_log2;
    logic [2:0]        word_log2;
    logic [3:0]        tile_row_log2;
    logic [ROW_W-1:0]  last_row;
    logic [ROW_W-1:0]  last_tile;
    logic              range_en;
    logic              doppler_en;
    logic [5:0]        range_guard;
    logic [5:0]        range_train;
    logic [2:0]        range_train_log2;
    logic [5:0]        doppler_guard;
    logic [5:0]        doppler_train;
    logic [2:0]        doppler_train_log2;
    sfr_cfar_dims_e    dims;
    logic [15:0]       range_alpha;
    logic [15:0]       doppler_alpha;
    logic              range_os;
    logic              doppler_os;
    logic [RANGE_PICK_W-1:0]   range_pick;
    logic [DOPPLER_PICK_W-1:0] doppler_pick;
  } slot_param_t;

  // Frame held in the line buffer
  typedef struct packed {
    logic                   slot;
    logic [EPOCH_W-1:0]     epoch;
    logic [LINE_BANKS-1:0][LINE_PTR_W-1:0] base;
    logic [ROW_W-1:0]       rows;
    logic                   complete;
  } frame_desc_t;

  slot_param_t [NUM_SLOTS-1:0]           param_q;
  frame_desc_t [DESC_NUM-1:0]            desc_q;
  logic                                  front_q;
  logic [1:0]                            desc_count_q;
  logic [LINE_BANKS-1:0][LINE_PTR_W-1:0] wr_ptr_q;
  logic [LINE_BANKS-1:0][LINE_PTR_W-1:0] free_ptr_q;
  logic [NUM_SLOTS-1:0][LINE_BANKS-1:0][RESV_W-1:0] resv_rows_q;
  logic [NUM_SLOTS-1:0][EPOCH_W-1:0]     resv_epoch_q;
  logic                                  open_valid_q;
  logic                                  open_slot_q;
  logic [BANK_W-1:0]                     open_tile_q;
  logic [ROW_W-1:0]                      test_row_q;
  logic [ROW_W-1:0]                      rows_inflight_q;
  logic                                  inflight_slot_q;
  logic [1:0]                            gen_q;
  logic                                  room_q;

  // Slot parameters, static while a frame runs
  function automatic slot_param_t derive(input sfr_cfg_t cfg);
    slot_param_t p;
    logic [3:0]  tile_log2;
    p.dprime_log2        = sfr_dprime_log2(cfg);
    p.word_log2          = (p.dprime_log2 > 4'd3) ? 3'(p.dprime_log2 - 4'd3) : 3'd0;
    tile_log2            = sfr_tile_log2(cfg, $clog2(TILE_SIZE));
    p.tile_row_log2      = tile_log2;
    p.last_row           = ROW_W'((1 << cfg.range_log2) - 1);
    p.last_tile          = ROW_W'((1 << (cfg.range_log2 - tile_log2)) - 1);
    p.range_en           = (cfg.cfar_dims != CFAR_DOPPLER);
    p.doppler_en         = (cfg.cfar_dims != CFAR_RANGE);
    p.range_guard        = p.range_en ? 6'(cfg.range_guard) : 6'd0;
    p.range_train        = p.range_en ? 6'(1 << cfg.range_train_log2) : 6'd0;
    p.range_train_log2   = cfg.range_train_log2;
    p.doppler_guard      = p.doppler_en ? 6'(cfg.doppler_guard) : 6'd0;
    p.doppler_train      = p.doppler_en ? 6'(1 << cfg.doppler_train_log2) : 6'd0;
    p.doppler_train_log2 = cfg.doppler_train_log2;
    p.dims               = cfg.cfar_dims;
    p.range_alpha        = cfg.range_alpha;
    p.doppler_alpha      = cfg.doppler_alpha;
    p.range_os           = p.range_en && cfg.range_os;
    p.doppler_os         = p.doppler_en && cfg.doppler_os;
    p.range_pick         = RANGE_PICK_W'(cfg.range_rank - 6'd1);
    p.doppler_pick       = DOPPLER_PICK_W'(cfg.doppler_rank - 6'd1);
    return p;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      param_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        param_q[s] <= derive(sched_snap[s]);
      end
    end
  end

  // Front and back frames
  frame_desc_t front;
  frame_desc_t back;
  logic        back_index;
  slot_param_t front_param;

  assign back_index  = front_q ^ (desc_count_q == 2'd2);
  assign front       = desc_q[front_q];
  assign back        = desc_q[back_index];
  assign front_param = param_q[front.slot];

  // Classify the arriving cell
  logic              cell_fresh;
  logic              cell_starts;
  logic              back_match;
  logic              accept_new;
  logic              accept_more;
  logic              cell_row_end;
  logic [LINE_BANKS-1:0][LINE_PTR_W-1:0] cell_base;
  logic [BANK_W-1:0] cell_bank;
  slot_param_t       cell_param;

  assign cell_param  = param_q[input_line_cell.tag.slot];
  assign cell_fresh  = (input_line_cell.tag.epoch == sched_slot_epoch[input_line_cell.tag.slot]);
  assign cell_starts = (input_line_cell.range_bin == '0) && (input_line_cell.dprime == '0);
  assign back_match  = (desc_count_q != 2'd0) && (back.slot == input_line_cell.tag.slot)
                     && (back.epoch == input_line_cell.tag.epoch) && !back.complete;
  assign accept_new  = input_line_valid && !sched_head_purge && cell_fresh && cell_starts
                     && (desc_count_q != 2'd2);
  assign accept_more = input_line_valid && !sched_head_purge && cell_fresh && !cell_starts
                     && back_match;
  assign cell_row_end = (accept_new || accept_more) && input_line_cell.row_last;
  assign cell_base   = accept_new ? wr_ptr_q : back.base;
  assign cell_bank   = input_line_cell.range_bin[BANK_W-1:0];

  // Line RAM write address of the cell, row r in bank r mod 4
  always_comb begin
    logic [LINE_PTR_W-1:0] row_offset;
    row_offset       = LINE_PTR_W'(input_line_cell.range_bin >> BANK_W) << cell_param.word_log2;
    line_ram_wr_en   = accept_new || accept_more;
    line_ram_wr_bank = cell_bank;
    line_ram_wr_word = LINE_ADDR_W'(cell_base[cell_bank] + row_offset
                                    + LINE_PTR_W'(input_line_cell.dprime >> LANE_W));
    line_ram_wr_lane = input_line_cell.dprime[LANE_W-1:0];
  end

  // Stale front frame, dropped once nothing of it is in flight
  logic front_stale;
  logic stale_drop;
  logic front_pop;

  assign front_stale = (desc_count_q != 2'd0)
                     && (front.epoch != sched_slot_epoch[front.slot]);
  // A taken row is never stale, so the take is left out of the drop
  assign stale_drop  = front_stale && (rows_inflight_q == '0) && !push_line_marker_pending
                     && !sched_head_purge;
  assign front_pop   = stale_drop || (push_line_marker_done && !sched_head_purge);

  // Frame descriptors and line pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_q       <= '0;
      front_q      <= 1'b0;
      desc_count_q <= '0;
      wr_ptr_q     <= '0;
      free_ptr_q   <= '0;
      gen_q        <= '0;
    end else if (sched_head_purge) begin
      desc_q       <= '0;
      front_q      <= 1'b0;
      desc_count_q <= '0;
      wr_ptr_q     <= '0;
      free_ptr_q   <= '0;
      if (desc_count_q != 2'd0 || wr_ptr_q != free_ptr_q) begin
        gen_q <= gen_q + 2'd1;
      end
    end else begin
      logic [1:0] count;
      logic       front_index;
      count       = desc_count_q;
      front_index = front_q;

      // Count a row into the back frame
      if (accept_more) begin
        if (input_line_cell.row_last) begin
          desc_q[back_index].rows <= back.rows + 1'b1;
        end
        if (input_line_cell.frame_last) begin
          desc_q[back_index].complete <= 1'b1;
        end
      end

      // Open a new frame behind the others
      if (accept_new) begin
        desc_q[front_q ^ (desc_count_q != 2'd0)] <= '{
            slot: input_line_cell.tag.slot,
            epoch: input_line_cell.tag.epoch,
            base: wr_ptr_q,
            rows: ROW_W'(input_line_cell.row_last),
            complete: input_line_cell.frame_last
        };
        count = count + 2'd1;
      end

      if (cell_row_end) begin
        wr_ptr_q[cell_bank] <= wr_ptr_q[cell_bank] + (LINE_PTR_W'(1) << cell_param.word_log2);
      end

      // Retire the front frame
      if (front_pop) begin
        front_index = !front_q;
        count       = count - 2'd1;
        if (stale_drop) begin
          free_ptr_q <= (desc_count_q == 2'd2) ? back.base : wr_ptr_q;
          gen_q      <= gen_q + 2'd1;
        end
      end else if (seq_line_free_valid && seq_line_free_gen == gen_q) begin
        free_ptr_q <= seq_line_free_ptr;
      end

      if (count == 2'd0) begin
        front_index = 1'b0;
      end
      front_q      <= front_index;
      desc_count_q <= count;
    end
  end

  // Rows of a tile that fall in one bank
  function automatic logic [RESV_W-1:0] tile_bank_rows(
      input logic [BANK_W-1:0] tile, input logic [3:0] row_log2, input logic [BANK_W-1:0] bank);
    if (row_log2 >= 4'(BANK_W)) begin
      return RESV_W'(1) << (row_log2 - 4'(BANK_W));
    end
    if (row_log2 == 4'd1) begin
      return RESV_W'(bank[1] == tile[0]);
    end
    return RESV_W'(bank == tile);
  endfunction

  // Tile reservations per slot and bank, released row by row as the tile arrives
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_rows_q  <= '0;
      resv_epoch_q <= '0;
      open_valid_q <= 1'b0;
      open_slot_q  <= 1'b0;
      open_tile_q  <= '0;
    end else if (sched_head_purge) begin
      resv_rows_q  <= '0;
      open_valid_q <= 1'b0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic                   stale;
        logic                   dispatch;
        dispatch = sched_line_dispatch_valid && sched_line_dispatch_job.tag.slot == 1'(s);
        stale    = (resv_epoch_q[s] != sched_slot_epoch[s])
                 || (dispatch && sched_line_dispatch_job.tag.epoch != resv_epoch_q[s]);
        for (int b = 0; b < LINE_BANKS; b++) begin
          logic [RESV_W-1:0] rows;
          rows = resv_rows_q[s][b];
          if (resv_epoch_q[s] != sched_slot_epoch[s]) begin
            rows = '0;
          end
          if (cell_row_end && input_line_cell.tag.slot == 1'(s) && cell_bank == BANK_W'(b)
              && rows != '0) begin
            rows = rows - 1'b1;
          end
          if (dispatch) begin
            if (stale) begin
              rows = '0;
            end
            rows = rows + tile_bank_rows(sched_line_dispatch_job.tile[BANK_W-1:0],
                                         param_q[s].tile_row_log2, BANK_W'(b));
          end
          resv_rows_q[s][b] <= rows;
        end
        if (dispatch) begin
          resv_epoch_q[s] <= sched_line_dispatch_job.tag.epoch;
        end
      end

      // Remember which slot and tile come next while a frame is half admitted
      if (sched_line_dispatch_valid) begin
        open_slot_q  <= sched_line_dispatch_job.tag.slot;
        open_tile_q  <= sched_line_dispatch_job.tile[BANK_W-1:0] + 1'b1;
        open_valid_q <= (ROW_W'(sched_line_dispatch_job.tile)
                         != param_q[sched_line_dispatch_job.tag.slot].last_tile);
      end
    end
  end

  // Room for one more tile in every bank beside the held rows and the reserved tiles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= 1'b0;
    end else begin
      logic empty;
      logic fits;
      empty = 1'b1;
      fits  = 1'b1;
      for (int b = 0; b < LINE_BANKS; b++) begin
        logic [ROOM_W-1:0] held;
        logic [ROOM_W-1:0] reserved;
        logic [ROOM_W-1:0] tile_words;
        logic [ROOM_W-1:0] first_words;
        first_words = '0;
        held     = ROOM_W'(LINE_PTR_W'(wr_ptr_q[b] - free_ptr_q[b]));
        reserved = (ROOM_W'(resv_rows_q[0][b]) << param_q[0].word_log2)
                 + (ROOM_W'(resv_rows_q[1][b]) << param_q[1].word_log2);
        if (open_valid_q) begin
          tile_words = ROOM_W'(tile_bank_rows(open_tile_q, param_q[open_slot_q].tile_row_log2,
                                              BANK_W'(b))) << param_q[open_slot_q].word_log2;
        end else begin
          tile_words  = ROOM_W'(tile_bank_rows('0, param_q[0].tile_row_log2, BANK_W'(b)))
                      << param_q[0].word_log2;
          first_words = ROOM_W'(tile_bank_rows('0, param_q[1].tile_row_log2, BANK_W'(b)))
                      << param_q[1].word_log2;
          if (first_words > tile_words) begin
            tile_words = first_words;
          end
        end
        if (held != '0 || reserved != '0) begin
          empty = 1'b0;
        end
        if (held + reserved + tile_words > ROOM_W'(BANK_WORDS)) begin
          fits = 1'b0;
        end
      end
      room_q <= !sched_head_purge && (empty || fits);
    end
  end

  assign line_sched_room = room_q;

  // Next row to test and rows still in the CFAR datapath
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      test_row_q      <= '0;
      rows_inflight_q <= '0;
      inflight_slot_q <= 1'b0;
    end else begin
      if (sched_head_purge || front_pop) begin
        test_row_q <= '0;
      end else if (pick_line_take) begin
        test_row_q <= test_row_q + 1'b1;
      end
      if (pick_line_take) begin
        inflight_slot_q <= front.slot;
      end
      if (pick_line_take && !push_line_row_done) begin
        rows_inflight_q <= rows_inflight_q + 1'b1;
      end else if (!pick_line_take && push_line_row_done) begin
        rows_inflight_q <= rows_inflight_q - 1'b1;
      end
    end
  end

  // Candidate row plan, three stages after any change of the front frame or row
  logic [2:0]        settle_q;
  logic              cand_change;
  logic [ROW_W-1:0]  a_row_q;
  logic [ROW_W-1:0]  a_last_q;
  logic [5:0]        a_half_q;
  logic [5:0]        a_guard_q;
  logic [5:0]        a_train_q;
  slot_param_t       a_param_q;
  frame_desc_t       a_desc_q;
  logic [ROW_W-1:0]  b_hi_q;
  logic [ROW_W-1:0]  b_hi_next_q;
  logic [ROW_W-1:0]  b_lo_q;
  logic [ROW_W-1:0]  b_lo_next_q;
  logic [ROW_W-1:0]  b_row_q;
  logic [ROW_W-1:0]  b_last_q;
  logic [5:0]        b_guard_q;
  logic [5:0]        b_train_q;
  slot_param_t       b_param_q;
  frame_desc_t       b_desc_q;
  logic [9:0]        b_feed_start_q;
  logic [9:0]        b_feed_cells_q;
  logic [9:0]        b_feed_span_q;
  logic [9:0]        b_lane_mask_q;
  logic [1:0]        b_lane_log2_q;
  sfr_detect_row_t   c_row_q;
  logic [ROW_W-1:0]  c_hi_q;

  assign cand_change = pick_line_take || front_pop || accept_new || sched_head_purge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (cand_change) begin
      settle_q <= '0;
    end else begin
      settle_q <= {settle_q[1:0], 1'b1};
    end
  end

  // Stage A: row and window half-widths
  always_ff @(posedge clk) begin
    a_row_q   <= test_row_q;
    a_last_q  <= front_param.last_row;
    a_guard_q <= front_param.range_guard;
    a_train_q <= front_param.range_train;
    a_half_q  <= front_param.range_guard + front_param.range_train;
    a_param_q <= front_param;
    a_desc_q  <= front;
  end

  // Stage B: window bounds of this row and the next
  always_ff @(posedge clk) begin
    b_hi_q      <= sfr_detect_hi(a_row_q, a_last_q, a_half_q, a_train_q);
    b_hi_next_q <= sfr_detect_hi(a_row_q + 1'b1, a_last_q, a_half_q, a_train_q);
    b_lo_q      <= sfr_detect_lo(a_row_q, a_last_q, a_half_q, a_train_q);
    b_lo_next_q <= sfr_detect_lo(a_row_q + 1'b1, a_last_q, a_half_q, a_train_q);
    b_row_q     <= a_row_q;
    b_last_q    <= a_last_q;
    b_guard_q   <= a_guard_q;
    b_train_q   <= a_train_q;
    b_param_q   <= a_param_q;
    b_desc_q    <= a_desc_q;
  end

  // Stage B: Doppler feed, D' + 2 half cells from index -half, whole words per read
  always_ff @(posedge clk) begin
    logic [9:0] cells;
    logic [9:0] half;
    logic [9:0] start;
    logic [9:0] lane_mask;
    logic [1:0] lane_log2;
    cells     = 10'd1 << a_param_q.dprime_log2;
    half      = 10'(a_param_q.doppler_guard + a_param_q.doppler_train);
    start     = (cells - half) & (cells - 10'd1);
    lane_log2 = (a_param_q.dprime_log2 > 4'd3) ? 2'd3 : 2'(a_param_q.dprime_log2);
    lane_mask = (10'd1 << lane_log2) - 10'd1;
    b_feed_start_q <= start;
    b_feed_cells_q <= cells + (half << 1);
    b_feed_span_q  <= (start & lane_mask) + cells + (half << 1);
    b_lane_mask_q  <= lane_mask;
    b_lane_log2_q  <= lane_log2;
  end

  // Stage C: reads of the range plan and the Doppler taps
  always_ff @(posedge clk) begin
    sfr_detect_row_t  r;
    sfr_detect_plan_t plan;
    logic             last_row;
    last_row = (b_row_q == b_last_q);

    plan.enable     = b_param_q.range_en;
    plan.init       = (b_row_q == '0);
    plan.init_first = ROW_W'(b_guard_q) + 1'b1;
    plan.init_count = b_train_q << 1;
    plan.step_row[0]   = b_row_q - ROW_W'(b_guard_q);
    plan.step_valid[0] = (b_row_q >= ROW_W'(b_guard_q));
    plan.step_sub[0]   = 1'b0;
    plan.step_row[1]   = b_hi_q + 1'b1;
    plan.step_valid[1] = (b_hi_next_q > b_hi_q);
    plan.step_sub[1]   = 1'b0;
    plan.step_row[2]   = b_row_q + ROW_W'(b_guard_q) + 1'b1;
    plan.step_valid[2] = (b_row_q + ROW_W'(b_guard_q) + 1'b1 <= b_hi_q);
    plan.step_sub[2]   = 1'b1;
    plan.step_row[3]   = b_lo_q;
    plan.step_valid[3] = (b_lo_next_q > b_lo_q);
    plan.step_sub[3]   = 1'b1;
    plan.write_back    = !last_row;
    if (last_row) begin
      plan.step_valid = '0;
    end

    // Order statistic: all 2T training rows every row, jumping over the guard and the row
    plan.os         = b_param_q.range_os;
    plan.os_pick    = b_param_q.range_pick;
    plan.skip_valid = b_param_q.range_os && (b_row_q > ROW_W'(b_guard_q));
    plan.skip_row   = b_row_q - ROW_W'(b_guard_q);
    plan.skip       = 4'((b_guard_q << 1) + 6'd1);
    if (b_param_q.range_os) begin
      plan.init       = 1'b1;
      plan.init_first = (b_row_q > ROW_W'(b_guard_q)) ? b_lo_q
                                                      : b_row_q + ROW_W'(b_guard_q) + 1'b1;
      plan.step_valid = '0;
      plan.write_back = 1'b0;
    end

    r.head               = HEAD;
    r.gen                = gen_q;
    r.tag                = '{head: HEAD, slot: b_desc_q.slot, epoch: b_desc_q.epoch};
    r.row                = b_row_q;
    r.last_row           = last_row;
    r.frame_base         = b_desc_q.base;
    r.dprime_log2        = b_param_q.dprime_log2;
    r.word_log2          = b_param_q.word_log2;
    r.free_row           = last_row ? b_last_q + 1'b1 : b_lo_next_q;
    r.doppler_en         = b_param_q.doppler_en;
    r.doppler_half       = b_param_q.doppler_guard + b_param_q.doppler_train;
    r.feed_start         = DPRIME_W'(b_feed_start_q);
    r.feed_cells         = 10'(b_feed_cells_q);
    r.feed_words         = 7'((b_feed_span_q + b_lane_mask_q) >> b_lane_log2_q);
    r.tap_lead           = b_param_q.doppler_train;
    r.tap_lag_in         = (b_param_q.doppler_guard << 1) + b_param_q.doppler_train + 6'd1;
    r.tap_lag_out        = (b_param_q.doppler_guard << 1) + (b_param_q.doppler_train << 1) + 6'd1;
    r.doppler_train_log2 = b_param_q.doppler_train_log2;
    r.range_train_log2   = b_param_q.range_train_log2;
    r.dims               = b_param_q.dims;
    r.range_alpha        = b_param_q.range_alpha;
    r.doppler_alpha      = b_param_q.doppler_alpha;
    r.range_os           = b_param_q.range_os;
    r.doppler_os         = b_param_q.doppler_os;
    r.doppler_pick       = b_param_q.doppler_pick;
    r.plan               = plan;
    c_row_q <= r;

    // The row's own update of the training sums reads one row past its window
    c_hi_q  <= (b_param_q.range_en && !b_param_q.range_os) ? b_hi_next_q : b_hi_q;
  end

  // Row ready to test: window arrived, queue room for a full row, frame still current
  logic [QUEUE_CNT_W-1:0] row_cells;

  assign row_cells = QUEUE_CNT_W'(1) << c_row_q.dprime_log2;

  assign line_pick_ready = settle_q[2] && (desc_count_q != 2'd0) && !front_stale
                         && !sched_head_purge && !push_line_marker_pending
                         && (test_row_q <= front_param.last_row)
                         && (front.complete || front.rows > c_hi_q)
                         && (push_line_queue_free >= row_cells);
  assign line_pick_row   = c_row_q;

  // Slot busy: frames held, tiles reserved, rows in the datapath
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      line_busy[s] = (resv_rows_q[s] != '0)
                   || (rows_inflight_q != '0 && inflight_slot_q == 1'(s))
                   || (desc_count_q != 2'd0 && desc_q[front_q].slot == 1'(s))
                   || (desc_count_q == 2'd2 && desc_q[!front_q].slot == 1'(s));
    end
  end

  // Fields the write path and the plan do not read
  logic unused_ok;
  assign unused_ok = ^{input_line_cell.power, input_line_cell.shift, cell_param, b_param_q,
                       b_desc_q, b_feed_start_q};

endmodule
