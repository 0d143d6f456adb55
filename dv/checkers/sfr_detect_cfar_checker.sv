// Detection CFAR datapath assertions

module sfr_detect_cfar_checker
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
(
  input logic                        clk,
  input logic                        rst_n,
  input logic                        s1_valid_q,
  input logic                        s1_cut_q,
  input sfr_detect_ctx_t             s1_ctx_q,
  input logic [DOPPLER_OS_SIDE-1:0]  lead_hit,
  input logic [DOPPLER_OS_SIDE-1:0]  lag_hit,
  input logic                        seq_cfar_row_valid,
  input sfr_detect_row_t             seq_cfar_row,
  input logic                        cfar_push_valid,
  input sfr_detect_ctx_t             cfar_push_ctx,
  input logic                        cfar_push_detect
);

  default clocking cb @(posedge clk);
  endclocking

  // Assertions sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // Exactly one Doppler training cell holds the rank of an order-statistic cell
  a_doppler_rank_one: assert property (
    s1_valid_q && s1_cut_q && s1_ctx_q.doppler_os |-> $onehot({lead_hit, lag_hit}));

  // The rank lies inside the Doppler training window, which fits the lag copy
  a_doppler_rank_range: assert property (
    seq_cfar_row_valid && seq_cfar_row.doppler_os |->
        (32'(seq_cfar_row.doppler_pick) < (2 << seq_cfar_row.doppler_train_log2))
        && (seq_cfar_row.doppler_train_log2 <= 3'd4));

  // Detections at the range edge and where the Doppler window wraps
  c_detect_range_bin0 : cover property (
    cfar_push_valid && cfar_push_detect && (cfar_push_ctx.range_bin == '0));

  c_detect_doppler_bin0 : cover property (
    cfar_push_valid && cfar_push_detect && (cfar_push_ctx.dprime == '0));

  logic unused_ok;
  assign unused_ok = ^{s1_ctx_q, seq_cfar_row, cfar_push_ctx};

endmodule

bind sfr_detect_cfar sfr_detect_cfar_checker u_sfr_detect_cfar_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .s1_valid_q         (u_delay.s1_valid_q),
  .s1_cut_q           (u_delay.s1_cut_q),
  .s1_ctx_q           (u_delay.s1_ctx_q),
  .lead_hit           (u_order.lead_hit),
  .lag_hit            (u_order.lag_hit),
  .seq_cfar_row_valid (seq_cfar_row_valid),
  .seq_cfar_row       (seq_cfar_row),
  .cfar_push_valid    (cfar_push_valid),
  .cfar_push_ctx      (cfar_push_ctx),
  .cfar_push_detect   (cfar_push_detect)
);
