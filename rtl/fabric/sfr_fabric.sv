// Memory fabric

module sfr_fabric
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  sfr_sup_cfg_t                                  ctrl_sup,
  input  logic          [NUM_CLIENTS-1:0]               client_fabric_req_valid,
  output logic          [NUM_CLIENTS-1:0]               client_fabric_req_ready,
  input  logic          [NUM_CLIENTS-1:0]               client_fabric_req_write,
  input  sfr_mem_req_t  [NUM_CLIENTS-1:0]               client_fabric_req,
  input  logic          [NUM_CLIENTS-1:0]               client_fabric_wdat_valid,
  output logic          [NUM_CLIENTS-1:0]               client_fabric_wdat_ready,
  input  sfr_mem_wdat_t [NUM_CLIENTS-1:0]               client_fabric_wdat,
  output logic          [NUM_CLIENTS-1:0]               fabric_client_rdat_valid,
  output sfr_mem_rdat_t                                 fabric_client_rdat,
  output logic          [NUM_CLIENTS-1:0]               fabric_client_bresp_valid,
  output sfr_mem_bresp_t                                fabric_client_bresp,
  output logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0]  fabric_sched_busy,
  output sfr_head_evt_t [NUM_HEADS-1:0]                 fabric_ctrl_evt,
  input  logic          [NUM_HEADS-1:0]                 cube_fabric_stream_take,
  input  logic          [NUM_HEADS-1:0][3:0]            cube_fabric_stream_len,
  output logic          [NUM_HEADS-1:0]                 fabric_cube_stream_open,
  output logic [AXI_ID_W-1:0]                           m_axi_awid,
  output logic [AXI_ADDR_W-1:0]                         m_axi_awaddr,
  output logic [AXI_LEN_W-1:0]                          m_axi_awlen,
  output logic [2:0]                                    m_axi_awsize,
  output logic [1:0]                                    m_axi_awburst,
  output logic [3:0]                                    m_axi_awcache,
  output logic [2:0]                                    m_axi_awprot,
  output logic                                          m_axi_awvalid,
  input  logic                                          m_axi_awready,
  output logic [AXI_DATA_W-1:0]                         m_axi_wdata,
  output logic [AXI_STRB_W-1:0]                         m_axi_wstrb,
  output logic                                          m_axi_wlast,
  output logic                                          m_axi_wvalid,
  input  logic                                          m_axi_wready,
  input  logic [AXI_ID_W-1:0]                           m_axi_bid,
  input  logic [1:0]                                    m_axi_bresp,
  input  logic                                          m_axi_bvalid,
  output logic                                          m_axi_bready,
  output logic [AXI_ID_W-1:0]                           m_axi_arid,
  output logic [AXI_ADDR_W-1:0]                         m_axi_araddr,
  output logic [AXI_LEN_W-1:0]                          m_axi_arlen,
  output logic [2:0]                                    m_axi_arsize,
  output logic [1:0]                                    m_axi_arburst,
  output logic [3:0]                                    m_axi_arcache,
  output logic [2:0]                                    m_axi_arprot,
  output logic                                          m_axi_arvalid,
  input  logic                                          m_axi_arready,
  input  logic [AXI_ID_W-1:0]                           m_axi_rid,
  input  logic [AXI_DATA_W-1:0]                         m_axi_rdata,
  input  logic [1:0]                                    m_axi_rresp,
  input  logic                                          m_axi_rlast,
  input  logic                                          m_axi_rvalid,
  output logic                                          m_axi_rready
);

  localparam int NUM_IDS = 1 << AXI_ID_W;
  localparam int COUNT_W = $clog2(AXI_OUTSTANDING + 1);
  localparam int OTHER_SLOTS = 8;
  localparam int BUSY_W = 8;
  localparam int WR_ORDER_DEPTH = AXI_OUTSTANDING + 1;
  localparam int LOCAL_DEPTH = 16;
  localparam int CLIENT_DEPTH = WR_ORDER_DEPTH + LOCAL_DEPTH;

  // IDs in use per direction, by client in the upper ID bits
  localparam logic [NUM_IDS-1:0] READ_IDS = 16'h0FF0;
  localparam logic [NUM_IDS-1:0] WRITE_IDS = 16'hF0FF;

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [3:0]            len;
  } addr_req_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wr_beat_t;

  typedef struct packed {
    logic [1:0] client;
    logic [3:0] len;
  } wr_order_t;

  typedef struct packed {
    logic       drop;
    logic [3:0] len;
  } client_wr_t;

  logic active_q;

  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0] window_base;
  logic [NUM_HEADS-1:0][AXI_ADDR_W:0]   window_end_q;

  logic [NUM_CLIENTS-1:0]               bucket_open;
  logic [NUM_CLIENTS-1:0]               port_valid_s3;
  logic [NUM_CLIENTS-1:0]               port_write_s3;
  logic [NUM_CLIENTS-1:0]               port_pass_s3;
  sfr_mem_req_t [NUM_CLIENTS-1:0]       port_req_s3;
  logic [NUM_CLIENTS-1:0]               port_firewall_s3;
  logic [NUM_CLIENTS-1:0]               port_issue_s3;
  logic [NUM_CLIENTS-1:0][3:0]          port_len_s3;
  logic [NUM_CLIENTS-1:0]               arb_port_pop;
  logic [NUM_CLIENTS-1:0]               client_accept;

  // Read issue
  logic                   rd_issue_ok;
  logic                   rd_local_room;
  logic [NUM_CLIENTS-1:0] rd_eligible;
  logic                   rd_grant_valid;
  logic [1:0]             rd_grant_client;
  logic                   rd_grant_pass;
  sfr_mem_req_t           rd_grant_req;
  logic [1:0]             last_rd_q;
  logic                   ar_in_ready;
  addr_req_t              ar_in;
  addr_req_t              ar_out;
  logic [COUNT_W-1:0]     rd_count_q;

  // Write issue
  logic                   wr_issue_ok;
  logic                   wr_others_ok;
  logic                   wr_local_ok;
  logic                   wr_local_room;
  logic                   wr_grant_valid;
  logic [1:0]             wr_grant_client;
  logic                   wr_grant_pass;
  sfr_mem_req_t           wr_grant_req;
  logic                   aw_in_ready;
  addr_req_t              aw_in;
  addr_req_t              aw_out;
  logic [COUNT_W-1:0]     wr_count_q;
  logic [COUNT_W-1:0]     others_count_q;

  // Write data
  logic                   wr_order_in_ready;
  wr_order_t              wr_order_in;
  logic                   wr_order_valid;
  logic                   wr_order_pop;
  logic [$clog2(WR_ORDER_DEPTH+1)-1:0] wr_order_count;
  wr_order_t              wr_order_front;
  logic [NUM_CLIENTS-1:0]              client_wr_room;
  logic [NUM_CLIENTS-1:0]              client_wr_valid;
  logic [NUM_CLIENTS-1:0]              client_wr_pop;
  client_wr_t [NUM_CLIENTS-1:0]        client_wr_front;
  logic [NUM_CLIENTS-1:0][3:0]         client_beat_q;
  logic [NUM_CLIENTS-1:0]              drop_take;
  logic [NUM_CLIENTS-1:0]              drop_last;
  logic [NUM_CLIENTS-1:0]              drop_done;
  logic                   w_take_ok;
  logic                   w_take;
  logic                   w_last;
  logic                   w_in_ready;
  wr_beat_t               w_in;
  wr_beat_t               w_out;

  // Order of outstanding transactions per ID
  logic [NUM_IDS-1:0]              rd_front_slot;
  logic [NUM_IDS-1:0][COUNT_W-1:0] rd_id_count;
  logic [NUM_IDS-1:0]              wr_front_slot;
  logic [NUM_IDS-1:0][COUNT_W-1:0] wr_id_count;

  // Read response path
  logic                    r1_valid_q;
  logic [AXI_ID_W-1:0]     r1_id_q;
  logic [AXI_DATA_W-1:0]   r1_data_q;
  logic [1:0]              r1_resp_q;
  logic                    r1_last_q;
  logic                    r1_known;
  logic                    r1_done;
  logic [NUM_CLIENTS-1:0]  rdat_valid_q;
  sfr_mem_rdat_t           rdat_q;
  logic [NUM_IDS-1:0]      rd_id_idle;
  logic [NUM_IDS-1:0]      rd_poison;
  logic                    local_rd_emit;
  logic [AXI_ID_W-1:0]     local_rd_id;
  logic                    local_rd_slot;
  logic                    local_rd_last;

  // Write response path
  logic                    b1_valid_q;
  logic [AXI_ID_W-1:0]     b1_id_q;
  logic [1:0]              b1_resp_q;
  logic                    b1_known;
  logic [NUM_CLIENTS-1:0]  bresp_valid_q;
  sfr_mem_bresp_t          bresp_q;
  logic [NUM_IDS-1:0]      wr_id_idle;
  logic [NUM_IDS-1:0]      wr_poison;
  logic                    local_wr_emit;
  logic [AXI_ID_W-1:0]     local_wr_id;
  logic                    local_wr_slot;
  logic                    local_wr_last;

  // Slot accounting
  logic                    rd_done_valid;
  logic [HEAD_W-1:0]       rd_done_head;
  logic                    rd_done_slot;
  logic                    wr_done_valid;
  logic [HEAD_W-1:0]       wr_done_head;
  logic                    wr_done_slot;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][BUSY_W-1:0] busy_count_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][BUSY_W-1:0] busy_count_next;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]             busy_q;
  sfr_head_evt_t [NUM_HEADS-1:0]                   evt_next;
  sfr_head_evt_t [NUM_HEADS-1:0]                   evt_q;

  // Hold every port closed during reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Window bounds per head
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      window_base[head] = ctrl_sup.window_base[head];
    end
  end

  always_ff @(posedge clk) begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      window_end_q[head] <= {1'b0, ctrl_sup.window_base[head]} + {1'b0, ctrl_sup.window_size[head]};
    end
  end

  // No client request waits for a bucket here: the stream buckets hold the cube writer's
  // bursts before its shared queue, and the job buckets act at admission
  assign bucket_open = '1;

  sfr_fabric_bucket #(
    .NUM_HEADS(NUM_HEADS)
  ) u_stream_bucket (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .bucket_enable           (ctrl_sup.stream_bucket_enable[NUM_HEADS-1:0]),
    .bucket_rate             (ctrl_sup.stream_bucket_rate[NUM_HEADS-1:0]),
    .bucket_depth            (ctrl_sup.stream_bucket_depth[NUM_HEADS-1:0]),
    .cube_fabric_stream_take (cube_fabric_stream_take),
    .cube_fabric_stream_len  (cube_fabric_stream_len),
    .fabric_cube_stream_open (fabric_cube_stream_open)
  );

  // Client request ports
  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_port
    sfr_fabric_port #(
      .NUM_HEADS(NUM_HEADS)
    ) u_port (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .port_active           (active_q),
      .window_base           (window_base),
      .window_end            (window_end_q),
      .client_port_req_valid (client_fabric_req_valid[client]),
      .client_port_req_ready (client_fabric_req_ready[client]),
      .client_port_req_write (client_fabric_req_write[client]),
      .client_port_req       (client_fabric_req[client]),
      .port_arb_valid_s3     (port_valid_s3[client]),
      .port_arb_write_s3     (port_write_s3[client]),
      .port_arb_pass_s3      (port_pass_s3[client]),
      .port_arb_req_s3       (port_req_s3[client]),
      .port_arb_firewall_s3  (port_firewall_s3[client]),
      .arb_port_pop          (arb_port_pop[client])
    );

    assign port_len_s3[client]   = port_req_s3[client].len;

    // A request of an ID with a local completion waiting is refused as well
    assign port_issue_s3[client] = port_pass_s3[client]
                                && !(port_write_s3[client]
                                     ? wr_poison[{2'(client), port_req_s3[client].tag.head}]
                                     : rd_poison[{2'(client), port_req_s3[client].tag.head}]);
    assign client_accept[client] = client_fabric_req_valid[client] && client_fabric_req_ready[client];
    assign arb_port_pop[client]  = (rd_grant_valid && (rd_grant_client == 2'(client)))
                                || (wr_grant_valid && (wr_grant_client == 2'(client)));
  end

  // Read arbiter, round robin
  assign rd_issue_ok = ar_in_ready && (rd_count_q < COUNT_W'(AXI_OUTSTANDING));

  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      rd_eligible[client] = port_valid_s3[client] && !port_write_s3[client] && bucket_open[client]
                          && (port_issue_s3[client] ? rd_issue_ok : rd_local_room);
    end
  end

  always_comb begin
    logic [1:0] index;
    rd_grant_valid  = 1'b0;
    rd_grant_client = last_rd_q;
    for (int step = NUM_CLIENTS; step >= 1; step--) begin
      index = last_rd_q + 2'(step);
      if (rd_eligible[index]) begin
        rd_grant_valid  = 1'b1;
        rd_grant_client = index;
      end
    end
  end

  assign rd_grant_pass = port_issue_s3[rd_grant_client];
  assign rd_grant_req  = port_req_s3[rd_grant_client];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_rd_q <= '0;
    end else if (rd_grant_valid) begin
      last_rd_q <= rd_grant_client;
    end
  end

  // Write arbiter, cube writer share by beats
  assign wr_issue_ok  = aw_in_ready && (wr_count_q < COUNT_W'(AXI_OUTSTANDING))
                     && wr_order_in_ready;
  assign wr_others_ok = (others_count_q < COUNT_W'(OTHER_SLOTS));
  assign wr_local_ok  = wr_local_room;

  sfr_fabric_wr_arb u_wr_arb (
    .clk              (clk),
    .rst_n            (rst_n),
    .port_arb_valid   (port_valid_s3 & port_write_s3 & bucket_open),
    .port_arb_pass    (port_issue_s3),
    .port_arb_len     (port_len_s3),
    .cube_data_queued (client_wr_valid[CLIENT_CUBE]),
    .issue_ok         (wr_issue_ok),
    .others_ok        (wr_others_ok),
    .local_ok         (wr_local_ok),
    .arb_grant_valid  (wr_grant_valid),
    .arb_grant_client (wr_grant_client),
    .arb_grant_pass   (wr_grant_pass)
  );

  assign wr_grant_req = port_req_s3[wr_grant_client];

  // Address channels
  assign ar_in.id   = {rd_grant_client, rd_grant_req.tag.head};
  assign ar_in.addr = rd_grant_req.addr;
  assign ar_in.len  = rd_grant_req.len;

  sfr_fabric_skid #(
    .T(addr_req_t)
  ) u_ar_skid (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (rd_grant_valid && rd_grant_pass),
    .in_ready  (ar_in_ready),
    .in_data   (ar_in),
    .out_valid (m_axi_arvalid),
    .out_ready (m_axi_arready),
    .out_data  (ar_out)
  );

  assign aw_in.id   = {wr_grant_client, wr_grant_req.tag.head};
  assign aw_in.addr = wr_grant_req.addr;
  assign aw_in.len  = wr_grant_req.len;

  sfr_fabric_skid #(
    .T(addr_req_t)
  ) u_aw_skid (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (wr_grant_valid && wr_grant_pass),
    .in_ready  (aw_in_ready),
    .in_data   (aw_in),
    .out_valid (m_axi_awvalid),
    .out_ready (m_axi_awready),
    .out_data  (aw_out)
  );

  assign m_axi_arid    = ar_out.id;
  assign m_axi_araddr  = ar_out.addr;
  assign m_axi_arlen   = AXI_LEN_W'(ar_out.len);
  assign m_axi_arsize  = 3'($clog2(BEAT_BYTES));
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_awid    = aw_out.id;
  assign m_axi_awaddr  = aw_out.addr;
  assign m_axi_awlen   = AXI_LEN_W'(aw_out.len);
  assign m_axi_awsize  = 3'($clog2(BEAT_BYTES));
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_rready  = active_q;
  assign m_axi_bready  = active_q;

  // Outstanding counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count_q     <= '0;
      wr_count_q     <= '0;
      others_count_q <= '0;
    end else begin
      rd_count_q <= rd_count_q + COUNT_W'(rd_grant_valid && rd_grant_pass)
                  - COUNT_W'(r1_valid_q && r1_last_q && r1_known);
      wr_count_q <= wr_count_q + COUNT_W'(wr_grant_valid && wr_grant_pass)
                  - COUNT_W'(b1_valid_q && b1_known);
      others_count_q <= others_count_q
                      + COUNT_W'(wr_grant_valid && wr_grant_pass && (wr_grant_client != CLIENT_CUBE))
                      - COUNT_W'(b1_valid_q && b1_known && (b1_id_q[AXI_ID_W-1 -: 2] != CLIENT_CUBE));
    end
  end

  // Slot of every outstanding transaction, per ID in issue order
  sfr_fabric_order #(
    .NUM_IDS (NUM_IDS),
    .DEPTH   (AXI_OUTSTANDING),
    .ID_USED (READ_IDS)
  ) u_rd_order (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_valid (rd_grant_valid && rd_grant_pass),
    .push_id    (ar_in.id),
    .push_slot  (rd_grant_req.tag.slot),
    .pop_valid  (r1_valid_q && r1_last_q),
    .pop_id     (r1_id_q),
    .front_slot (rd_front_slot),
    .count      (rd_id_count)
  );

  sfr_fabric_order #(
    .NUM_IDS (NUM_IDS),
    .DEPTH   (AXI_OUTSTANDING),
    .ID_USED (WRITE_IDS)
  ) u_wr_order (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_valid (wr_grant_valid && wr_grant_pass),
    .push_id    (aw_in.id),
    .push_slot  (wr_grant_req.tag.slot),
    .pop_valid  (b1_valid_q),
    .pop_id     (b1_id_q),
    .front_slot (wr_front_slot),
    .count      (wr_id_count)
  );

  // Write data order of the issued writes
  assign wr_order_in.client = wr_grant_client;
  assign wr_order_in.len    = wr_grant_req.len;

  sfr_fifo #(
    .T     (wr_order_t),
    .DEPTH (WR_ORDER_DEPTH)
  ) u_wr_order_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (wr_grant_valid && wr_grant_pass),
    .in_ready  (wr_order_in_ready),
    .in_data   (wr_order_in),
    .out_valid (wr_order_valid),
    .out_ready (wr_order_pop),
    .out_data  (wr_order_front),
    .count     (wr_order_count)
  );

  // Each client's writes in grant order. A refused write's beats are dropped on the client's
  // own path, so they never hold the write data of another client.
  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client_wr
    client_wr_t client_wr_in;
    logic [$clog2(CLIENT_DEPTH+1)-1:0] client_wr_count;

    assign client_wr_in.drop = !wr_grant_pass;
    assign client_wr_in.len  = wr_grant_req.len;

    sfr_fifo #(
      .T     (client_wr_t),
      .DEPTH (CLIENT_DEPTH)
    ) u_client_wr (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .in_valid  (wr_grant_valid && (wr_grant_client == 2'(client))),
      .in_ready  (client_wr_room[client]),
      .in_data   (client_wr_in),
      .out_valid (client_wr_valid[client]),
      .out_ready (client_wr_pop[client]),
      .out_data  (client_wr_front[client]),
      .count     (client_wr_count)
    );

    assign drop_take[client] = client_wr_valid[client] && client_wr_front[client].drop
                            && client_fabric_wdat_valid[client];
    assign drop_last[client] = (client_beat_q[client] == client_wr_front[client].len);
    assign drop_done[client] = drop_take[client] && drop_last[client];
    assign client_wr_pop[client] = drop_done[client]
                                || (w_take && w_last && (wr_order_front.client == 2'(client)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        client_beat_q[client] <= '0;
      end else if (client_wr_pop[client]) begin
        client_beat_q[client] <= '0;
      end else if (drop_take[client] || (w_take && (wr_order_front.client == 2'(client)))) begin
        client_beat_q[client] <= client_beat_q[client] + 1'b1;
      end
    end

    logic unused_client_ok;
    assign unused_client_ok = ^client_wr_count;
  end

  // Pull issued write beats in grant order, once the client's earlier drops are done
  assign w_take_ok = wr_order_valid && w_in_ready && client_wr_valid[wr_order_front.client]
                  && !client_wr_front[wr_order_front.client].drop;
  assign w_take    = w_take_ok && client_fabric_wdat_valid[wr_order_front.client];
  assign w_last    = (client_beat_q[wr_order_front.client] == wr_order_front.len);
  assign wr_order_pop = w_take && w_last;

  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      client_fabric_wdat_ready[client] = (client_wr_valid[client] && client_wr_front[client].drop)
                                      || (w_take_ok && (wr_order_front.client == 2'(client)));
    end
  end

  assign w_in.data = client_fabric_wdat[wr_order_front.client].data;
  assign w_in.strb = client_fabric_wdat[wr_order_front.client].strb;
  assign w_in.last = w_last;

  sfr_fabric_skid #(
    .T(wr_beat_t)
  ) u_w_skid (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (w_take),
    .in_ready  (w_in_ready),
    .in_data   (w_in),
    .out_valid (m_axi_wvalid),
    .out_ready (m_axi_wready),
    .out_data  (w_out)
  );

  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = w_out.strb;
  assign m_axi_wlast = w_out.last;

  // Capture read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= m_axi_rvalid && m_axi_rready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid) begin
      r1_id_q   <= m_axi_rid;
      r1_data_q <= m_axi_rdata;
      r1_resp_q <= m_axi_rresp;
      r1_last_q <= m_axi_rlast;
    end
  end

  assign r1_known = (rd_id_count[r1_id_q] != '0);
  assign r1_done  = r1_valid_q && r1_last_q && r1_known;

  // Local read completions wait for their ID to drain, then fill free cycles
  always_comb begin
    for (int id = 0; id < NUM_IDS; id++) begin
      rd_id_idle[id] = (rd_id_count[id] == '0);
      wr_id_idle[id] = (wr_id_count[id] == '0);
    end
  end

  sfr_fabric_local #(
    .NUM_IDS (NUM_IDS),
    .DEPTH   (LOCAL_DEPTH),
    .WRITE   (1'b0)
  ) u_rd_local (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_valid (rd_grant_valid && !rd_grant_pass),
    .push_ready (rd_local_room),
    .push_id    (ar_in.id),
    .push_slot  (rd_grant_req.tag.slot),
    .push_len   (rd_grant_req.len),
    .drop_done  ('0),
    .id_idle    (rd_id_idle),
    .emit_allow (!r1_valid_q),
    .id_poison  (rd_poison),
    .emit_valid (local_rd_emit),
    .emit_id    (local_rd_id),
    .emit_slot  (local_rd_slot),
    .emit_last  (local_rd_last)
  );

  // Deliver read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdat_valid_q <= '0;
    end else begin
      rdat_valid_q <= '0;
      if (r1_valid_q) begin
        rdat_valid_q[r1_id_q[AXI_ID_W-1 -: 2]] <= 1'b1;
      end else if (local_rd_emit) begin
        rdat_valid_q[local_rd_id[AXI_ID_W-1 -: 2]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid_q) begin
      rdat_q.data <= r1_data_q;
      rdat_q.last <= r1_last_q;
      rdat_q.err  <= r1_resp_q[1];
      rdat_q.head <= r1_id_q[HEAD_W-1:0];
    end else if (local_rd_emit) begin
      rdat_q.data <= '0;
      rdat_q.last <= local_rd_last;
      rdat_q.err  <= 1'b1;
      rdat_q.head <= local_rd_id[HEAD_W-1:0];
    end
  end

  assign fabric_client_rdat_valid = rdat_valid_q;
  assign fabric_client_rdat       = rdat_q;

  // Capture write responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid_q <= 1'b0;
    end else begin
      b1_valid_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid) begin
      b1_id_q   <= m_axi_bid;
      b1_resp_q <= m_axi_bresp;
    end
  end

  assign b1_known = (wr_id_count[b1_id_q] != '0);

  // Local write responses after their beats, once their ID has drained
  sfr_fabric_local #(
    .NUM_IDS (NUM_IDS),
    .DEPTH   (LOCAL_DEPTH),
    .WRITE   (1'b1)
  ) u_wr_local (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_valid (wr_grant_valid && !wr_grant_pass),
    .push_ready (wr_local_room),
    .push_id    (aw_in.id),
    .push_slot  (wr_grant_req.tag.slot),
    .push_len   (wr_grant_req.len),
    .drop_done  (drop_done),
    .id_idle    (wr_id_idle),
    .emit_allow (!b1_valid_q),
    .id_poison  (wr_poison),
    .emit_valid (local_wr_emit),
    .emit_id    (local_wr_id),
    .emit_slot  (local_wr_slot),
    .emit_last  (local_wr_last)
  );

  // Deliver write responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bresp_valid_q <= '0;
    end else begin
      bresp_valid_q <= '0;
      if (b1_valid_q) begin
        bresp_valid_q[b1_id_q[AXI_ID_W-1 -: 2]] <= 1'b1;
      end else if (local_wr_emit) begin
        bresp_valid_q[local_wr_id[AXI_ID_W-1 -: 2]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b1_valid_q) begin
      bresp_q.err  <= b1_resp_q[1];
      bresp_q.head <= b1_id_q[HEAD_W-1:0];
    end else if (local_wr_emit) begin
      bresp_q.err  <= 1'b1;
      bresp_q.head <= local_wr_id[HEAD_W-1:0];
    end
  end

  assign fabric_client_bresp_valid = bresp_valid_q;
  assign fabric_client_bresp       = bresp_q;

  // Completed transactions per head and slot
  assign rd_done_valid = r1_done || (local_rd_emit && local_rd_last);
  assign rd_done_head  = r1_valid_q ? r1_id_q[HEAD_W-1:0] : local_rd_id[HEAD_W-1:0];
  assign rd_done_slot  = r1_valid_q ? rd_front_slot[r1_id_q] : local_rd_slot;
  assign wr_done_valid = (b1_valid_q && b1_known) || local_wr_emit;
  assign wr_done_head  = b1_valid_q ? b1_id_q[HEAD_W-1:0] : local_wr_id[HEAD_W-1:0];
  assign wr_done_slot  = b1_valid_q ? wr_front_slot[b1_id_q] : local_wr_slot;

  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        busy_count_next[head][slot] = busy_count_q[head][slot];
        for (int client = 0; client < NUM_CLIENTS; client++) begin
          if (client_accept[client] && (client_fabric_req[client].tag.head == HEAD_W'(head))
              && (client_fabric_req[client].tag.slot == 1'(slot))) begin
            busy_count_next[head][slot] = busy_count_next[head][slot] + 1'b1;
          end
        end
        if (rd_done_valid && (rd_done_head == HEAD_W'(head)) && (rd_done_slot == 1'(slot))) begin
          busy_count_next[head][slot] = busy_count_next[head][slot] - 1'b1;
        end
        if (wr_done_valid && (wr_done_head == HEAD_W'(head)) && (wr_done_slot == 1'(slot))) begin
          busy_count_next[head][slot] = busy_count_next[head][slot] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_count_q <= '0;
      busy_q       <= '0;
    end else begin
      busy_count_q <= busy_count_next;
      for (int head = 0; head < NUM_HEADS; head++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          busy_q[head][slot] <= (busy_count_next[head][slot] != '0);
        end
      end
    end
  end

  assign fabric_sched_busy = busy_q;

  // Error events per head
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      evt_next[head] = '0;
      evt_next[head].bus_error = (r1_valid_q && r1_resp_q[1] && (r1_id_q[HEAD_W-1:0] == HEAD_W'(head)))
                              || (b1_valid_q && b1_resp_q[1] && (b1_id_q[HEAD_W-1:0] == HEAD_W'(head)));
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (port_firewall_s3[client] && (port_req_s3[client].tag.head == HEAD_W'(head))) begin
          evt_next[head].firewall = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_q <= '0;
    end else begin
      evt_q <= evt_next;
    end
  end

  assign fabric_ctrl_evt = evt_q;

  // Bucket settings are read by the regulators of a later version
  logic unused_ok;
  assign unused_ok = ^{ctrl_sup.head_enable, ctrl_sup.weight_range, ctrl_sup.weight_doppler,
                       ctrl_sup.weight_angle, ctrl_sup.stream_bucket_rate,
                       ctrl_sup.stream_bucket_depth, ctrl_sup.stream_bucket_enable,
                       ctrl_sup.job_bucket_rate, ctrl_sup.job_bucket_depth,
                       ctrl_sup.job_bucket_enable, rd_front_slot[0], local_wr_last, client_wr_room,
                       r1_resp_q[0], b1_resp_q[0], wr_order_count};

endmodule
