// Detection CFAR datapath

module sfr_detect_cfar
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  input  logic                  seq_cfar_row_valid,
  output logic                  seq_cfar_row_ready,
  input  sfr_detect_row_t       seq_cfar_row,
  input  logic                  seq_cfar_feed_valid,
  output logic                  seq_cfar_feed_ready,
  input  sfr_line_word_t        seq_cfar_feed,
  input  logic                  seq_cfar_range_valid,
  output logic                  seq_cfar_range_ready,
  input  sfr_sum_word_t         seq_cfar_range,

  output logic                  cfar_push_valid,
  output sfr_detect_ctx_t       cfar_push_ctx,
  output logic                  cfar_push_detect,
  output logic [POWER_W-1:0]    cfar_push_noise
);

  localparam int PROD_W = SUM_W + 16;

  // Row cursor
  logic [9:0]             feed_pos_q;
  logic [DPRIME_W-1:0]    cell_index_q;
  logic [DPRIME_W-1:0]    cut_index_q;
  sfr_detect_row_t        row;
  logic [DPRIME_W-1:0]    index_mask;
  logic [DPRIME_W-1:0]    lane_mask;
  logic [DPRIME_W-1:0]    cur_index;
  logic [DPRIME_W-1:0]    next_index;
  logic                   cut_valid;
  logic                   need_range;
  logic                   advance;
  logic                   feed_end;
  logic                   word_end;
  logic                   cut_word_end;
  logic                   row_first;

  assign row        = seq_cfar_row;
  assign index_mask = DPRIME_W'((1 << row.dprime_log2) - 1);
  assign lane_mask  = (row.dprime_log2 > 4'd3) ? DPRIME_W'(LINE_LANES - 1) : index_mask;
  assign cur_index  = row_first ? row.feed_start : cell_index_q;
  assign next_index = (cur_index + 1'b1) & index_mask;
  assign cut_valid  = (feed_pos_q >= (10'(row.doppler_half) << 1));
  assign need_range = cut_valid && row.plan.enable;
  assign advance    = seq_cfar_row_valid && seq_cfar_feed_valid
                    && (!need_range || seq_cfar_range_valid);
  assign feed_end   = (feed_pos_q == row.feed_cells - 10'd1);
  assign word_end   = feed_end || ((next_index & lane_mask) == '0);
  assign cut_word_end = (cut_index_q == index_mask)
                      || ((((cut_index_q + 1'b1) & index_mask) & lane_mask) == '0);
  assign row_first  = (feed_pos_q == '0);

  assign seq_cfar_feed_ready  = advance && word_end;
  assign seq_cfar_range_ready = advance && need_range && cut_word_end;
  assign seq_cfar_row_ready   = advance && feed_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_pos_q   <= '0;
      cell_index_q <= '0;
      cut_index_q  <= '0;
    end else if (advance) begin
      cell_index_q <= next_index;
      if (feed_end) begin
        feed_pos_q   <= '0;
        cut_index_q  <= '0;
      end else begin
        feed_pos_q <= feed_pos_q + 10'd1;
        if (cut_valid) begin
          cut_index_q <= cut_index_q + 1'b1;
        end
      end
    end
  end

  // Doppler delay line, cleared behind the first cell of each row
  logic [DELAY_LEN-1:0][CELL_W-1:0] delay_q;
  logic [DELAY_LEN-1:0][CELL_W-1:0] delay_next;
  logic [CELL_W-1:0]                feed_cell;
  logic [LANE_W-1:0]                feed_lane;

  assign feed_lane = cur_index[LANE_W-1:0];
  assign feed_cell = seq_cfar_feed[feed_lane];

  always_comb begin
    delay_next[0] = feed_cell;
    for (int i = 1; i < DELAY_LEN; i++) begin
      delay_next[i] = row_first ? '0 : delay_q[i-1];
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      delay_q <= delay_next;
    end
  end

  // Doppler order statistic: the lead side is the head of the delay line, the lag side a copy
  // taken at its inner tap, so both sit at fixed places whatever the guard. Each pair of
  // training places keeps one order bit, set when the newer cell is not above the older, and
  // only the cells entering on each side are compared as the line moves.
  localparam int SIDE = DOPPLER_OS_SIDE;

  logic [SIDE-1:0][POWER_W-1:0] lead_next;
  logic [SIDE-1:0][POWER_W-1:0] lag_q;
  logic [SIDE-1:0][POWER_W-1:0] lag_next;
  logic [SIDE-1:0][SIDE-1:0]    lead_order_q;
  logic [SIDE-1:0][SIDE-1:0]    lead_order_next;
  logic [SIDE-1:0][SIDE-1:0]    lag_order_q;
  logic [SIDE-1:0][SIDE-1:0]    lag_order_next;
  logic [SIDE-1:0][SIDE-1:0]    cross_order_q;
  logic [SIDE-1:0][SIDE-1:0]    cross_order_next;

  always_comb begin
    for (int i = 0; i < SIDE; i++) begin
      lead_next[i] = delay_next[i][POWER_W-1:0];
      lag_next[i]  = (i == 0) ? delay_next[row.tap_lag_in][POWER_W-1:0] : lag_q[i-1];
    end

    // Order within each side, i newer than j
    for (int i = 0; i < SIDE; i++) begin
      for (int j = 0; j < SIDE; j++) begin
        if (j <= i) begin
          lead_order_next[i][j] = 1'b0;
          lag_order_next[i][j]  = 1'b0;
        end else if (i == 0) begin
          lead_order_next[i][j] = (lead_next[0] <= lead_next[j]);
          lag_order_next[i][j]  = (lag_next[0] <= lag_next[j]);
        end else begin
          lead_order_next[i][j] = lead_order_q[i-1][j-1];
          lag_order_next[i][j]  = lag_order_q[i-1][j-1];
        end
      end
    end

    // Order across the sides, lead cell i against lag cell j, lead cells being newer
    for (int i = 0; i < SIDE; i++) begin
      for (int j = 0; j < SIDE; j++) begin
        if (i == 0) begin
          cross_order_next[i][j] = (lead_next[0] <= lag_next[j]);
        end else if (j == 0) begin
          cross_order_next[i][j] = (lead_next[i] <= lag_next[0]);
        end else begin
          cross_order_next[i][j] = cross_order_q[i-1][j-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      lag_q            <= lag_next;
      lead_order_q     <= lead_order_next;
      lag_order_q      <= lag_order_next;
      cross_order_q    <= cross_order_next;
    end
  end

  // Stage 1: taps, cell under test and range sum
  logic                   s1_valid_q;
  logic                   s1_first_q;
  logic                   s1_cut_q;
  sfr_detect_ctx_t        s1_ctx_q;
  logic [POWER_W-1:0]     s1_lead_in_q;
  logic [POWER_W-1:0]     s1_lead_out_q;
  logic [POWER_W-1:0]     s1_lag_in_q;
  logic [POWER_W-1:0]     s1_lag_out_q;
  logic [SUM_W-1:0]       s1_range_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= advance;
    end
  end

  always_ff @(posedge clk) begin
    logic [CELL_W-1:0] cut;
    cut = delay_next[row.doppler_half];
    if (advance) begin
      s1_first_q     <= row_first;
      s1_cut_q       <= cut_valid;
      s1_lead_in_q   <= delay_next[0][POWER_W-1:0];
      s1_lead_out_q  <= delay_next[row.tap_lead][POWER_W-1:0];
      s1_lag_in_q    <= delay_next[row.tap_lag_in][POWER_W-1:0];
      s1_lag_out_q   <= delay_next[row.tap_lag_out][POWER_W-1:0];
      s1_range_sum_q <= row.plan.enable ? seq_cfar_range[cut_index_q[LANE_W-1:0]] : '0;
      s1_ctx_q       <= '{
        tag:                row.tag,
        range_bin:          row.row[RANGE_BIN_W-1:0],
        dprime:             cut_index_q,
        shift:              cut[CELL_W-1:POWER_W],
        power:              cut[POWER_W-1:0],
        dims:               row.dims,
        range_train_log2:   row.range_train_log2,
        doppler_train_log2: row.doppler_train_log2,
        range_alpha:        row.range_alpha,
        doppler_alpha:      row.doppler_alpha,
        range_os:           row.range_os,
        doppler_os:         row.doppler_os,
        doppler_pick:       row.doppler_pick,
        row_end:            cut_valid && (cut_index_q == index_mask),
        frame_end:          cut_valid && (cut_index_q == index_mask) && row.last_row
      };
    end
  end

  // Stage 2: rank of every Doppler training cell, from the order bits and cells of stage 1.
  // The line only moves on the next advance, so delay_q and lag_q still hold this cell's window.
  function automatic logic [5:0] count_ones(input logic [2*SIDE-1:0] bits);
    logic [SIDE-1:0][1:0]   pairs;
    logic [SIDE/2-1:0][2:0] quads;
    logic [SIDE/4-1:0][3:0] octets;
    logic [SIDE/8-1:0][4:0] halves;
    for (int i = 0; i < SIDE; i++) begin
      pairs[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    end
    for (int i = 0; i < SIDE / 2; i++) begin
      quads[i] = 3'(pairs[2*i]) + 3'(pairs[2*i+1]);
    end
    for (int i = 0; i < SIDE / 4; i++) begin
      octets[i] = 4'(quads[2*i]) + 4'(quads[2*i+1]);
    end
    for (int i = 0; i < SIDE / 8; i++) begin
      halves[i] = 5'(octets[2*i]) + 5'(octets[2*i+1]);
    end
    return 6'(halves[0]) + 6'(halves[1]);
  endfunction

  logic [SIDE-1:0]              train_mask;
  logic [SIDE-1:0]              lead_hit;
  logic [SIDE-1:0]              lag_hit;
  logic [POWER_W-1:0]           rank_value;

  assign train_mask = SIDE'((32'd1 << (32'd1 << s1_ctx_q.doppler_train_log2)) - 32'd1);

  always_comb begin
    for (int i = 0; i < SIDE; i++) begin
      logic [2*SIDE-1:0] ahead;
      // Lead cell i: lead cells and lag cells that come ahead of it
      for (int j = 0; j < SIDE; j++) begin
        if (j < i) begin
          ahead[j] = train_mask[j] && lead_order_q[j][i];
        end else if (j > i) begin
          ahead[j] = train_mask[j] && !lead_order_q[i][j];
        end else begin
          ahead[j] = 1'b0;
        end
        ahead[SIDE+j] = train_mask[j] && !cross_order_q[i][j];
      end
      lead_hit[i] = train_mask[i] && (count_ones(ahead) == 6'(s1_ctx_q.doppler_pick));

      // Lag cell i: lead cells and lag cells that come ahead of it
      for (int j = 0; j < SIDE; j++) begin
        ahead[j] = train_mask[j] && cross_order_q[j][i];
        if (j < i) begin
          ahead[SIDE+j] = train_mask[j] && lag_order_q[j][i];
        end else if (j > i) begin
          ahead[SIDE+j] = train_mask[j] && !lag_order_q[i][j];
        end else begin
          ahead[SIDE+j] = 1'b0;
        end
      end
      lag_hit[i] = train_mask[i] && (count_ones(ahead) == 6'(s1_ctx_q.doppler_pick));
    end

    // Exactly one training cell holds the rank
    rank_value = '0;
    for (int i = 0; i < SIDE; i++) begin
      rank_value = rank_value | ({POWER_W{lead_hit[i]}} & delay_q[i][POWER_W-1:0])
                              | ({POWER_W{lag_hit[i]}} & lag_q[i]);
    end
  end

  // Stage 2: window differences
  logic                   s2_valid_q;
  logic                   s2_first_q;
  logic                   s2_cut_q;
  sfr_detect_ctx_t        s2_ctx_q;
  logic [SUM_W-1:0]       s2_lead_delta_q;
  logic [SUM_W-1:0]       s2_lag_delta_q;
  logic [SUM_W-1:0]       s2_range_sum_q;
  logic [POWER_W-1:0]     s2_doppler_rank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid_q) begin
      s2_first_q      <= s1_first_q;
      s2_cut_q        <= s1_cut_q;
      s2_ctx_q        <= s1_ctx_q;
      s2_lead_delta_q <= SUM_W'(s1_lead_in_q) - SUM_W'(s1_lead_out_q);
      s2_lag_delta_q  <= SUM_W'(s1_lag_in_q) - SUM_W'(s1_lag_out_q);
      s2_range_sum_q  <= s1_range_sum_q;
      s2_doppler_rank_q <= rank_value;
    end
  end

  // Stage 3: running Doppler sums, modulo 2^SUM_W so the deltas may go negative
  logic                   s3_valid_q;
  sfr_detect_ctx_t        s3_ctx_q;
  logic [SUM_W-1:0]       s3_lead_sum_q;
  logic [SUM_W-1:0]       s3_lag_sum_q;
  logic [SUM_W-1:0]       s3_range_sum_q;
  logic [POWER_W-1:0]     s3_doppler_rank_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q && s2_cut_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid_q) begin
      s3_lead_sum_q  <= (s2_first_q ? '0 : s3_lead_sum_q) + s2_lead_delta_q;
      s3_lag_sum_q   <= (s2_first_q ? '0 : s3_lag_sum_q) + s2_lag_delta_q;
      s3_ctx_q       <= s2_ctx_q;
      s3_range_sum_q <= s2_range_sum_q;
      s3_doppler_rank_q <= s2_doppler_rank_q;
    end
  end

  // Stage 4: noise statistic per dimension, the sum or the ranked cell
  logic                   s4_valid_q;
  sfr_detect_ctx_t        s4_ctx_q;
  logic [SUM_W-1:0]       s4_range_stat_q;
  logic [SUM_W-1:0]       s4_doppler_stat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid_q) begin
      s4_ctx_q          <= s3_ctx_q;
      s4_range_stat_q   <= s3_range_sum_q;
      s4_doppler_stat_q <= s3_ctx_q.doppler_os ? SUM_W'(s3_doppler_rank_q)
                                               : s3_lead_sum_q + s3_lag_sum_q;
    end
  end

  // Stages 5 and 6: threshold products, two register stages
  logic                   s5_valid_q;
  sfr_detect_ctx_t        s5_ctx_q;
  logic [PROD_W-1:0]      s5_range_prod_q;
  logic [PROD_W-1:0]      s5_doppler_prod_q;
  logic [POWER_W-1:0]     s5_range_noise_q;
  logic [POWER_W-1:0]     s5_doppler_noise_q;
  logic                   s6_valid_q;
  sfr_detect_ctx_t        s6_ctx_q;
  logic [PROD_W-1:0]      s6_range_prod_q;
  logic [PROD_W-1:0]      s6_doppler_prod_q;
  logic [POWER_W-1:0]     s6_range_noise_q;
  logic [POWER_W-1:0]     s6_doppler_noise_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
      s6_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid_q) begin
      s5_ctx_q           <= s4_ctx_q;
      s5_range_prod_q    <= PROD_W'(s4_ctx_q.range_alpha) * PROD_W'(s4_range_stat_q);
      s5_doppler_prod_q  <= PROD_W'(s4_ctx_q.doppler_alpha) * PROD_W'(s4_doppler_stat_q);
      s5_range_noise_q   <= s4_ctx_q.range_os ? POWER_W'(s4_range_stat_q)
                          : POWER_W'(s4_range_stat_q >> (s4_ctx_q.range_train_log2 + 3'd1));
      s5_doppler_noise_q <= s4_ctx_q.doppler_os ? POWER_W'(s4_doppler_stat_q)
                          : POWER_W'(s4_doppler_stat_q >> (s4_ctx_q.doppler_train_log2 + 3'd1));
    end
    if (s5_valid_q) begin
      s6_ctx_q           <= s5_ctx_q;
      s6_range_prod_q    <= s5_range_prod_q;
      s6_doppler_prod_q  <= s5_doppler_prod_q;
      s6_range_noise_q   <= s5_range_noise_q;
      s6_doppler_noise_q <= s5_doppler_noise_q;
    end
  end

  // Stage 7: compare and combine the dimensions
  logic [PROD_W-1:0] range_level;
  logic [PROD_W-1:0] doppler_level;
  logic              range_hit;
  logic              doppler_hit;

  assign range_level   = PROD_W'(s6_ctx_q.power)
                       << (s6_ctx_q.range_os ? 4'd8 : 4'd9 + 4'(s6_ctx_q.range_train_log2));
  assign doppler_level = PROD_W'(s6_ctx_q.power)
                       << (s6_ctx_q.doppler_os ? 4'd8 : 4'd9 + 4'(s6_ctx_q.doppler_train_log2));
  assign range_hit     = (range_level > s6_range_prod_q);
  assign doppler_hit   = (doppler_level > s6_doppler_prod_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfar_push_valid <= 1'b0;
    end else begin
      cfar_push_valid <= s6_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (s6_valid_q) begin
      cfar_push_ctx <= s6_ctx_q;
      case (s6_ctx_q.dims)
        CFAR_RANGE: begin
          cfar_push_detect <= range_hit;
          cfar_push_noise  <= s6_range_noise_q;
        end
        CFAR_DOPPLER: begin
          cfar_push_detect <= doppler_hit;
          cfar_push_noise  <= s6_doppler_noise_q;
        end
        default: begin
          cfar_push_detect <= range_hit && doppler_hit;
          cfar_push_noise  <= (s6_range_noise_q > s6_doppler_noise_q) ? s6_range_noise_q
                                                                      : s6_doppler_noise_q;
        end
      endcase
    end
  end

  // Row fields used only by the sequencer
  logic unused_ok;
  assign unused_ok = ^row;

endmodule
