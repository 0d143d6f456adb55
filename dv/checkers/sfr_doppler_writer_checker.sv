// Doppler write-back response checker

module sfr_doppler_writer_checker
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  input logic [CTX_W-1:0]                      ctx_q,
  input logic [CTX_NUM-1:0][7:0]               outstanding_q,
  input sfr_dop_tile_t [CTX_NUM-1:0]           ctx_tile,
  input logic                                  fabric_doppler_bresp_valid
);

  // Find two finished contexts of one head that wait for responses at once
  logic two_finished_waiting;

  always_comb begin
    two_finished_waiting = 1'b0;
    for (int first = 0; first < CTX_NUM; first++) begin
      for (int second = 0; second < CTX_NUM; second++) begin
        if (first != second && CTX_W'(first) != ctx_q && CTX_W'(second) != ctx_q
            && outstanding_q[first] != '0 && outstanding_q[second] != '0
            && ctx_tile[first].tag.head == ctx_tile[second].tag.head) begin
          two_finished_waiting = 1'b1;
        end
      end
    end
  end

  c_two_contexts_waiting : cover property (@(posedge clk) disable iff (!rst_n)
    two_finished_waiting && fabric_doppler_bresp_valid);

endmodule

bind sfr_doppler_writer sfr_doppler_writer_checker u_sfr_doppler_writer_checker (
  .clk                        (clk),
  .rst_n                      (rst_n),
  .ctx_q                      (ctx_q),
  .outstanding_q              (outstanding_q),
  .ctx_tile                   (ctx_tile),
  .fabric_doppler_bresp_valid (fabric_doppler_bresp_valid)
);
