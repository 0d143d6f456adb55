// Detection CFAR delay line

module sfr_detect_cfar_delay
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
(
  input  logic                                      clk,
  input  logic                                      rst_n,

  input  logic                                      seq_cfar_row_valid,
  output logic                                      seq_cfar_row_ready,
  input  sfr_detect_row_t                           seq_cfar_row,
  input  logic                                      seq_cfar_feed_valid,
  output logic                                      seq_cfar_feed_ready,
  input  sfr_line_word_t                            seq_cfar_feed,
  input  logic                                      seq_cfar_range_valid,
  output logic                                      seq_cfar_range_ready,
  input  sfr_sum_word_t                             seq_cfar_range,

  output logic                                      delay_order_advance,
  output logic                                      delay_order_first,
  output logic [POWER_W-1:0]                        delay_order_lead_in,
  output logic [POWER_W-1:0]                        delay_order_lag_in,
  output logic [DOPPLER_OS_SIDE-1:0][POWER_W-1:0]   delay_order_lead,
  output logic                                      delay_order_valid,
  output logic [2:0]                                delay_order_train_log2,
  output logic [DOPPLER_PICK_W-1:0]                 delay_order_pick,

  output logic                                      delay_decide_valid,
  output logic                                      delay_decide_first,
  output logic                                      delay_decide_cut,
  output sfr_detect_ctx_t                           delay_decide_ctx,
  output logic [POWER_W-1:0]                        delay_decide_lead_in,
  output logic [POWER_W-1:0]                        delay_decide_lead_out,
  output logic [POWER_W-1:0]                        delay_decide_lag_in,
  output logic [POWER_W-1:0]                        delay_decide_lag_out,
  output logic [SUM_W-1:0]                          delay_decide_range_sum
);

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

  // Cells entering each side of the Doppler order statistic and the lead side's places
  assign delay_order_advance = advance;
  assign delay_order_first   = row_first;
  assign delay_order_lead_in = delay_next[0][POWER_W-1:0];
  assign delay_order_lag_in  = delay_next[row.tap_lag_in][POWER_W-1:0];

  always_comb begin
    for (int i = 0; i < DOPPLER_OS_SIDE; i++) begin
      delay_order_lead[i] = delay_q[i][POWER_W-1:0];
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

  // Stage 1 to the rank selection and the decision
  assign delay_order_valid      = s1_valid_q;
  assign delay_order_train_log2 = s1_ctx_q.doppler_train_log2;
  assign delay_order_pick       = s1_ctx_q.doppler_pick;

  assign delay_decide_valid     = s1_valid_q;
  assign delay_decide_first     = s1_first_q;
  assign delay_decide_cut       = s1_cut_q;
  assign delay_decide_ctx       = s1_ctx_q;
  assign delay_decide_lead_in   = s1_lead_in_q;
  assign delay_decide_lead_out  = s1_lead_out_q;
  assign delay_decide_lag_in    = s1_lag_in_q;
  assign delay_decide_lag_out   = s1_lag_out_q;
  assign delay_decide_range_sum = s1_range_sum_q;

  // Row fields used only by the sequencer
  logic unused_ok;
  assign unused_ok = ^row;

endmodule
