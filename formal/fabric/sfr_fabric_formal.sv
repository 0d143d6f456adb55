// Firewall and per-head cap proof harness for the memory fabric

module sfr_fabric_formal
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = 2,
  parameter bit CAPS      = 1'b0
) (
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  sfr_sup_cfg_t                                  ctrl_sup,
  input  logic          [NUM_CLIENTS-1:0]               client_fabric_req_valid,
  input  logic          [NUM_CLIENTS-1:0]               client_fabric_req_write,
  input  sfr_mem_req_t  [NUM_CLIENTS-1:0]               client_fabric_req,
  input  logic          [NUM_CLIENTS-1:0]               client_fabric_wdat_valid,
  input  sfr_mem_wdat_t [NUM_CLIENTS-1:0]               client_fabric_wdat,
  input  logic                                          m_axi_awready,
  input  logic                                          m_axi_wready,
  input  logic [AXI_ID_W-1:0]                           m_axi_bid,
  input  logic [1:0]                                    m_axi_bresp,
  input  logic                                          m_axi_bvalid,
  input  logic                                          m_axi_arready,
  input  logic [AXI_ID_W-1:0]                           m_axi_rid,
  input  logic [AXI_DATA_W-1:0]                         m_axi_rdata,
  input  logic [1:0]                                    m_axi_rresp,
  input  logic                                          m_axi_rlast,
  input  logic                                          m_axi_rvalid,
  input  logic          [NUM_HEADS-1:0]                 cube_fabric_stream_take,
  input  logic          [NUM_HEADS-1:0][3:0]            cube_fabric_stream_len
);

  logic          [NUM_CLIENTS-1:0]              client_fabric_req_ready;
  logic          [NUM_CLIENTS-1:0]              client_fabric_wdat_ready;
  logic          [NUM_CLIENTS-1:0]              fabric_client_rdat_valid;
  sfr_mem_rdat_t                                fabric_client_rdat;
  logic          [NUM_CLIENTS-1:0]              fabric_client_bresp_valid;
  sfr_mem_bresp_t                               fabric_client_bresp;
  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0] fabric_sched_busy;
  sfr_head_evt_t [NUM_HEADS-1:0]                fabric_ctrl_evt;
  logic [AXI_ID_W-1:0]                          m_axi_awid;
  logic [AXI_ADDR_W-1:0]                        m_axi_awaddr;
  logic [AXI_LEN_W-1:0]                         m_axi_awlen;
  logic [2:0]                                   m_axi_awsize;
  logic [1:0]                                   m_axi_awburst;
  logic [3:0]                                   m_axi_awcache;
  logic [2:0]                                   m_axi_awprot;
  logic                                         m_axi_awvalid;
  logic [AXI_DATA_W-1:0]                        m_axi_wdata;
  logic [AXI_STRB_W-1:0]                        m_axi_wstrb;
  logic                                         m_axi_wlast;
  logic                                         m_axi_wvalid;
  logic                                         m_axi_bready;
  logic [AXI_ID_W-1:0]                          m_axi_arid;
  logic [AXI_ADDR_W-1:0]                        m_axi_araddr;
  logic [AXI_LEN_W-1:0]                         m_axi_arlen;
  logic [2:0]                                   m_axi_arsize;
  logic [1:0]                                   m_axi_arburst;
  logic [3:0]                                   m_axi_arcache;
  logic [2:0]                                   m_axi_arprot;
  logic                                         m_axi_arvalid;
  logic                                         m_axi_rready;
  logic          [NUM_HEADS-1:0]                fabric_cube_stream_open;

  sfr_fabric #(
    .NUM_HEADS (NUM_HEADS)
  ) u_fabric (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ctrl_sup                  (ctrl_sup),
    .client_fabric_req_valid   (client_fabric_req_valid),
    .client_fabric_req_ready   (client_fabric_req_ready),
    .client_fabric_req_write   (client_fabric_req_write),
    .client_fabric_req         (client_fabric_req),
    .client_fabric_wdat_valid  (client_fabric_wdat_valid),
    .client_fabric_wdat_ready  (client_fabric_wdat_ready),
    .client_fabric_wdat        (client_fabric_wdat),
    .fabric_client_rdat_valid  (fabric_client_rdat_valid),
    .fabric_client_rdat        (fabric_client_rdat),
    .fabric_client_bresp_valid (fabric_client_bresp_valid),
    .fabric_client_bresp       (fabric_client_bresp),
    .fabric_sched_busy         (fabric_sched_busy),
    .fabric_ctrl_evt           (fabric_ctrl_evt),
    .m_axi_awid                (m_axi_awid),
    .m_axi_awaddr              (m_axi_awaddr),
    .m_axi_awlen               (m_axi_awlen),
    .m_axi_awsize              (m_axi_awsize),
    .m_axi_awburst             (m_axi_awburst),
    .m_axi_awcache             (m_axi_awcache),
    .m_axi_awprot              (m_axi_awprot),
    .m_axi_awvalid             (m_axi_awvalid),
    .m_axi_awready             (m_axi_awready),
    .m_axi_wdata               (m_axi_wdata),
    .m_axi_wstrb               (m_axi_wstrb),
    .m_axi_wlast               (m_axi_wlast),
    .m_axi_wvalid              (m_axi_wvalid),
    .m_axi_wready              (m_axi_wready),
    .m_axi_bid                 (m_axi_bid),
    .m_axi_bresp               (m_axi_bresp),
    .m_axi_bvalid              (m_axi_bvalid),
    .m_axi_bready              (m_axi_bready),
    .m_axi_arid                (m_axi_arid),
    .m_axi_araddr              (m_axi_araddr),
    .m_axi_arlen               (m_axi_arlen),
    .m_axi_arsize              (m_axi_arsize),
    .m_axi_arburst             (m_axi_arburst),
    .m_axi_arcache             (m_axi_arcache),
    .m_axi_arprot              (m_axi_arprot),
    .m_axi_arvalid             (m_axi_arvalid),
    .m_axi_arready             (m_axi_arready),
    .m_axi_rid                 (m_axi_rid),
    .m_axi_rdata               (m_axi_rdata),
    .m_axi_rresp               (m_axi_rresp),
    .m_axi_rlast               (m_axi_rlast),
    .m_axi_rvalid              (m_axi_rvalid),
    .m_axi_rready              (m_axi_rready),
    .cube_fabric_stream_take   (cube_fabric_stream_take),
    .cube_fabric_stream_len    (cube_fabric_stream_len),
    .fabric_cube_stream_open   (fabric_cube_stream_open)
  );

  // Start in reset, then let the reset and every input run free
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  a_reset_first: assume property (@(posedge clk) started_q || !rst_n);

  // Windows change only while their head has no traffic, so they are held for the proof
  sfr_sup_cfg_t sup_q;

  always_ff @(posedge clk) begin
    sup_q <= ctrl_sup;
  end

  a_windows_held: assume property (@(posedge clk)
    !started_q || ((ctrl_sup.window_base == sup_q.window_base)
                   && (ctrl_sup.window_size == sup_q.window_size)));

  // Whole burst inside the window of the head in its ID
  function automatic logic inside_window(input logic [AXI_ID_W-1:0] id,
                                         input logic [AXI_ADDR_W-1:0] addr,
                                         input logic [AXI_LEN_W-1:0] len);
    logic [HEAD_W-1:0]   head;
    logic [AXI_ADDR_W:0] burst_end;
    logic [AXI_ADDR_W:0] window_end;
    head       = id[HEAD_W-1:0];
    burst_end  = {1'b0, addr} + (((AXI_ADDR_W + 1)'(len) + 1'b1) << $clog2(BEAT_BYTES));
    window_end = {1'b0, sup_q.window_base[head]} + {1'b0, sup_q.window_size[head]};
    return (32'(head) < NUM_HEADS) && ({1'b0, addr} >= {1'b0, sup_q.window_base[head]})
        && (burst_end <= window_end);
  endfunction

  // Helpers that make the proof inductive: the registered window ends, what each port lets
  // pass, and what waits in the address skid buffers
  function automatic logic bounds_held(input sfr_mem_req_t req, input logic [AXI_ADDR_W:0] req_end,
                                       input logic low_ok);
    logic [AXI_ADDR_W:0] burst_end;
    burst_end = {1'b0, req.addr} + (((AXI_ADDR_W + 1)'(req.len) + 1'b1) << $clog2(BEAT_BYTES));
    return (req_end == burst_end)
        && (low_ok == ((32'(req.tag.head) < NUM_HEADS)
                       && (req.addr >= sup_q.window_base[req.tag.head])));
  endfunction

  for (genvar head = 0; head < NUM_HEADS; head++) begin : g_window_helpers
    a_window_end: assert property (@(posedge clk)
      !started_q || (u_fabric.window_end_q[head]
                     == ({1'b0, sup_q.window_base[head]} + {1'b0, sup_q.window_size[head]})));
  end

  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_port_helpers
    a_port_stage2: assert property (@(posedge clk)
      !started_q || !rst_n || !u_fabric.g_port[client].u_port.valid_s2_q
      || bounds_held(u_fabric.g_port[client].u_port.req_s2_q,
                     u_fabric.g_port[client].u_port.end_s2_q,
                     u_fabric.g_port[client].u_port.low_ok_s2_q));
    a_port_stage3: assert property (@(posedge clk)
      !started_q || !rst_n || !u_fabric.g_port[client].u_port.valid_s3_q
      || !u_fabric.g_port[client].u_port.pass_s3_q
      || inside_window({2'(client), u_fabric.g_port[client].u_port.req_s3_q.tag.head},
                       u_fabric.g_port[client].u_port.req_s3_q.addr,
                       AXI_LEN_W'(u_fabric.g_port[client].u_port.req_s3_q.len)));
  end

  a_ar_skid: assert property (@(posedge clk)
    !started_q || !rst_n || !u_fabric.u_ar_skid.skid_valid_q
    || inside_window(u_fabric.u_ar_skid.skid_data_q.id, u_fabric.u_ar_skid.skid_data_q.addr,
                     AXI_LEN_W'(u_fabric.u_ar_skid.skid_data_q.len)));
  a_aw_skid: assert property (@(posedge clk)
    !started_q || !rst_n || !u_fabric.u_aw_skid.skid_valid_q
    || inside_window(u_fabric.u_aw_skid.skid_data_q.id, u_fabric.u_aw_skid.skid_data_q.addr,
                     AXI_LEN_W'(u_fabric.u_aw_skid.skid_data_q.len)));

  // Firewall: no burst on AXI leaves its head's window
  a_ar_inside_window: assert property (@(posedge clk)
    !started_q || !rst_n || !m_axi_arvalid
    || inside_window(m_axi_arid, m_axi_araddr, m_axi_arlen));
  a_aw_inside_window: assert property (@(posedge clk)
    !started_q || !rst_n || !m_axi_awvalid
    || inside_window(m_axi_awid, m_axi_awaddr, m_axi_awlen));

  // Per-head caps, proved with the firewall as a separate task
  if (CAPS) begin : g_caps
    // Fixed request directions of the clients, as the top ties them, and held in the port stages
    a_directions: assume property (@(posedge clk)
      client_fabric_req_write[CLIENT_CUBE] && !client_fabric_req_write[CLIENT_ANGLE]
      && client_fabric_req_write[CLIENT_OUTPUT]);

    for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_port
      if (client != int'(CLIENT_DOPPLER)) begin : g_fixed
        a_stage1_direction: assert property (@(posedge clk)
          !started_q || !u_fabric.g_port[client].u_port.valid_s1_q
          || (u_fabric.g_port[client].u_port.write_s1_q == (client != int'(CLIENT_ANGLE))));
        a_stage2_direction: assert property (@(posedge clk)
          !started_q || !u_fabric.g_port[client].u_port.valid_s2_q
          || (u_fabric.g_port[client].u_port.write_s2_q == (client != int'(CLIENT_ANGLE))));
        a_stage3_direction: assert property (@(posedge clk)
          !started_q || !u_fabric.g_port[client].u_port.valid_s3_q
          || (u_fabric.g_port[client].u_port.write_s3_q == (client != int'(CLIENT_ANGLE))));
      end
    end

    // No head holds more than its cap of a pool. The room bits and the sums over the head's IDs
    // make the proof inductive.
    for (genvar head = 0; head < NUM_HEADS; head++) begin : g_head
      a_read_cap: assert property (@(posedge clk)
        !started_q || (u_fabric.u_rd_cap.count_q[head] <= HEAD_READ_CAP));
      a_shared_cap: assert property (@(posedge clk)
        !started_q || (u_fabric.u_shared_cap.count_q[head] <= HEAD_SHARED_CAP));
      a_cube_cap: assert property (@(posedge clk)
        !started_q || (u_fabric.u_cube_cap.count_q[head] <= HEAD_CUBE_CAP));
      a_read_room: assert property (@(posedge clk)
        !started_q || (u_fabric.u_rd_cap.room_q[head]
                       == (u_fabric.u_rd_cap.count_q[head] < HEAD_READ_CAP)));
      a_shared_room: assert property (@(posedge clk)
        !started_q || (u_fabric.u_shared_cap.room_q[head]
                       == (u_fabric.u_shared_cap.count_q[head] < HEAD_SHARED_CAP)));
      a_cube_room: assert property (@(posedge clk)
        !started_q || (u_fabric.u_cube_cap.room_q[head]
                       == (u_fabric.u_cube_cap.count_q[head] < HEAD_CUBE_CAP)));
      a_read_ids: assert property (@(posedge clk)
        !started_q || (32'(u_fabric.u_rd_cap.count_q[head])
                       == 32'(u_fabric.rd_id_count[{CLIENT_DOPPLER, 2'(head)}])
                        + 32'(u_fabric.rd_id_count[{CLIENT_ANGLE, 2'(head)}])));
      a_shared_ids: assert property (@(posedge clk)
        !started_q || (32'(u_fabric.u_shared_cap.count_q[head])
                       == 32'(u_fabric.wr_id_count[{CLIENT_DOPPLER, 2'(head)}])
                        + 32'(u_fabric.wr_id_count[{CLIENT_OUTPUT, 2'(head)}])));
      a_cube_ids: assert property (@(posedge clk)
        !started_q || (32'(u_fabric.u_cube_cap.count_q[head])
                       == 32'(u_fabric.wr_id_count[{CLIENT_CUBE, 2'(head)}])));
    end
  end

endmodule
