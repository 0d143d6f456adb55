// Port protocol checker for sfr_top

module sfr_top_checker
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic                        pclk,
  input logic                        presetn,
  input logic [NUM_HEADS-1:0][127:0] s_axis_tdata,
  input logic [NUM_HEADS-1:0][3:0]   s_axis_tuser,
  input logic [NUM_HEADS-1:0]        s_axis_tlast,
  input logic [NUM_HEADS-1:0]        s_axis_tvalid,
  input logic [NUM_HEADS-1:0]        s_axis_tready,
  input logic                        psel,
  input logic                        penable,
  input logic                        pwrite,
  input logic [APB_ADDR_W-1:0]       paddr,
  input logic [APB_DATA_W-1:0]       pwdata,
  input logic [3:0]                  pstrb,
  input logic [2:0]                  pprot,
  input logic                        pready,
  input logic [APB_DATA_W-1:0]       prdata,
  input logic                        pslverr,
  input logic [AXI_ID_W-1:0]         m_axi_awid,
  input logic [AXI_ADDR_W-1:0]       m_axi_awaddr,
  input logic [AXI_LEN_W-1:0]        m_axi_awlen,
  input logic [2:0]                  m_axi_awsize,
  input logic [1:0]                  m_axi_awburst,
  input logic [3:0]                  m_axi_awcache,
  input logic [2:0]                  m_axi_awprot,
  input logic                        m_axi_awvalid,
  input logic                        m_axi_awready,
  input logic [AXI_DATA_W-1:0]       m_axi_wdata,
  input logic [AXI_STRB_W-1:0]       m_axi_wstrb,
  input logic                        m_axi_wlast,
  input logic                        m_axi_wvalid,
  input logic                        m_axi_wready,
  input logic [AXI_ID_W-1:0]         m_axi_bid,
  input logic [1:0]                  m_axi_bresp,
  input logic                        m_axi_bvalid,
  input logic                        m_axi_bready,
  input logic [AXI_ID_W-1:0]         m_axi_arid,
  input logic [AXI_ADDR_W-1:0]       m_axi_araddr,
  input logic [AXI_LEN_W-1:0]        m_axi_arlen,
  input logic [2:0]                  m_axi_arsize,
  input logic [1:0]                  m_axi_arburst,
  input logic [3:0]                  m_axi_arcache,
  input logic [2:0]                  m_axi_arprot,
  input logic                        m_axi_arvalid,
  input logic                        m_axi_arready,
  input logic [AXI_ID_W-1:0]         m_axi_rid,
  input logic [AXI_DATA_W-1:0]       m_axi_rdata,
  input logic [1:0]                  m_axi_rresp,
  input logic                        m_axi_rlast,
  input logic                        m_axi_rvalid,
  input logic                        m_axi_rready,
  input logic [NUM_HEADS-1:0]        irq_head,
  input logic                        irq_safety
);

  // Cycles the block needs to leave reset before its ports must be ready
  localparam int RESET_EXIT_CYCLES = 16;
  localparam int PAGE_BYTES        = 4096;
  localparam int OUTSTANDING_W     = 7;

  logic [4:0]               awake_count_q;
  logic                     awake_q;
  int unsigned              asleep_cycles;
  logic [OUTSTANDING_W-1:0] writes_open_q;
  logic [OUTSTANDING_W-1:0] reads_open_q;
  logic [2:0]               core_reset_p_q;
  logic [12:0]              aw_end;
  logic [12:0]              ar_end;

  // Time since reset release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake_count_q <= '0;
      awake_q       <= 1'b0;
    end else if (!awake_q) begin
      awake_count_q <= awake_count_q + 5'd1;
      awake_q       <= (awake_count_q == 5'(RESET_EXIT_CYCLES - 1));
    end
  end

  // Cycles in reset, so that flops behind a synchronized reset have seen it. The count starts
  // from a known value because the design's flops start from random state.
  initial asleep_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) asleep_cycles <= 0;
    else if (asleep_cycles < 3) asleep_cycles <= asleep_cycles + 1;
  end

  // Outstanding transactions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_open_q <= '0;
      reads_open_q  <= '0;
    end else begin
      writes_open_q <= writes_open_q + OUTSTANDING_W'(m_axi_awvalid && m_axi_awready)
                       - OUTSTANDING_W'(m_axi_bvalid && m_axi_bready);
      reads_open_q  <= reads_open_q + OUTSTANDING_W'(m_axi_arvalid && m_axi_arready)
                       - OUTSTANDING_W'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
    end
  end

  // Core reset as seen from the APB side
  always_ff @(posedge pclk) begin
    core_reset_p_q <= {core_reset_p_q[1:0], !rst_n};
  end

  assign aw_end = 13'(m_axi_awaddr[11:0]) + 13'((32'(m_axi_awlen) + 32'd1) * BEAT_BYTES);
  assign ar_end = 13'(m_axi_araddr[11:0]) + 13'((32'(m_axi_arlen) + 32'd1) * BEAT_BYTES);

  // Stream ports
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_stream
    stream_ready_out_of_reset: assert property (@(posedge clk) rst_n && awake_q |-> s_axis_tready[h])
      else $error("head %0d TREADY low out of reset", h);
    stream_ready_low_in_reset: assert property (@(posedge clk)
      !rst_n && asleep_cycles >= 3 |-> !s_axis_tready[h])
      else $error("head %0d TREADY high during core reset", h);
    stream_valid_held: assert property (@(posedge clk) disable iff (!rst_n)
      s_axis_tvalid[h] && !s_axis_tready[h] |=> s_axis_tvalid[h]
        && $stable(s_axis_tdata[h]) && $stable(s_axis_tuser[h]) && $stable(s_axis_tlast[h]))
      else $error("head %0d stream beat changed while waiting", h);
  end

  // Handshakes hold while waiting
  aw_held: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awid)
      && $stable(m_axi_awaddr) && $stable(m_axi_awlen) && $stable(m_axi_awsize)
      && $stable(m_axi_awburst) && $stable(m_axi_awcache) && $stable(m_axi_awprot))
    else $error("AW changed while waiting");
  w_held: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(m_axi_wdata)
      && $stable(m_axi_wstrb) && $stable(m_axi_wlast))
    else $error("W changed while waiting");
  ar_held: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(m_axi_arid)
      && $stable(m_axi_araddr) && $stable(m_axi_arlen) && $stable(m_axi_arsize)
      && $stable(m_axi_arburst) && $stable(m_axi_arcache) && $stable(m_axi_arprot))
    else $error("AR changed while waiting");
  b_held: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid && !m_axi_bready |=> m_axi_bvalid && $stable(m_axi_bid) && $stable(m_axi_bresp))
    else $error("B changed while waiting");
  r_held: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_rvalid && !m_axi_rready |=> m_axi_rvalid && $stable(m_axi_rid)
      && $stable(m_axi_rdata) && $stable(m_axi_rlast) && $stable(m_axi_rresp))
    else $error("R changed while waiting");

  // Response channels always ready
  responses_ready: assert property (@(posedge clk) rst_n && awake_q |-> m_axi_bready && m_axi_rready)
    else $error("BREADY or RREADY low out of reset");

  // Nothing issued in reset
  quiet_in_reset: assert property (@(posedge clk)
    !rst_n && asleep_cycles >= 3 |-> !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid)
    else $error("AXI request during core reset");

  // Burst shape
  aw_shape: assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
    m_axi_awsize == 3'd5 && m_axi_awburst == 2'b01 && m_axi_awlen < AXI_LEN_W'(BURST_BEATS_MAX)
      && m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 && m_axi_awaddr[4:0] == 5'd0)
    else $error("AW burst shape: addr %h len %0d size %0d burst %0d", m_axi_awaddr, m_axi_awlen,
                m_axi_awsize, m_axi_awburst);
  ar_shape: assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
    m_axi_arsize == 3'd5 && m_axi_arburst == 2'b01 && m_axi_arlen < AXI_LEN_W'(BURST_BEATS_MAX)
      && m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 && m_axi_araddr[4:0] == 5'd0)
    else $error("AR burst shape: addr %h len %0d size %0d burst %0d", m_axi_araddr, m_axi_arlen,
                m_axi_arsize, m_axi_arburst);
  aw_in_page: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> aw_end <= 13'(PAGE_BYTES))
    else $error("AW burst at %h len %0d crosses 4 KB", m_axi_awaddr, m_axi_awlen);
  ar_in_page: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> ar_end <= 13'(PAGE_BYTES))
    else $error("AR burst at %h len %0d crosses 4 KB", m_axi_araddr, m_axi_arlen);

  // IDs name a built head
  aw_id_head: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_awvalid |-> 32'(m_axi_awid[HEAD_W-1:0]) < NUM_HEADS)
    else $error("AWID %h names a head the build does not have", m_axi_awid);
  ar_id_head: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_arvalid |-> 32'(m_axi_arid[HEAD_W-1:0]) < NUM_HEADS)
    else $error("ARID %h names a head the build does not have", m_axi_arid);

  // Outstanding limits
  writes_limited: assert property (@(posedge clk) disable iff (!rst_n)
    writes_open_q <= OUTSTANDING_W'(AXI_OUTSTANDING))
    else $error("%0d writes outstanding", writes_open_q);
  reads_limited: assert property (@(posedge clk) disable iff (!rst_n)
    reads_open_q <= OUTSTANDING_W'(AXI_OUTSTANDING))
    else $error("%0d reads outstanding", reads_open_q);
  no_stray_write_response: assert property (@(posedge clk) disable iff (!rst_n)
    m_axi_bvalid |-> writes_open_q != '0)
    else $error("write response with no write outstanding");

  // APB transfers
  apb_setup_then_access: assert property (@(posedge pclk) disable iff (!presetn)
    psel && !penable |=> psel && penable)
    else $error("APB setup phase not followed by access phase");
  apb_access_held: assert property (@(posedge pclk) disable iff (!presetn)
    psel && penable && !pready |=> psel && penable && $stable(paddr) && $stable(pwrite)
      && $stable(pwdata))
    else $error("APB access changed while waiting");
  apb_error_in_core_reset: assert property (@(posedge pclk) disable iff (!presetn)
    (&core_reset_p_q) && !rst_n && psel && penable && pready |-> pslverr)
    else $error("APB access completed without PSLVERR during core reset");
  apb_error_bound_in_core_reset: assert property (@(posedge pclk) disable iff (!presetn)
    (&core_reset_p_q) && !rst_n && psel && !penable |-> ##[1:7] (pready || rst_n))
    else $error("APB access during core reset not completed after six wait states");

  wire unused_ok = &{1'b0, s_axis_tdata, s_axis_tuser, s_axis_tlast, pstrb, pprot, prdata,
                     m_axi_wdata, m_axi_wstrb, m_axi_bid, m_axi_bresp, m_axi_rid, m_axi_rdata,
                     m_axi_rresp, irq_head, irq_safety};

endmodule

bind sfr_top sfr_top_checker #(
  .NUM_HEADS (NUM_HEADS)
) u_sfr_top_checker (
  .clk           (clk),
  .rst_n         (rst_n),
  .pclk          (pclk),
  .presetn       (presetn),
  .s_axis_tdata  (s_axis_tdata),
  .s_axis_tuser  (s_axis_tuser),
  .s_axis_tlast  (s_axis_tlast),
  .s_axis_tvalid (s_axis_tvalid),
  .s_axis_tready (s_axis_tready),
  .psel          (psel),
  .penable       (penable),
  .pwrite        (pwrite),
  .paddr         (paddr),
  .pwdata        (pwdata),
  .pstrb         (pstrb),
  .pprot         (pprot),
  .pready        (pready),
  .prdata        (prdata),
  .pslverr       (pslverr),
  .m_axi_awid    (m_axi_awid),
  .m_axi_awaddr  (m_axi_awaddr),
  .m_axi_awlen   (m_axi_awlen),
  .m_axi_awsize  (m_axi_awsize),
  .m_axi_awburst (m_axi_awburst),
  .m_axi_awcache (m_axi_awcache),
  .m_axi_awprot  (m_axi_awprot),
  .m_axi_awvalid (m_axi_awvalid),
  .m_axi_awready (m_axi_awready),
  .m_axi_wdata   (m_axi_wdata),
  .m_axi_wstrb   (m_axi_wstrb),
  .m_axi_wlast   (m_axi_wlast),
  .m_axi_wvalid  (m_axi_wvalid),
  .m_axi_wready  (m_axi_wready),
  .m_axi_bid     (m_axi_bid),
  .m_axi_bresp   (m_axi_bresp),
  .m_axi_bvalid  (m_axi_bvalid),
  .m_axi_bready  (m_axi_bready),
  .m_axi_arid    (m_axi_arid),
  .m_axi_araddr  (m_axi_araddr),
  .m_axi_arlen   (m_axi_arlen),
  .m_axi_arsize  (m_axi_arsize),
  .m_axi_arburst (m_axi_arburst),
  .m_axi_arcache (m_axi_arcache),
  .m_axi_arprot  (m_axi_arprot),
  .m_axi_arvalid (m_axi_arvalid),
  .m_axi_arready (m_axi_arready),
  .m_axi_rid     (m_axi_rid),
  .m_axi_rdata   (m_axi_rdata),
  .m_axi_rresp   (m_axi_rresp),
  .m_axi_rlast   (m_axi_rlast),
  .m_axi_rvalid  (m_axi_rvalid),
  .m_axi_rready  (m_axi_rready),
  .irq_head      (irq_head),
  .irq_safety    (irq_safety)
);
