// Doppler tile hold times

module sfr_doppler_hold
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic         [CTX_NUM-1:0]           ctx_alloc,
  input  logic         [CTX_NUM-1:0]           ctx_valid,
  input  logic         [CTX_NUM-1:0]           ctx_feed_done,
  input  logic         [CTX_NUM-1:0]           ctx_vc_done,
  input  sfr_tag_t     [CTX_NUM-1:0]           ctx_tag,
  input  logic                                 feed_buf_valid,
  input  logic                                 feed_done_valid,
  input  logic         [CTX_W-1:0]             feed_done_ctx,
  input  logic                                 extract_step,
  input  logic                                 bin_release_valid,
  input  sfr_dop_bin_t [BIN_TABLE_DEPTH-1:0]   bin_table,
  output logic                                 doppler_sched_hold_valid,
  output sfr_doppler_hold_t                    doppler_sched_hold
);

  logic [CTX_W-1:0]                  feed_ptr_q;
  logic [BIN_SEQ_W-1:0]              extract_seq_q;
  logic [CTX_W-1:0]                  extract_ctx;
  logic [CTX_W-1:0]                  report_ptr_q;
  logic [CTX_NUM-1:0]                unreported_q;
  logic [CTX_NUM-1:0][HOLD_W-1:0]    feed_count_q;
  logic [CTX_NUM-1:0][HOLD_W-1:0]    extract_count_q;
  logic                              report;
  logic [HOLD_W-1:0]                 report_cycles;

  // Tile being fed and bin being extracted, both in context ring order
  assign extract_ctx = bin_table[extract_seq_q].ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_ptr_q    <= '0;
      extract_seq_q <= '0;
    end else begin
      if (feed_done_valid) begin
        feed_ptr_q <= feed_done_ctx + 1'b1;
      end
      if (bin_release_valid) begin
        extract_seq_q <= extract_seq_q + 1'b1;
      end
    end
  end

  // Count the work cycles of each stage per tile, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_count_q    <= '0;
      extract_count_q <= '0;
    end else begin
      for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
        if (ctx_alloc[ctx]) begin
          feed_count_q[ctx]    <= '0;
          extract_count_q[ctx] <= '0;
        end else begin
          if (feed_buf_valid && (feed_ptr_q == CTX_W'(ctx)) && (feed_count_q[ctx] != '1)) begin
            feed_count_q[ctx] <= feed_count_q[ctx] + 1'b1;
          end
          if (extract_step && (extract_ctx == CTX_W'(ctx)) && (extract_count_q[ctx] != '1)) begin
            extract_count_q[ctx] <= extract_count_q[ctx] + 1'b1;
          end
        end
      end
    end
  end

  // Report the oldest tile once both stages are done with it. A skipped tile without writes
  // can retire before an older tile has reported, and is then reported from its kept counts.
  assign report        = unreported_q[report_ptr_q]
                      && (!ctx_valid[report_ptr_q]
                          || (ctx_feed_done[report_ptr_q] && ctx_vc_done[report_ptr_q]));
  assign report_cycles = (extract_count_q[report_ptr_q] > feed_count_q[report_ptr_q])
                       ? extract_count_q[report_ptr_q] : feed_count_q[report_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_ptr_q             <= '0;
      unreported_q             <= '0;
      doppler_sched_hold_valid <= 1'b0;
    end else begin
      doppler_sched_hold_valid <= report;
      if (report) begin
        report_ptr_q <= report_ptr_q + 1'b1;
      end
      for (int ctx = 0; ctx < CTX_NUM; ctx++) begin
        if (ctx_alloc[ctx]) begin
          unreported_q[ctx] <= 1'b1;
        end else if (report && (report_ptr_q == CTX_W'(ctx))) begin
          unreported_q[ctx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (report) begin
      doppler_sched_hold.tag    <= ctx_tag[report_ptr_q];
      doppler_sched_hold.cycles <= report_cycles;
    end
  end

endmodule
