// Fabric request port assertions

module sfr_fabric_port_checker
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input logic                                  clk,
  input logic                                  rst_n,
  input logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0]  window_base,
  input logic [NUM_HEADS-1:0][AXI_ADDR_W:0]    window_end,
  input logic                                  port_arb_valid_s3,
  input logic                                  port_arb_pass_s3,
  input sfr_mem_req_t                          port_arb_req_s3
);

  // Whole burst inside the window of its head
  function automatic logic inside_window(input sfr_mem_req_t req);
    logic [AXI_ADDR_W:0] burst_end;
    burst_end = {1'b0, req.addr} + (((AXI_ADDR_W + 1)'(req.len) + 1'b1) << $clog2(BEAT_BYTES));
    if (32'(req.tag.head) >= NUM_HEADS) return 1'b0;
    return (req.addr >= window_base[req.tag.head]) && (burst_end <= window_end[req.tag.head]);
  endfunction

  // A request the port lets pass lies inside its head's window, as the formal proof states it
  a_pass_inside_window: assert property (@(posedge clk) disable iff (!rst_n)
    port_arb_valid_s3 && port_arb_pass_s3 |-> inside_window(port_arb_req_s3));

endmodule

bind sfr_fabric_port sfr_fabric_port_checker #(
  .NUM_HEADS (NUM_HEADS)
) u_sfr_fabric_port_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .window_base       (window_base),
  .window_end        (window_end),
  .port_arb_valid_s3 (port_arb_valid_s3),
  .port_arb_pass_s3  (port_arb_pass_s3),
  .port_arb_req_s3   (port_arb_req_s3)
);
