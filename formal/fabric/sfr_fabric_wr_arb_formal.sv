// Write share proof harness for the write arbiter

module sfr_fabric_wr_arb_formal
  import sfr_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,
  input  logic [NUM_CLIENTS-1:0]      port_arb_valid,
  input  logic [NUM_CLIENTS-1:0]      port_arb_pass,
  input  logic [NUM_CLIENTS-1:0][3:0] port_arb_len,
  input  logic                        cube_data_queued,
  input  logic                        issue_ok,
  input  logic                        others_ok,
  input  logic                        local_ok
);

  localparam int BALANCE_W   = 12;
  localparam int CREDIT_W    = 7;
  localparam int CREDIT_MAX  = 68;

  logic       arb_grant_valid;
  logic [1:0] arb_grant_client;
  logic       arb_grant_pass;

  sfr_fabric_wr_arb u_arb (
    .clk              (clk),
    .rst_n            (rst_n),
    .port_arb_valid   (port_arb_valid),
    .port_arb_pass    (port_arb_pass),
    .port_arb_len     (port_arb_len),
    .cube_data_queued (cube_data_queued),
    .issue_ok         (issue_ok),
    .others_ok        (others_ok),
    .local_ok         (local_ok),
    .arb_grant_valid  (arb_grant_valid),
    .arb_grant_client (arb_grant_client),
    .arb_grant_pass   (arb_grant_pass)
  );

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  a_reset_first: assume property (@(posedge clk) started_q || !rst_n);

  // Beats granted to the cube writer minus the others' charges since its wait began,
  // saturating high. Saturation only lowers the balance, so the proof stays sound.
  logic [BALANCE_W-1:0] balance_q;
  logic [BALANCE_W:0]   balance_up;

  assign balance_up = {1'b0, balance_q} + (BALANCE_W + 1)'(u_arb.cube_beats);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      balance_q <= '0;
    end else if (!u_arb.cube_waiting) begin
      balance_q <= '0;
    end else if (u_arb.grant_cube) begin
      balance_q <= balance_up[BALANCE_W] ? '1 : balance_up[BALANCE_W-1:0];
    end else if (u_arb.grant_other) begin
      balance_q <= balance_q - BALANCE_W'(u_arb.other_cost);
    end
  end

  // The credit never exceeds what the cube writer earned in the current wait
  a_credit_earned: assert property (@(posedge clk)
    !started_q || !rst_n || (BALANCE_W'(u_arb.credit_q) <= balance_q));

  a_credit_limit: assert property (@(posedge clk)
    !started_q || !rst_n || (u_arb.credit_q <= CREDIT_W'(CREDIT_MAX)));

  // Share: during a wait, another client's charge is always covered by the cube writer's beats
  a_other_paid: assert property (@(posedge clk)
    !started_q || !rst_n || !u_arb.grant_other || !u_arb.cube_waiting
    || (balance_q >= BALANCE_W'(u_arb.other_cost)));

  // The cube writer never takes a turn or a slot of the other clients
  a_cube_own_share: assert property (@(posedge clk)
    !started_q || !rst_n || !u_arb.grant_other || (arb_grant_client != 2'(CLIENT_CUBE)));

  // The cube writer is never held back while it may issue and no refused request goes first
  a_cube_progress: assert property (@(posedge clk)
    !started_q || !rst_n || !u_arb.cube_eligible || arb_grant_valid);

  logic unused_ok;
  assign unused_ok = arb_grant_pass;

endmodule
