// Firewall proof harness for one fabric request port

module sfr_fabric_port_formal
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = 2
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0]  window_base,
  input  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0]  window_size,
  input  logic                                  client_port_req_valid,
  input  logic                                  client_port_req_write,
  input  sfr_mem_req_t                          client_port_req,
  input  logic                                  arb_port_pop
);

  logic                               client_port_req_ready;
  logic                               port_arb_valid_s3;
  logic                               port_arb_write_s3;
  logic                               port_arb_pass_s3;
  sfr_mem_req_t                       port_arb_req_s3;
  logic                               port_arb_firewall_s3;
  logic [NUM_HEADS-1:0][AXI_ADDR_W:0] window_end;

  // The fabric registers the window ends, here they are given at once
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      window_end[head] = {1'b0, window_base[head]} + {1'b0, window_size[head]};
    end
  end

  sfr_fabric_port #(
    .NUM_HEADS (NUM_HEADS)
  ) u_port (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .port_active           (1'b1),
    .window_base           (window_base),
    .window_end            (window_end),
    .client_port_req_valid (client_port_req_valid),
    .client_port_req_ready (client_port_req_ready),
    .client_port_req_write (client_port_req_write),
    .client_port_req       (client_port_req),
    .port_arb_valid_s3     (port_arb_valid_s3),
    .port_arb_write_s3     (port_arb_write_s3),
    .port_arb_pass_s3      (port_arb_pass_s3),
    .port_arb_req_s3       (port_arb_req_s3),
    .port_arb_firewall_s3  (port_arb_firewall_s3),
    .arb_port_pop          (arb_port_pop)
  );

  // Start in reset, hold the windows, then let every other input run free
  logic started_q = 1'b0;
  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0] base_q;
  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0] size_q;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    base_q    <= window_base;
    size_q    <= window_size;
  end

  a_reset_first: assume property (@(posedge clk) started_q || !rst_n);
  a_windows_held: assume property (@(posedge clk)
    !started_q || ((window_base == base_q) && (window_size == size_q)));

  // Whole burst inside the window of its head
  function automatic logic inside_window(input sfr_mem_req_t req);
    logic [HEAD_W-1:0]   head;
    logic [AXI_ADDR_W:0] burst_end;
    head      = req.tag.head;
    burst_end = {1'b0, req.addr} + (((AXI_ADDR_W + 1)'(req.len) + 1'b1) << $clog2(BEAT_BYTES));
    return (32'(head) < NUM_HEADS) && (req.addr >= window_base[head])
        && (burst_end <= window_end[head]);
  endfunction

  // Stage two holds the bounds of its request, so that the check is inductive
  logic [AXI_ADDR_W:0] end_s2;
  assign end_s2 = {1'b0, u_port.req_s2_q.addr}
                + (((AXI_ADDR_W + 1)'(u_port.req_s2_q.len) + 1'b1) << $clog2(BEAT_BYTES));

  a_stage2_bounds: assert property (@(posedge clk)
    !started_q || !rst_n || !u_port.valid_s2_q
    || ((u_port.end_s2_q == end_s2)
        && (u_port.low_ok_s2_q == ((32'(u_port.req_s2_q.tag.head) < NUM_HEADS)
                                   && (u_port.req_s2_q.addr
                                       >= window_base[u_port.req_s2_q.tag.head[HEAD_W-2:0]])))));

  // Firewall: a request the port lets pass lies inside its head's window
  a_pass_inside_window: assert property (@(posedge clk)
    !started_q || !rst_n || !port_arb_valid_s3 || !port_arb_pass_s3
    || inside_window(port_arb_req_s3));

  logic unused_ok;
  assign unused_ok = ^{client_port_req_ready, port_arb_write_s3, port_arb_firewall_s3};

endmodule
