// Head window bound checker on the AXI master port

module sfr_top_window_checker
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input logic                  clk,
  input logic                  rst_n,
  input sfr_sup_cfg_t          ctrl_sup,
  input logic [AXI_ID_W-1:0]   m_axi_awid,
  input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
  input logic [AXI_LEN_W-1:0]  m_axi_awlen,
  input logic                  m_axi_awvalid,
  input logic                  m_axi_awready,
  input logic [AXI_ID_W-1:0]   m_axi_arid,
  input logic [AXI_ADDR_W-1:0] m_axi_araddr,
  input logic [AXI_LEN_W-1:0]  m_axi_arlen,
  input logic                  m_axi_arvalid,
  input logic                  m_axi_arready
);

  // First and last byte of the burst inside the window of the head in its ID
  function automatic logic inside_window(input logic [AXI_ID_W-1:0] id,
                                         input logic [AXI_ADDR_W-1:0] addr,
                                         input logic [AXI_LEN_W-1:0] len);
    logic [HEAD_W-1:0]   head;
    logic [AXI_ADDR_W:0] first_byte;
    logic [AXI_ADDR_W:0] last_byte;
    logic [AXI_ADDR_W:0] window_end;
    head       = id[HEAD_W-1:0];
    first_byte = {1'b0, addr};
    last_byte  = first_byte + (((AXI_ADDR_W + 1)'(len) + 1'b1) << $clog2(BEAT_BYTES)) - 1'b1;
    if (32'(head) >= NUM_HEADS) return 1'b0;
    window_end = {1'b0, ctrl_sup.window_base[head]} + {1'b0, ctrl_sup.window_size[head]};
    return (first_byte >= {1'b0, ctrl_sup.window_base[head]}) && (last_byte < window_end);
  endfunction

  // Every cycle a burst is offered is a cycle of its issue
  a_aw_inside_window: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> inside_window(m_axi_awid, m_axi_awaddr, m_axi_awlen))
    else $error("write id %0d at %h, %0d beats, leaves its head's window", m_axi_awid,
                m_axi_awaddr, 32'(m_axi_awlen) + 1);
  a_ar_inside_window: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> inside_window(m_axi_arid, m_axi_araddr, m_axi_arlen))
    else $error("read id %0d at %h, %0d beats, leaves its head's window", m_axi_arid,
                m_axi_araddr, 32'(m_axi_arlen) + 1);

  c_aw_checked: cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && m_axi_awready);
  c_ar_checked: cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && m_axi_arready);

endmodule

bind sfr_top sfr_top_window_checker #(
  .NUM_HEADS (NUM_HEADS)
) u_sfr_top_window_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .ctrl_sup      (ctrl_sup),
  .m_axi_awid    (m_axi_awid),
  .m_axi_awaddr  (m_axi_awaddr),
  .m_axi_awlen   (m_axi_awlen),
  .m_axi_awvalid (m_axi_awvalid),
  .m_axi_awready (m_axi_awready),
  .m_axi_arid    (m_axi_arid),
  .m_axi_araddr  (m_axi_araddr),
  .m_axi_arlen   (m_axi_arlen),
  .m_axi_arvalid (m_axi_arvalid),
  .m_axi_arready (m_axi_arready)
);
