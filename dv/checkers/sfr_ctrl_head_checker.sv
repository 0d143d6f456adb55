// Control head checker

module sfr_ctrl_head_checker
  import sfr_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input sfr_head_state_e        state,
  input logic                   commit,
  input logic [2:0]             commit_age,
  input logic                   pending_ok,
  input logic                   frame_start,
  input logic                   frame_accept,
  input logic                   frame_taken,
  input logic                   enable_take,
  input logic                   config_error,
  input sfr_cfg_t               active,
  input logic                   active_valid,
  input logic                   status_config_error,
  input logic [31:0]            config_errors,
  input logic                   sup_start,
  input logic                   sup_window_ok,
  input logic                   enable_refused
);

  logic stopped;
  logic commit_failing;

  assign stopped        = (state == HEAD_IDLE) || (state == HEAD_HALTED);
  assign commit_failing = commit && (commit_age == 3'd4) && !pending_ok;

  // Frame starts reach the head only in RUN
  a_accept_in_run : assert property (@(posedge clk) disable iff (!rst_n)
    frame_start && frame_accept |-> state == HEAD_RUN);

  a_one_decision : assert property (@(posedge clk) disable iff (!rst_n)
    !(frame_taken && config_error));

  // A stopped head refuses a failing commit once its check completes
  a_stopped_refuses : assert property (@(posedge clk) disable iff (!rst_n)
    stopped && commit_failing |-> config_error);

  a_refusal_reported : assert property (@(posedge clk) disable iff (!rst_n)
    config_error |=> !commit && status_config_error
                     && (config_errors == $past(config_errors) + 32'd1));

  a_refusal_keeps_active : assert property (@(posedge clk) disable iff (!rst_n)
    config_error |=> $stable(active) && $stable(active_valid));

  // A commit still in its check, or one that passed, waits for a frame start or for the enable of
  // a head without an active set
  a_stopped_keeps_commit : assert property (@(posedge clk) disable iff (!rst_n)
    stopped && commit && !commit_failing && !enable_take |=> commit);

  a_refusal_cause : assert property (@(posedge clk) disable iff (!rst_n)
    config_error |-> (frame_start && frame_accept && state == HEAD_RUN)
                  || (stopped && commit_failing));

  a_commit_clears_on_decision : assert property (@(posedge clk) disable iff (!rst_n)
    commit ##1 !commit |-> $past(frame_taken || enable_take || config_error));

  // An enable never counts a commit that is refused in the same cycle
  a_enable_meets_refusal : assert property (@(posedge clk) disable iff (!rst_n)
    sup_start && (state == HEAD_IDLE) && commit_failing
    |-> enable_refused == !(sup_window_ok && active_valid));

  a_enable_refused_idle : assert property (@(posedge clk) disable iff (!rst_n)
    sup_start && enable_refused |=> state == HEAD_IDLE);

  a_enable_runs : assert property (@(posedge clk) disable iff (!rst_n)
    sup_start && (state == HEAD_IDLE) && !enable_refused |=> state == HEAD_RUN);

  // A head in RUN always has an active set: one without takes its pending set at the enable
  a_run_has_set : assert property (@(posedge clk) disable iff (!rst_n)
    (state == HEAD_RUN) |-> active_valid);

  a_enable_takes_set : assert property (@(posedge clk) disable iff (!rst_n)
    sup_start && (state == HEAD_IDLE) && !active_valid && !enable_refused
    |-> enable_take ##1 (active_valid && !commit));

  // Refusals of each kind
  c_refused_idle : cover property (@(posedge clk) disable iff (!rst_n)
    (state == HEAD_IDLE) && config_error);

  c_refused_halted : cover property (@(posedge clk) disable iff (!rst_n)
    (state == HEAD_HALTED) && config_error);

  c_refused_after_drain : cover property (@(posedge clk) disable iff (!rst_n)
    (state == HEAD_DRAINING) ##1 (stopped && config_error));

  c_refused_at_frame_start : cover property (@(posedge clk) disable iff (!rst_n)
    (state == HEAD_RUN) && config_error);

  c_enable_takes_set : cover property (@(posedge clk) disable iff (!rst_n)
    enable_take);

  c_enable_meets_refusal : cover property (@(posedge clk) disable iff (!rst_n)
    sup_start && (state == HEAD_IDLE) && config_error);

endmodule

bind sfr_ctrl_head sfr_ctrl_head_checker u_sfr_ctrl_head_checker (
  .clk                 (clk),
  .rst_n               (rst_n),
  .state               (state_q),
  .commit              (commit_q),
  .commit_age          (commit_age_q),
  .pending_ok          (pending_ok),
  .frame_start         (ingest_frame_start),
  .frame_accept        (ingest_frame_accept),
  .frame_taken         (frame_taken),
  .enable_take         (enable_take),
  .config_error        (config_error),
  .active              (active_q),
  .active_valid        (active_valid_q),
  .status_config_error (status_q[2]),
  .config_errors       (counter_q[6]),
  .sup_start           (sup_start),
  .sup_window_ok       (sup_window_ok),
  .enable_refused      (head_enable_refused)
);
