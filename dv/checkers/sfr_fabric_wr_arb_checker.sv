// Write arbiter checker

module sfr_fabric_wr_arb_checker
  import sfr_pkg::*;
#(
  parameter int CREDIT_W = 7
) (
  input logic                clk,
  input logic                rst_n,
  input logic                cube_request,
  input logic                cube_data_queued,
  input logic                cube_waiting,
  input logic                grant_cube,
  input logic                grant_other,
  input logic [1:0]          arb_grant_client,
  input logic [CREDIT_W-1:0] cube_beats,
  input logic [CREDIT_W-1:0] other_cost,
  input logic [CREDIT_W-1:0] credit_q
);

  localparam int SUM_W = 32;

  logic [SUM_W-1:0] cube_sum_q;
  logic [SUM_W-1:0] other_sum_q;

  // Sum the beats granted since the cube writer started waiting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cube_sum_q  <= '0;
      other_sum_q <= '0;
    end else if (!cube_waiting) begin
      cube_sum_q  <= '0;
      other_sum_q <= '0;
    end else begin
      cube_sum_q  <= cube_sum_q + (grant_cube ? SUM_W'(cube_beats) : '0);
      other_sum_q <= other_sum_q + (grant_other ? SUM_W'(other_cost) : '0);
    end
  end

  // Waiting covers a request and granted data still queued
  a_waiting : assert property (@(posedge clk) disable iff (!rst_n)
    cube_waiting == (cube_request || cube_data_queued));

  // Another client is granted during a wait only on earned credit
  a_other_paid : assert property (@(posedge clk) disable iff (!rst_n)
    grant_other && cube_waiting |-> credit_q >= other_cost);

  // Credit lasts the whole wait, granted data included
  a_credit_kept : assert property (@(posedge clk) disable iff (!rst_n)
    cube_waiting && !grant_cube && !grant_other |=> $stable(credit_q));

  a_credit_cleared : assert property (@(posedge clk) disable iff (!rst_n)
    !cube_waiting |=> (credit_q == '0));

  // Four credits per beat plus four per burst keep the others within a fifth of a wait's beats
  a_share : assert property (@(posedge clk) disable iff (!rst_n)
    other_sum_q <= cube_sum_q);

  a_other_spends : assert property (@(posedge clk) disable iff (!rst_n)
    grant_other && cube_waiting |=> credit_q <= $past(credit_q) - $past(other_cost));

  // Every cube writer burst is within its head's write credit, so none takes the others' turn
  a_cube_own_share : assert property (@(posedge clk) disable iff (!rst_n)
    grant_other |-> (arb_grant_client != 2'(CLIENT_CUBE)));

  c_other_behind_data : cover property (@(posedge clk) disable iff (!rst_n)
    grant_other && cube_data_queued && !cube_request);

endmodule

bind sfr_fabric_wr_arb sfr_fabric_wr_arb_checker #(
  .CREDIT_W (CREDIT_W)
) u_sfr_fabric_wr_arb_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .cube_request     (cube_request),
  .cube_data_queued (cube_data_queued),
  .cube_waiting     (cube_waiting),
  .grant_cube       (grant_cube),
  .grant_other      (grant_other),
  .arb_grant_client (arb_grant_client),
  .cube_beats       (cube_beats),
  .other_cost       (other_cost),
  .credit_q         (credit_q)
);
