// Detection CFAR decision

module sfr_detect_cfar_decide
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  input  logic                  delay_decide_valid,
  input  logic                  delay_decide_first,
  input  logic                  delay_decide_cut,
  input  sfr_detect_ctx_t       delay_decide_ctx,
  input  logic [POWER_W-1:0]    delay_decide_lead_in,
  input  logic [POWER_W-1:0]    delay_decide_lead_out,
  input  logic [POWER_W-1:0]    delay_decide_lag_in,
  input  logic [POWER_W-1:0]    delay_decide_lag_out,
  input  logic [SUM_W-1:0]      delay_decide_range_sum,
  input  logic [POWER_W-1:0]    order_decide_rank,

  output logic                  cfar_push_valid,
  output sfr_detect_ctx_t       cfar_push_ctx,
  output logic                  cfar_push_detect,
  output logic [POWER_W-1:0]    cfar_push_noise
);

  localparam int PROD_W = SUM_W + 16;

  // Stage 2: window differences
  logic                   s2_valid_q;
  logic                   s2_first_q;
  logic                   s2_cut_q;
  sfr_detect_ctx_t        s2_ctx_q;
  logic [SUM_W-1:0]       s2_lead_delta_q;
  logic [SUM_W-1:0]       s2_lag_delta_q;
  logic [SUM_W-1:0]       s2_range_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= delay_decide_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (delay_decide_valid) begin
      s2_first_q      <= delay_decide_first;
      s2_cut_q        <= delay_decide_cut;
      s2_ctx_q        <= delay_decide_ctx;
      s2_lead_delta_q <= SUM_W'(delay_decide_lead_in) - SUM_W'(delay_decide_lead_out);
      s2_lag_delta_q  <= SUM_W'(delay_decide_lag_in) - SUM_W'(delay_decide_lag_out);
      s2_range_sum_q  <= delay_decide_range_sum;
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
      s3_doppler_rank_q <= order_decide_rank;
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

endmodule
