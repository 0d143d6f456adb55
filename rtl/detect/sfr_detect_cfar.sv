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

  // The delay line, the Doppler rank selection and the decision stages are instances of their
  // own, so that place and route can cut the datapath along them.
  logic                                     delay_order_advance;
  logic                                     delay_order_first;
  logic [POWER_W-1:0]                       delay_order_lead_in;
  logic [POWER_W-1:0]                       delay_order_lag_in;
  logic [DOPPLER_OS_SIDE-1:0][POWER_W-1:0]  delay_order_lead;
  logic                                     delay_order_valid;
  logic [2:0]                               delay_order_train_log2;
  logic [DOPPLER_PICK_W-1:0]                delay_order_pick;
  logic                                     delay_decide_valid;
  logic                                     delay_decide_first;
  logic                                     delay_decide_cut;
  sfr_detect_ctx_t                          delay_decide_ctx;
  logic [POWER_W-1:0]                       delay_decide_lead_in;
  logic [POWER_W-1:0]                       delay_decide_lead_out;
  logic [POWER_W-1:0]                       delay_decide_lag_in;
  logic [POWER_W-1:0]                       delay_decide_lag_out;
  logic [SUM_W-1:0]                         delay_decide_range_sum;
  logic [POWER_W-1:0]                       order_decide_rank;

  sfr_detect_cfar_delay u_delay (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .seq_cfar_row_valid     (seq_cfar_row_valid),
    .seq_cfar_row_ready     (seq_cfar_row_ready),
    .seq_cfar_row           (seq_cfar_row),
    .seq_cfar_feed_valid    (seq_cfar_feed_valid),
    .seq_cfar_feed_ready    (seq_cfar_feed_ready),
    .seq_cfar_feed          (seq_cfar_feed),
    .seq_cfar_range_valid   (seq_cfar_range_valid),
    .seq_cfar_range_ready   (seq_cfar_range_ready),
    .seq_cfar_range         (seq_cfar_range),
    .delay_order_advance    (delay_order_advance),
    .delay_order_first      (delay_order_first),
    .delay_order_lead_in    (delay_order_lead_in),
    .delay_order_lag_in     (delay_order_lag_in),
    .delay_order_lead       (delay_order_lead),
    .delay_order_valid      (delay_order_valid),
    .delay_order_train_log2 (delay_order_train_log2),
    .delay_order_pick       (delay_order_pick),
    .delay_decide_valid     (delay_decide_valid),
    .delay_decide_first     (delay_decide_first),
    .delay_decide_cut       (delay_decide_cut),
    .delay_decide_ctx       (delay_decide_ctx),
    .delay_decide_lead_in   (delay_decide_lead_in),
    .delay_decide_lead_out  (delay_decide_lead_out),
    .delay_decide_lag_in    (delay_decide_lag_in),
    .delay_decide_lag_out   (delay_decide_lag_out),
    .delay_decide_range_sum (delay_decide_range_sum)
  );

  sfr_detect_cfar_order u_order (
    .clk                    (clk),
    .delay_order_advance    (delay_order_advance),
    .delay_order_first      (delay_order_first),
    .delay_order_lead_in    (delay_order_lead_in),
    .delay_order_lag_in     (delay_order_lag_in),
    .delay_order_lead       (delay_order_lead),
    .delay_order_valid      (delay_order_valid),
    .delay_order_train_log2 (delay_order_train_log2),
    .delay_order_pick       (delay_order_pick),
    .order_decide_rank      (order_decide_rank)
  );

  sfr_detect_cfar_decide u_decide (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .delay_decide_valid     (delay_decide_valid),
    .delay_decide_first     (delay_decide_first),
    .delay_decide_cut       (delay_decide_cut),
    .delay_decide_ctx       (delay_decide_ctx),
    .delay_decide_lead_in   (delay_decide_lead_in),
    .delay_decide_lead_out  (delay_decide_lead_out),
    .delay_decide_lag_in    (delay_decide_lag_in),
    .delay_decide_lag_out   (delay_decide_lag_out),
    .delay_decide_range_sum (delay_decide_range_sum),
    .order_decide_rank      (order_decide_rank),
    .cfar_push_valid        (cfar_push_valid),
    .cfar_push_ctx          (cfar_push_ctx),
    .cfar_push_detect       (cfar_push_detect),
    .cfar_push_noise        (cfar_push_noise)
  );

endmodule
