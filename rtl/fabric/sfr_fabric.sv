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
  output logic          [NUM_HEADS-1:0]                 fabric_doppler_rd_room,
  output logic          [NUM_HEADS-1:0]                 fabric_doppler_wr_room,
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
  localparam int LOCAL_DEPTH = 16;
  localparam int READ_CAP_W = $clog2(HEAD_READ_CAP + 1);
  localparam int SHARED_CAP_W = $clog2(HEAD_SHARED_CAP + 1);
  localparam int CUBE_CAP_W = $clog2(HEAD_CUBE_CAP + 1);
  localparam int RD_ID_COUNT_W = $clog2(HEAD_READ_CAP + 1);
  localparam int WR_ID_COUNT_W = $clog2(8 + 1);
  localparam int READ_HELD_W = $clog2(HEAD_READ_CAP + 7);
  localparam int SHARED_HELD_W = $clog2(HEAD_SHARED_CAP + 7);
  localparam int CUBE_HELD_W = $clog2(HEAD_CUBE_CAP + 4);

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [3:0]            len;
  } addr_req_t;

  logic active_q;

  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0] window_base;
  logic [NUM_HEADS-1:0][AXI_ADDR_W:0]   window_end_q;

  logic [NUM_CLIENTS-1:0]               port_valid_s3;
  logic [NUM_CLIENTS-1:0]               port_write_s3;
  logic [NUM_CLIENTS-1:0]               port_pass_s3;
  sfr_mem_req_t [NUM_CLIENTS-1:0]       port_req_s3;
  logic [NUM_CLIENTS-1:0]               port_firewall_s3;
  logic [NUM_CLIENTS-1:0]               port_issue_s3;
  logic [NUM_CLIENTS-1:0][3:0]          port_len_s3;
  logic [NUM_CLIENTS-1:0]               arb_port_pop;
  logic [NUM_CLIENTS-1:0]               client_accept;
  logic [NUM_CLIENTS-1:0][HEAD_W-1:0]   port_head_s3;

  // Per-head caps and stopped heads
  logic [RESP_LIMIT_W-1:0]                   resp_limit_q;
  logic [NUM_HEADS-1:0]                      stopped_q;
  logic [NUM_HEADS-1:0]                      resp_late;
  logic [NUM_HEADS-1:0]                      head_busy;
  logic [NUM_HEADS-1:0]                      rd_room;
  logic [NUM_HEADS-1:0]                      shared_room;
  logic [NUM_HEADS-1:0]                      cube_room;
  logic [NUM_HEADS-1:0][READ_CAP_W-1:0]      rd_cap_count;
  logic [NUM_HEADS-1:0][SHARED_CAP_W-1:0]    shared_cap_count;
  logic [NUM_HEADS-1:0][CUBE_CAP_W-1:0]      cube_cap_count;
  logic [NUM_CLIENTS-1:0]                    wr_valid_s3;
  logic                                      wr_grant_shared;
  logic [AXI_ID_W-1:0]                       rd_retire_id;
  logic [AXI_ID_W-1:0]                       wr_retire_id;
  logic                                      wr_retire_cube;
  logic [NUM_IDS-1:0][RD_ID_COUNT_W-1:0]     rd_id_count;
  logic [NUM_IDS-1:0][WR_ID_COUNT_W-1:0]     wr_id_count;
  logic [NUM_HEADS_MAX-1:0]                  stopped_all;
  logic [NUM_HEADS_MAX-1:0]                  rd_room_all;
  logic [NUM_HEADS_MAX-1:0]                  shared_room_all;
  logic [NUM_HEADS_MAX-1:0]                  cube_room_all;

  // Room from the ports' takes
  logic [NUM_CLIENTS-1:0]                    port_ready;
  logic [NUM_CLIENTS-1:0]                    port_room;
  logic [NUM_CLIENTS-1:0]                    port_wait;
  logic [1:0][NUM_HEADS-1:0]                 rd_pool_room;
  logic [1:0][NUM_HEADS-1:0]                 shared_pool_room;
  logic [0:0][NUM_HEADS-1:0]                 cube_pool_room;
  logic [1:0][NUM_HEADS_MAX-1:0]             rd_pool_room_all;
  logic [1:0][NUM_HEADS_MAX-1:0]             shared_pool_room_all;
  logic [NUM_HEADS_MAX-1:0]                  cube_pool_room_all;
  logic [NUM_HEADS-1:0][READ_HELD_W-1:0]     rd_held;
  logic [NUM_HEADS-1:0][SHARED_HELD_W-1:0]   shared_held;
  logic [NUM_HEADS-1:0][CUBE_HELD_W-1:0]     cube_held;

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
  logic                   cube_data_queued;

  // Write data
  logic                   wr_order_in_ready;
  logic [NUM_CLIENTS-1:0] client_wr_room;
  logic [NUM_CLIENTS-1:0] drop_take;
  logic [NUM_CLIENTS-1:0] drop_last;
  logic [NUM_CLIENTS-1:0] drop_done;
  logic                   w_take;
  logic                   w_last;
  logic [1:0]             wr_order_front_client;

  // Responses
  logic [NUM_IDS-1:0]     rd_poison;
  logic [NUM_IDS-1:0]     wr_poison;
  logic                   rd_retire;
  logic                   wr_retire;
  logic                   wr_retire_other;
  logic                   r1_valid_q;
  logic                   r1_last_q;
  logic                   r1_known;
  logic                   b1_valid_q;
  logic                   b1_known;
  logic [NUM_HEADS-1:0]   bus_error;

  // Slot accounting
  logic                    rd_done_valid;
  logic [HEAD_W-1:0]       rd_done_head;
  logic                    rd_done_slot;
  logic                    wr_done_valid;
  logic [HEAD_W-1:0]       wr_done_head;
  logic                    wr_done_slot;
  logic [NUM_CLIENTS-1:0]                          taken_q;
  logic [NUM_CLIENTS-1:0][HEAD_W-1:0]              taken_head_q;
  logic [NUM_CLIENTS-1:0]                          taken_slot_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]             take_hit;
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

  // Cube writer bursts wait for their head's stream bucket and write credit before they enter
  // its shared queue, and the job buckets act at admission, so no request waits here
  sfr_fabric_credit #(
    .NUM_HEADS(NUM_HEADS)
  ) u_credit (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ctrl_credit_head_run      (ctrl_sup.head_enable[NUM_HEADS-1:0]),
    .ctrl_credit_bucket_enable (ctrl_sup.stream_bucket_enable[NUM_HEADS-1:0]),
    .ctrl_credit_bucket_rate   (ctrl_sup.stream_bucket_rate[NUM_HEADS-1:0]),
    .ctrl_credit_bucket_depth  (ctrl_sup.stream_bucket_depth[NUM_HEADS-1:0]),
    .cube_fabric_stream_take   (cube_fabric_stream_take),
    .cube_fabric_stream_len    (cube_fabric_stream_len),
    .fabric_cube_stream_open   (fabric_cube_stream_open)
  );

  // Head bits indexed by a request's head field, which may name a head the build lacks
  assign stopped_all     = NUM_HEADS_MAX'(stopped_q);
  assign rd_room_all     = NUM_HEADS_MAX'(rd_room);
  assign shared_room_all = NUM_HEADS_MAX'(shared_room);
  assign cube_room_all   = NUM_HEADS_MAX'(cube_room);

  // Room of each client's offered request, by its pool. A head the build lacks always has room.
  for (genvar side = 0; side < 2; side++) begin : g_pool_all
    assign rd_pool_room_all[side]     = NUM_HEADS_MAX'(rd_pool_room[side]);
    assign shared_pool_room_all[side] = NUM_HEADS_MAX'(shared_pool_room[side]);
  end
  assign cube_pool_room_all = NUM_HEADS_MAX'(cube_pool_room[0]);

  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      logic [HEAD_W-1:0] head;
      head = client_fabric_req[client].tag.head;
      case (client)
        int'(CLIENT_CUBE):    port_room[client] = cube_pool_room_all[head];
        int'(CLIENT_DOPPLER): port_room[client] = client_fabric_req_write[client]
                                                ? shared_pool_room_all[0][head]
                                                : rd_pool_room_all[0][head];
        int'(CLIENT_ANGLE):   port_room[client] = rd_pool_room_all[1][head];
        default:              port_room[client] = shared_pool_room_all[1][head];
      endcase
      if (32'(head) >= 32'(NUM_HEADS)) begin
        port_room[client] = 1'b1;
      end
      port_wait[client] = client_fabric_req_valid[client] && port_room[client] && !port_ready[client];
    end
  end

  assign fabric_doppler_rd_room = rd_pool_room[0];
  assign fabric_doppler_wr_room = shared_pool_room[0];

  sfr_fabric_room #(
    .NUM_HEADS  (NUM_HEADS),
    .NUM_TAKERS (2),
    .CAP        (HEAD_READ_CAP)
  ) u_rd_room (
    .clk          (clk),
    .rst_n        (rst_n),
    .head_stopped (stopped_q),
    .take_valid   ({client_accept[CLIENT_ANGLE],
                    client_accept[CLIENT_DOPPLER] && !client_fabric_req_write[CLIENT_DOPPLER]}),
    .take_head    ({client_fabric_req[CLIENT_ANGLE].tag.head, client_fabric_req[CLIENT_DOPPLER].tag.head}),
    .wait_valid   ({port_wait[CLIENT_ANGLE],
                    port_wait[CLIENT_DOPPLER] && !client_fabric_req_write[CLIENT_DOPPLER]}),
    .wait_head    ({client_fabric_req[CLIENT_ANGLE].tag.head, client_fabric_req[CLIENT_DOPPLER].tag.head}),
    .want_valid   (client_fabric_req_valid[CLIENT_ANGLE] && !port_room[CLIENT_ANGLE]),
    .want_head    (client_fabric_req[CLIENT_ANGLE].tag.head),
    .refuse_valid (rd_grant_valid && !rd_grant_pass),
    .refuse_head  (rd_grant_req.tag.head),
    .retire_valid (rd_retire),
    .retire_head  (rd_retire_id[HEAD_W-1:0]),
    .room         (rd_pool_room),
    .held         (rd_held)
  );

  sfr_fabric_room #(
    .NUM_HEADS  (NUM_HEADS),
    .NUM_TAKERS (2),
    .CAP        (HEAD_SHARED_CAP)
  ) u_shared_room (
    .clk          (clk),
    .rst_n        (rst_n),
    .head_stopped (stopped_q),
    .take_valid   ({client_accept[CLIENT_OUTPUT],
                    client_accept[CLIENT_DOPPLER] && client_fabric_req_write[CLIENT_DOPPLER]}),
    .take_head    ({client_fabric_req[CLIENT_OUTPUT].tag.head, client_fabric_req[CLIENT_DOPPLER].tag.head}),
    .wait_valid   ({port_wait[CLIENT_OUTPUT],
                    port_wait[CLIENT_DOPPLER] && client_fabric_req_write[CLIENT_DOPPLER]}),
    .wait_head    ({client_fabric_req[CLIENT_OUTPUT].tag.head, client_fabric_req[CLIENT_DOPPLER].tag.head}),
    .want_valid   (client_fabric_req_valid[CLIENT_OUTPUT] && !port_room[CLIENT_OUTPUT]),
    .want_head    (client_fabric_req[CLIENT_OUTPUT].tag.head),
    .refuse_valid (wr_grant_valid && !wr_grant_pass && (wr_grant_client != CLIENT_CUBE)),
    .refuse_head  (wr_grant_req.tag.head),
    .retire_valid (wr_retire_other),
    .retire_head  (wr_retire_id[HEAD_W-1:0]),
    .room         (shared_pool_room),
    .held         (shared_held)
  );

  sfr_fabric_room #(
    .NUM_HEADS  (NUM_HEADS),
    .NUM_TAKERS (1),
    .CAP        (HEAD_CUBE_CAP)
  ) u_cube_room (
    .clk          (clk),
    .rst_n        (rst_n),
    .head_stopped (stopped_q),
    .take_valid   (client_accept[CLIENT_CUBE]),
    .take_head    (client_fabric_req[CLIENT_CUBE].tag.head),
    .wait_valid   (port_wait[CLIENT_CUBE]),
    .wait_head    (client_fabric_req[CLIENT_CUBE].tag.head),
    .want_valid   (1'b0),
    .want_head    ('0),
    .refuse_valid (wr_grant_valid && !wr_grant_pass && (wr_grant_client == CLIENT_CUBE)),
    .refuse_head  (wr_grant_req.tag.head),
    .retire_valid (wr_retire_cube),
    .retire_head  (wr_retire_id[HEAD_W-1:0]),
    .room         (cube_pool_room),
    .held         (cube_held)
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
      .client_port_req_valid (client_fabric_req_valid[client] && port_room[client]),
      .client_port_req_ready (port_ready[client]),
      .client_port_req_write (client_fabric_req_write[client]),
      .client_port_req       (client_fabric_req[client]),
      .port_arb_valid_s3     (port_valid_s3[client]),
      .port_arb_write_s3     (port_write_s3[client]),
      .port_arb_pass_s3      (port_pass_s3[client]),
      .port_arb_req_s3       (port_req_s3[client]),
      .port_arb_firewall_s3  (port_firewall_s3[client]),
      .arb_port_pop          (arb_port_pop[client])
    );

    assign client_fabric_req_ready[client] = port_ready[client] && port_room[client];
    assign port_len_s3[client]   = port_req_s3[client].len;
    assign port_head_s3[client]  = port_req_s3[client].tag.head;

    // A request of an ID with a local completion waiting, or of a stopped head, is refused as well
    assign port_issue_s3[client] = port_pass_s3[client] && !stopped_all[port_head_s3[client]]
                                && !(port_write_s3[client]
                                     ? wr_poison[{2'(client), port_head_s3[client]}]
                                     : rd_poison[{2'(client), port_head_s3[client]}]);

    // A passing write is hidden from the arbiter while its head is at the cap of its pool
    if (client == int'(CLIENT_CUBE)) begin : g_cube
      assign wr_valid_s3[client] = port_valid_s3[client] && port_write_s3[client]
                                && !(port_issue_s3[client] && !cube_room_all[port_head_s3[client]]);
    end else begin : g_shared
      assign wr_valid_s3[client] = port_valid_s3[client] && port_write_s3[client]
                                && !(port_issue_s3[client] && !shared_room_all[port_head_s3[client]]);
    end
    assign client_accept[client] = client_fabric_req_valid[client] && client_fabric_req_ready[client];
    assign arb_port_pop[client]  = (rd_grant_valid && (rd_grant_client == 2'(client)))
                                || (wr_grant_valid && (wr_grant_client == 2'(client)));
  end

  // Read arbiter, round robin
  assign rd_issue_ok = ar_in_ready && (rd_count_q < COUNT_W'(AXI_OUTSTANDING));

  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      rd_eligible[client] = port_valid_s3[client] && !port_write_s3[client]
                          && (port_issue_s3[client]
                              ? (rd_issue_ok && rd_room_all[port_head_s3[client]])
                              : rd_local_room);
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

  sfr_fabric_wr_arb u_wr_arb (
    .clk              (clk),
    .rst_n            (rst_n),
    .port_arb_valid   (wr_valid_s3),
    .port_arb_pass    (port_issue_s3),
    .port_arb_len     (port_len_s3),
    .cube_data_queued (cube_data_queued),
    .issue_ok         (wr_issue_ok),
    .others_ok        (wr_others_ok),
    .local_ok         (wr_local_room),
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

  // Outstanding counts. Only the Doppler engine and point output take the 8 shared slots.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_count_q     <= '0;
      wr_count_q     <= '0;
      others_count_q <= '0;
    end else begin
      rd_count_q     <= rd_count_q + COUNT_W'(rd_grant_valid && rd_grant_pass)
                      - COUNT_W'(rd_retire);
      wr_count_q     <= wr_count_q + COUNT_W'(wr_grant_valid && wr_grant_pass)
                      - COUNT_W'(wr_retire);
      others_count_q <= others_count_q
                      + COUNT_W'(wr_grant_valid && wr_grant_pass && (wr_grant_client != CLIENT_CUBE))
                      - COUNT_W'(wr_retire_other);
    end
  end

  // Outstanding counts per head and pool
  assign wr_grant_shared = wr_grant_valid && wr_grant_pass && (wr_grant_client != CLIENT_CUBE);
  assign wr_retire_cube  = wr_retire && (wr_retire_id[AXI_ID_W-1 -: 2] == CLIENT_CUBE);
  assign wr_retire_other = wr_retire && !wr_retire_cube;

  sfr_fabric_cap #(
    .NUM_HEADS (NUM_HEADS),
    .CAP       (HEAD_READ_CAP)
  ) u_rd_cap (
    .clk        (clk),
    .rst_n      (rst_n),
    .take_valid (rd_grant_valid && rd_grant_pass),
    .take_head  (rd_grant_req.tag.head),
    .drop_valid (rd_retire),
    .drop_head  (rd_retire_id[HEAD_W-1:0]),
    .room       (rd_room),
    .count      (rd_cap_count)
  );

  sfr_fabric_cap #(
    .NUM_HEADS (NUM_HEADS),
    .CAP       (HEAD_SHARED_CAP)
  ) u_shared_cap (
    .clk        (clk),
    .rst_n      (rst_n),
    .take_valid (wr_grant_shared),
    .take_head  (wr_grant_req.tag.head),
    .drop_valid (wr_retire_other),
    .drop_head  (wr_retire_id[HEAD_W-1:0]),
    .room       (shared_room),
    .count      (shared_cap_count)
  );

  sfr_fabric_cap #(
    .NUM_HEADS (NUM_HEADS),
    .CAP       (HEAD_CUBE_CAP)
  ) u_cube_cap (
    .clk        (clk),
    .rst_n      (rst_n),
    .take_valid (wr_grant_valid && wr_grant_pass && (wr_grant_client == CLIENT_CUBE)),
    .take_head  (wr_grant_req.tag.head),
    .drop_valid (wr_retire_cube),
    .drop_head  (wr_retire_id[HEAD_W-1:0]),
    .room       (cube_room),
    .count      (cube_cap_count)
  );

  // Response limit, and heads stopped by it until nothing of theirs is outstanding
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resp_limit_q <= RESP_LIMIT_W'(RESP_LIMIT_RESET);
      stopped_q    <= '0;
    end else begin
      resp_limit_q <= ctrl_sup.resp_limit;
      for (int head = 0; head < NUM_HEADS; head++) begin
        if (resp_late[head]) begin
          stopped_q[head] <= 1'b1;
        end else if (!head_busy[head]) begin
          stopped_q[head] <= 1'b0;
        end
      end
    end
  end

  // Write data in grant order
  sfr_fabric_wdata #(
    .LOCAL_DEPTH(LOCAL_DEPTH)
  ) u_wdata (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .arb_wdata_grant_valid  (wr_grant_valid),
    .arb_wdata_grant_client (wr_grant_client),
    .arb_wdata_grant_pass   (wr_grant_pass),
    .arb_wdata_grant_len    (wr_grant_req.len),
    .wdata_arb_order_ready  (wr_order_in_ready),
    .wdata_arb_cube_queued  (cube_data_queued),
    .client_wdata_valid     (client_fabric_wdat_valid),
    .wdata_client_ready     (client_fabric_wdat_ready),
    .client_wdata           (client_fabric_wdat),
    .wdata_local_drop_done  (drop_done),
    .m_axi_wdata            (m_axi_wdata),
    .m_axi_wstrb            (m_axi_wstrb),
    .m_axi_wlast            (m_axi_wlast),
    .m_axi_wvalid           (m_axi_wvalid),
    .m_axi_wready           (m_axi_wready),
    .wdata_client_room      (client_wr_room),
    .wdata_drop_take        (drop_take),
    .wdata_drop_last        (drop_last),
    .wdata_w_take           (w_take),
    .wdata_w_last           (w_last),
    .wdata_front_client     (wr_order_front_client)
  );

  // Responses and local completions
  sfr_fabric_resp #(
    .NUM_HEADS   (NUM_HEADS),
    .LOCAL_DEPTH (LOCAL_DEPTH)
  ) u_resp (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .resp_limit                (resp_limit_q),
    .head_stopped              (stopped_q),
    .arb_resp_rd_valid         (rd_grant_valid),
    .arb_resp_rd_pass          (rd_grant_pass),
    .arb_resp_rd_id            (ar_in.id),
    .arb_resp_rd_slot          (rd_grant_req.tag.slot),
    .arb_resp_rd_len           (rd_grant_req.len),
    .arb_resp_wr_valid         (wr_grant_valid),
    .arb_resp_wr_pass          (wr_grant_pass),
    .arb_resp_wr_id            (aw_in.id),
    .arb_resp_wr_slot          (wr_grant_req.tag.slot),
    .arb_resp_wr_len           (wr_grant_req.len),
    .wdata_resp_drop_done      (drop_done),
    .resp_arb_rd_local_room    (rd_local_room),
    .resp_arb_wr_local_room    (wr_local_room),
    .resp_arb_rd_poison        (rd_poison),
    .resp_arb_wr_poison        (wr_poison),
    .m_axi_bid                 (m_axi_bid),
    .m_axi_bresp               (m_axi_bresp),
    .m_axi_bvalid              (m_axi_bvalid),
    .m_axi_bready              (m_axi_bready),
    .m_axi_rid                 (m_axi_rid),
    .m_axi_rdata               (m_axi_rdata),
    .m_axi_rresp               (m_axi_rresp),
    .m_axi_rlast               (m_axi_rlast),
    .m_axi_rvalid              (m_axi_rvalid),
    .m_axi_rready              (m_axi_rready),
    .fabric_client_rdat_valid  (fabric_client_rdat_valid),
    .fabric_client_rdat        (fabric_client_rdat),
    .fabric_client_bresp_valid (fabric_client_bresp_valid),
    .fabric_client_bresp       (fabric_client_bresp),
    .resp_rd_retire            (rd_retire),
    .resp_rd_retire_id         (rd_retire_id),
    .resp_wr_retire            (wr_retire),
    .resp_wr_retire_id         (wr_retire_id),
    .resp_rd_done_valid        (rd_done_valid),
    .resp_rd_done_head         (rd_done_head),
    .resp_rd_done_slot         (rd_done_slot),
    .resp_wr_done_valid        (wr_done_valid),
    .resp_wr_done_head         (wr_done_head),
    .resp_wr_done_slot         (wr_done_slot),
    .resp_bus_error            (bus_error),
    .resp_late                 (resp_late),
    .resp_head_busy            (head_busy),
    .resp_rd_outstanding       (rd_id_count),
    .resp_wr_outstanding       (wr_id_count),
    .resp_r1_valid             (r1_valid_q),
    .resp_r1_last              (r1_last_q),
    .resp_r1_known             (r1_known),
    .resp_b1_valid             (b1_valid_q),
    .resp_b1_known             (b1_known)
  );

  // Outstanding transactions per head and slot. A take enters the count one edge late, from a
  // register, so that no adder lies on the path from a client's request, and the busy bit adds
  // the cycle's takes itself to stay set from the cycle after the take.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else begin
      taken_q <= client_accept;
    end
  end

  always_ff @(posedge clk) begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (client_accept[client]) begin
        taken_head_q[client] <= client_fabric_req[client].tag.head;
        taken_slot_q[client] <= client_fabric_req[client].tag.slot;
      end
    end
  end

  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        busy_count_next[head][slot] = busy_count_q[head][slot];
        take_hit[head][slot]        = 1'b0;
        for (int client = 0; client < NUM_CLIENTS; client++) begin
          if (taken_q[client] && (taken_head_q[client] == HEAD_W'(head))
              && (taken_slot_q[client] == 1'(slot))) begin
            busy_count_next[head][slot] = busy_count_next[head][slot] + 1'b1;
          end
          if (client_accept[client] && (client_fabric_req[client].tag.head == HEAD_W'(head))
              && (client_fabric_req[client].tag.slot == 1'(slot))) begin
            take_hit[head][slot] = 1'b1;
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
          busy_q[head][slot] <= (busy_count_next[head][slot] != '0) || take_hit[head][slot];
        end
      end
    end
  end

  assign fabric_sched_busy = busy_q;

  // Error events per head
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      evt_next[head] = '0;
      evt_next[head].bus_error = bus_error[head];
      evt_next[head].resp_late = resp_late[head];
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

  // Fields read only in part
  logic unused_ok;
  assign unused_ok = ^{ctrl_sup.weight_range, ctrl_sup.weight_doppler,
                       ctrl_sup.weight_angle, ctrl_sup.stream_bucket_rate,
                       ctrl_sup.stream_bucket_depth, ctrl_sup.stream_bucket_enable,
                       ctrl_sup.job_bucket_rate, ctrl_sup.job_bucket_depth,
                       ctrl_sup.job_bucket_enable, client_wr_room, drop_take, drop_last, w_take,
                       w_last, wr_order_front_client, r1_valid_q, r1_last_q, r1_known, b1_valid_q,
                       b1_known, rd_cap_count, shared_cap_count, cube_cap_count, rd_id_count,
                       wr_id_count, rd_retire_id, rd_held, shared_held, cube_held};

endmodule
