// Memory fabric assertions

module sfr_fabric_checker
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS     = NUM_HEADS_MAX,
  localparam int NUM_IDS       = 1 << AXI_ID_W,
  localparam int READ_CAP_W    = $clog2(HEAD_READ_CAP + 1),
  localparam int SHARED_CAP_W  = $clog2(HEAD_SHARED_CAP + 1),
  localparam int CUBE_CAP_W    = $clog2(HEAD_CUBE_CAP + 1),
  localparam int RD_ID_COUNT_W = $clog2(HEAD_READ_CAP + 1),
  localparam int WR_ID_COUNT_W = $clog2(8 + 1),
  localparam int READ_HELD_W   = $clog2(HEAD_READ_CAP + 7),
  localparam int SHARED_HELD_W = $clog2(HEAD_SHARED_CAP + 7),
  localparam int CUBE_HELD_W   = $clog2(HEAD_CUBE_CAP + 4)
) (
  input logic                                  clk,
  input logic                                  rst_n,
  input logic          [NUM_CLIENTS-1:0]       client_fabric_req_valid,
  input logic          [NUM_CLIENTS-1:0]       client_fabric_req_ready,
  input sfr_mem_req_t  [NUM_CLIENTS-1:0]       client_fabric_req,
  input logic          [NUM_CLIENTS-1:0]       client_fabric_wdat_valid,
  input logic          [NUM_CLIENTS-1:0]       client_fabric_wdat_ready,
  input sfr_mem_wdat_t [NUM_CLIENTS-1:0]       client_fabric_wdat,
  input logic          [NUM_CLIENTS-1:0]       fabric_client_rdat_valid,
  input logic          [NUM_CLIENTS-1:0]       fabric_client_bresp_valid,
  input logic [AXI_ID_W-1:0]                   m_axi_awid,
  input logic [AXI_ADDR_W-1:0]                 m_axi_awaddr,
  input logic [AXI_LEN_W-1:0]                  m_axi_awlen,
  input logic                                  m_axi_awvalid,
  input logic                                  m_axi_awready,
  input logic [AXI_DATA_W-1:0]                 m_axi_wdata,
  input logic [AXI_STRB_W-1:0]                 m_axi_wstrb,
  input logic                                  m_axi_wlast,
  input logic                                  m_axi_wvalid,
  input logic                                  m_axi_wready,
  input logic [AXI_ID_W-1:0]                   m_axi_arid,
  input logic [AXI_ADDR_W-1:0]                 m_axi_araddr,
  input logic [AXI_LEN_W-1:0]                  m_axi_arlen,
  input logic                                  m_axi_arvalid,
  input logic                                  m_axi_arready,
  input logic                                  m_axi_rvalid,
  input logic                                  m_axi_rlast,
  input logic [AXI_ID_W-1:0]                   m_axi_rid,
  input logic                                  m_axi_bvalid,
  input logic [AXI_ID_W-1:0]                   m_axi_bid,
  input logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0]  window_base,
  input logic [NUM_HEADS-1:0][AXI_ADDR_W:0]    window_end_q,
  input logic [5:0]                            rd_count_q,
  input logic [5:0]                            wr_count_q,
  input logic [5:0]                            others_count_q,
  input logic                                  wr_grant_valid,
  input logic                                  wr_grant_pass,
  input logic [1:0]                            wr_grant_client,
  input logic          [NUM_CLIENTS-1:0]       client_wr_room,
  input logic          [NUM_CLIENTS-1:0]       drop_take,
  input logic          [NUM_CLIENTS-1:0]       drop_last,
  input logic                                  wr_order_in_ready,
  input logic                                  w_take,
  input logic                                  w_last,
  input logic [1:0]                            wr_order_front_client,
  input logic                                  r1_valid_q,
  input logic                                  r1_last_q,
  input logic                                  r1_known,
  input logic                                  b1_valid_q,
  input logic                                  b1_known,
  input logic                                  rd_grant_valid,
  input logic                                  rd_grant_pass,
  input sfr_mem_req_t                          rd_grant_req,
  input sfr_mem_req_t                          wr_grant_req,
  input logic [NUM_HEADS-1:0]                  stopped_q,
  input logic [NUM_HEADS-1:0]                  rd_room,
  input logic [NUM_HEADS-1:0]                  shared_room,
  input logic [NUM_HEADS-1:0]                  cube_room,
  input logic [NUM_HEADS-1:0][READ_CAP_W-1:0]  rd_cap_count,
  input logic [NUM_HEADS-1:0][SHARED_CAP_W-1:0] shared_cap_count,
  input logic [NUM_HEADS-1:0][CUBE_CAP_W-1:0]  cube_cap_count,
  input logic [NUM_IDS-1:0][RD_ID_COUNT_W-1:0] rd_id_count,
  input logic [NUM_IDS-1:0][WR_ID_COUNT_W-1:0] wr_id_count,
  input logic          [NUM_CLIENTS-1:0]       client_fabric_req_write,
  input logic          [NUM_CLIENTS-1:0]       port_room,
  input logic          [NUM_CLIENTS-1:0]       port_valid_s3,
  input logic          [NUM_CLIENTS-1:0]       port_write_s3,
  input logic          [NUM_CLIENTS-1:0]       port_issue_s3,
  input sfr_mem_req_t  [NUM_CLIENTS-1:0]       port_req_s3,
  input logic          [NUM_CLIENTS-1:0]       arb_port_pop,
  input logic [NUM_HEADS-1:0][READ_HELD_W-1:0]   rd_held,
  input logic [NUM_HEADS-1:0][SHARED_HELD_W-1:0] shared_held,
  input logic [NUM_HEADS-1:0][CUBE_HELD_W-1:0]   cube_held,
  input logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]     fabric_sched_busy,
  input logic                                  rd_done_valid,
  input logic [HEAD_W-1:0]                     rd_done_head,
  input logic                                  rd_done_slot,
  input logic                                  wr_done_valid,
  input logic [HEAD_W-1:0]                     wr_done_head,
  input logic                                  wr_done_slot
);

  // Whole burst inside the window of the head in its ID, within one 4 KB page, from a
  // client that issues that direction
  function automatic logic burst_allowed(input logic write,
                                         input logic [AXI_ID_W-1:0] id,
                                         input logic [AXI_ADDR_W-1:0] addr,
                                         input logic [AXI_LEN_W-1:0] len);
    logic [AXI_ADDR_W:0] burst_end;
    logic [HEAD_W-1:0]   head;
    logic [1:0]          client;
    {client, head} = id;
    if (write && (client == CLIENT_ANGLE)) return 1'b0;
    if (!write && ((client == CLIENT_CUBE) || (client == CLIENT_OUTPUT))) return 1'b0;
    burst_end = {1'b0, addr} + (((AXI_ADDR_W + 1)'(len) + 1'b1) << 5);
    if (32'(head) >= NUM_HEADS) return 1'b0;
    if (len > AXI_LEN_W'(BURST_BEATS_MAX - 1)) return 1'b0;
    if ((32'(addr[11:5]) + 32'(len)) > 127) return 1'b0;
    return (addr >= window_base[head]) && (burst_end <= window_end_q[head]);
  endfunction

  default clocking cb @(posedge clk);
  endclocking

  // Assertions sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  // AXI channels hold while stalled
  a_aw_hold: assert property (m_axi_awvalid && !m_axi_awready
                              |=> m_axi_awvalid && $stable({m_axi_awid, m_axi_awaddr, m_axi_awlen}));
  a_ar_hold: assert property (m_axi_arvalid && !m_axi_arready
                              |=> m_axi_arvalid && $stable({m_axi_arid, m_axi_araddr, m_axi_arlen}));
  a_w_hold:  assert property (m_axi_wvalid && !m_axi_wready
                              |=> m_axi_wvalid && $stable({m_axi_wdata, m_axi_wstrb, m_axi_wlast}));

  // No transaction leaves its head's window
  a_aw_window: assert property (m_axi_awvalid |-> burst_allowed(1'b1, m_axi_awid, m_axi_awaddr, m_axi_awlen));
  a_ar_window: assert property (m_axi_arvalid |-> burst_allowed(1'b0, m_axi_arid, m_axi_araddr, m_axi_arlen));

  // Outstanding limits
  a_reads_limit:  assert property (rd_count_q <= 6'(AXI_OUTSTANDING));
  a_writes_limit: assert property (wr_count_q <= 6'(AXI_OUTSTANDING));
  a_others_limit: assert property (others_count_q <= 6'd8);

  // Write order queue never overflows
  a_wr_order_room: assert property (wr_grant_valid && wr_grant_pass |-> wr_order_in_ready);
  a_client_wr_room: assert property (wr_grant_valid |-> client_wr_room[wr_grant_client]);

  // Responses belong to outstanding transactions
  a_r_known: assert property (r1_valid_q && r1_last_q |-> r1_known);
  a_b_known: assert property (b1_valid_q |-> b1_known);

  // One client on each shared response bus
  a_rdat_one:  assert property ($onehot0(fabric_client_rdat_valid));
  a_bresp_one: assert property ($onehot0(fabric_client_bresp_valid));

  // Client rules: requests hold while waiting, beats end where the burst ends
  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client
    a_req_hold: assert property (client_fabric_req_valid[client] && !client_fabric_req_ready[client]
                                 |=> client_fabric_req_valid[client]
                                     && $stable(client_fabric_req[client]));
    a_req_aligned: assert property (client_fabric_req_valid[client]
                                    |-> (client_fabric_req[client].addr[4:0] == '0));
  end

  a_wlast_match: assert property (w_take |-> client_fabric_wdat[wr_order_front_client].last == w_last);
  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_drop
    a_drop_last_match: assert property (drop_take[client]
                                        |-> client_fabric_wdat[client].last == drop_last[client]);
  end

  // Per-head caps: within the cap, room as registered, and equal to the outstanding
  // transactions of the head's IDs
  logic [6:0] shared_sum;

  always_comb begin
    shared_sum = '0;
    for (int head = 0; head < NUM_HEADS; head++) begin
      shared_sum = shared_sum + 7'(shared_cap_count[head]);
    end
  end

  a_shared_sum: assert property (7'(others_count_q) == shared_sum);

  for (genvar head = 0; head < NUM_HEADS; head++) begin : g_head
    a_read_cap:   assert property (rd_cap_count[head] <= READ_CAP_W'(HEAD_READ_CAP));
    a_shared_cap: assert property (shared_cap_count[head] <= SHARED_CAP_W'(HEAD_SHARED_CAP));
    a_cube_cap:   assert property (cube_cap_count[head] <= CUBE_CAP_W'(HEAD_CUBE_CAP));
    a_read_room:   assert property (rd_room[head] == (rd_cap_count[head] < READ_CAP_W'(HEAD_READ_CAP)));
    a_shared_room: assert property (shared_room[head]
                                    == (shared_cap_count[head] < SHARED_CAP_W'(HEAD_SHARED_CAP)));
    a_cube_room:   assert property (cube_room[head] == (cube_cap_count[head] < CUBE_CAP_W'(HEAD_CUBE_CAP)));
    a_read_ids:   assert property (32'(rd_cap_count[head])
                                   == 32'(rd_id_count[{CLIENT_DOPPLER, 2'(head)}])
                                    + 32'(rd_id_count[{CLIENT_ANGLE, 2'(head)}]));
    a_shared_ids: assert property (32'(shared_cap_count[head])
                                   == 32'(wr_id_count[{CLIENT_DOPPLER, 2'(head)}])
                                    + 32'(wr_id_count[{CLIENT_OUTPUT, 2'(head)}]));
    a_cube_ids:   assert property (32'(cube_cap_count[head]) == 32'(wr_id_count[{CLIENT_CUBE, 2'(head)}]));

    // A stopped head issues nothing on AXI
    a_stopped_read:  assert property (rd_grant_valid && rd_grant_pass
                                      && (rd_grant_req.tag.head == HEAD_W'(head)) |-> !stopped_q[head]);
    a_stopped_write: assert property (wr_grant_valid && wr_grant_pass
                                      && (wr_grant_req.tag.head == HEAD_W'(head)) |-> !stopped_q[head]);
  end

  // Room from the port's take: a request the fabric has taken never waits for its head's cap
  localparam int POOL_READ   = 0;
  localparam int POOL_SHARED = 1;
  localparam int POOL_CUBE   = 2;

  typedef struct {
    int pool;
    int head;
    bit forced;
  } taken_t;

  function automatic int pool_of(input int client, input logic write);
    if (client == int'(CLIENT_CUBE)) return POOL_CUBE;
    return write ? POOL_SHARED : POOL_READ;
  endfunction

  function automatic int cap_of(input int pool);
    return (pool == POOL_READ) ? HEAD_READ_CAP : (pool == POOL_SHARED) ? HEAD_SHARED_CAP
                                                                       : HEAD_CUBE_CAP;
  endfunction

  function automatic int held_of(input int pool, input int head);
    return (pool == POOL_READ) ? int'(rd_held[head]) : (pool == POOL_SHARED) ? int'(shared_held[head])
                                                                             : int'(cube_held[head]);
  endfunction

  function automatic int cap_count_of(input int pool, input int head);
    return (pool == POOL_READ) ? int'(rd_cap_count[head])
         : (pool == POOL_SHARED) ? int'(shared_cap_count[head]) : int'(cube_cap_count[head]);
  endfunction

  function automatic bit cap_room_of(input int pool, input int head);
    return (pool == POOL_READ) ? rd_room[head] : (pool == POOL_SHARED) ? shared_room[head]
                                                                       : cube_room[head];
  endfunction

  taken_t ports_q [NUM_CLIENTS][$];
  int     in_ports [3][NUM_HEADS];
  int     forced [3][NUM_HEADS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int client = 0; client < NUM_CLIENTS; client++) ports_q[client].delete();
      for (int pool = 0; pool < 3; pool++) begin
        for (int head = 0; head < NUM_HEADS; head++) begin
          in_ports[pool][head] = 0;
          forced[pool][head]   = 0;
        end
      end
    end else begin
      int offered [3][NUM_HEADS];
      for (int pool = 0; pool < 3; pool++) begin
        for (int head = 0; head < NUM_HEADS; head++) offered[pool][head] = 0;
      end

      // Requests offered with room in this cycle, taken or not, each hold a unit of their pool
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        int head;
        head = int'(client_fabric_req[client].tag.head);
        if (client_fabric_req_valid[client] && port_room[client] && (head < NUM_HEADS)
            && !stopped_q[head]) begin
          offered[pool_of(client, client_fabric_req_write[client])][head]++;
        end
      end

      // Held counts against the outstanding transactions and the requests in the ports, as they
      // stand before this cycle's takes and grants
      for (int pool = 0; pool < 3; pool++) begin
        for (int head = 0; head < NUM_HEADS; head++) begin
          a_held_count : assert (held_of(pool, head) == cap_count_of(pool, head) + in_ports[pool][head])
          else $error("pool %0d head %0d holds %0d, %0d outstanding and %0d in the ports", pool,
                      head, held_of(pool, head), cap_count_of(pool, head), in_ports[pool][head]);
          a_held_cap : assert (held_of(pool, head) - forced[pool][head] + offered[pool][head]
                               <= cap_of(pool))
          else $error("pool %0d head %0d: %0d held and %0d offered with room against a cap of %0d",
                      pool, head, held_of(pool, head) - forced[pool][head], offered[pool][head],
                      cap_of(pool));
        end
      end

      for (int client = 0; client < NUM_CLIENTS; client++) begin
        int head;
        int pool;
        head = int'(client_fabric_req[client].tag.head);
        pool = pool_of(client, client_fabric_req_write[client]);

        // The cap at the grant never hides a request that has passed its checks
        if (port_valid_s3[client] && port_issue_s3[client]
            && (int'(port_req_s3[client].tag.head) < NUM_HEADS)) begin
          a_cap_never_waits : assert (cap_room_of(pool_of(client, port_write_s3[client]),
                                                  int'(port_req_s3[client].tag.head)))
          else $error("client %0d request of head %0d waits for its cap at the grant", client,
                      port_req_s3[client].tag.head);
        end

        // Requests leave the ports at their grant, in order
        if (arb_port_pop[client] && (ports_q[client].size() != 0)) begin
          taken_t gone;
          gone = ports_q[client].pop_front();
          if (gone.head >= 0) begin
            in_ports[gone.pool][gone.head]--;
            if (gone.forced) forced[gone.pool][gone.head]--;
          end
        end
        if (client_fabric_req_valid[client] && client_fabric_req_ready[client]) begin
          taken_t one;
          one.pool   = pool;
          one.head   = (head < NUM_HEADS) ? head : -1;
          one.forced = (head < NUM_HEADS) && stopped_q[head];
          ports_q[client].push_back(one);
          if (one.head >= 0) begin
            in_ports[pool][head]++;
            if (one.forced) forced[pool][head]++;
          end
        end
      end
    end
  end

  // Outstanding work per slot: transactions taken at the client ports up to the last edge and
  // not yet completed to their client
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][8:0] outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      for (int head = 0; head < NUM_HEADS; head++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          logic [8:0] count;
          count = outstanding_q[head][slot];
          for (int client = 0; client < NUM_CLIENTS; client++) begin
            if (client_fabric_req_valid[client] && client_fabric_req_ready[client]
                && (client_fabric_req[client].tag.head == HEAD_W'(head))
                && (client_fabric_req[client].tag.slot == 1'(slot))) begin
              count = count + 1'b1;
            end
          end
          if (rd_done_valid && (rd_done_head == HEAD_W'(head)) && (rd_done_slot == 1'(slot))) begin
            count = count - 1'b1;
          end
          if (wr_done_valid && (wr_done_head == HEAD_W'(head)) && (wr_done_slot == 1'(slot))) begin
            count = count - 1'b1;
          end
          outstanding_q[head][slot] <= count;
        end
      end
    end
  end

  // The scheduler never sees a slot idle while a transaction of it is taken or outstanding, and
  // sees it busy only then
  for (genvar head = 0; head < NUM_HEADS; head++) begin : g_busy_head
    for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_busy_slot
      a_busy_held:  assert property ((outstanding_q[head][slot] != '0) |-> fabric_sched_busy[head][slot]);
      a_busy_clear: assert property ((outstanding_q[head][slot] == '0) |-> !fabric_sched_busy[head][slot]);

      // Completions never outnumber takes
      a_busy_count: assert property (!outstanding_q[head][slot][8]);
    end
  end

  logic unused_ok;
  assign unused_ok = ^{client_fabric_wdat_valid, client_fabric_wdat_ready, m_axi_rvalid, m_axi_rlast,
                       m_axi_rid, m_axi_bvalid, m_axi_bid};

endmodule

bind sfr_fabric sfr_fabric_checker #(
  .NUM_HEADS (NUM_HEADS)
) u_sfr_fabric_checker (
  .clk                       (clk),
  .rst_n                     (rst_n),
  .client_fabric_req_valid   (client_fabric_req_valid),
  .client_fabric_req_ready   (client_fabric_req_ready),
  .client_fabric_req         (client_fabric_req),
  .client_fabric_wdat_valid  (client_fabric_wdat_valid),
  .client_fabric_wdat_ready  (client_fabric_wdat_ready),
  .client_fabric_wdat        (client_fabric_wdat),
  .fabric_client_rdat_valid  (fabric_client_rdat_valid),
  .fabric_client_bresp_valid (fabric_client_bresp_valid),
  .m_axi_awid                (m_axi_awid),
  .m_axi_awaddr              (m_axi_awaddr),
  .m_axi_awlen               (m_axi_awlen),
  .m_axi_awvalid             (m_axi_awvalid),
  .m_axi_awready             (m_axi_awready),
  .m_axi_wdata               (m_axi_wdata),
  .m_axi_wstrb               (m_axi_wstrb),
  .m_axi_wlast               (m_axi_wlast),
  .m_axi_wvalid              (m_axi_wvalid),
  .m_axi_wready              (m_axi_wready),
  .m_axi_arid                (m_axi_arid),
  .m_axi_araddr              (m_axi_araddr),
  .m_axi_arlen               (m_axi_arlen),
  .m_axi_arvalid             (m_axi_arvalid),
  .m_axi_arready             (m_axi_arready),
  .m_axi_rvalid              (m_axi_rvalid),
  .m_axi_rlast               (m_axi_rlast),
  .m_axi_rid                 (m_axi_rid),
  .m_axi_bvalid              (m_axi_bvalid),
  .m_axi_bid                 (m_axi_bid),
  .window_base               (window_base),
  .window_end_q              (window_end_q),
  .rd_count_q                (rd_count_q),
  .wr_count_q                (wr_count_q),
  .others_count_q            (others_count_q),
  .wr_grant_valid            (wr_grant_valid),
  .wr_order_in_ready         (wr_order_in_ready),
  .wr_grant_pass             (wr_grant_pass),
  .wr_grant_client           (wr_grant_client),
  .client_wr_room            (client_wr_room),
  .drop_take                 (drop_take),
  .drop_last                 (drop_last),
  .w_take                    (w_take),
  .w_last                    (w_last),
  .wr_order_front_client     (wr_order_front_client),
  .r1_valid_q                (r1_valid_q),
  .r1_last_q                 (r1_last_q),
  .r1_known                  (r1_known),
  .b1_valid_q                (b1_valid_q),
  .b1_known                  (b1_known),
  .rd_grant_valid            (rd_grant_valid),
  .rd_grant_pass             (rd_grant_pass),
  .rd_grant_req              (rd_grant_req),
  .wr_grant_req              (wr_grant_req),
  .stopped_q                 (stopped_q),
  .rd_room                   (rd_room),
  .shared_room               (shared_room),
  .cube_room                 (cube_room),
  .rd_cap_count              (rd_cap_count),
  .shared_cap_count          (shared_cap_count),
  .cube_cap_count            (cube_cap_count),
  .rd_id_count               (rd_id_count),
  .wr_id_count               (wr_id_count),
  .client_fabric_req_write   (client_fabric_req_write),
  .port_room                 (port_room),
  .port_valid_s3             (port_valid_s3),
  .port_write_s3             (port_write_s3),
  .port_issue_s3             (port_issue_s3),
  .port_req_s3               (port_req_s3),
  .arb_port_pop              (arb_port_pop),
  .rd_held                   (rd_held),
  .shared_held               (shared_held),
  .cube_held                 (cube_held),
  .fabric_sched_busy         (fabric_sched_busy),
  .rd_done_valid             (rd_done_valid),
  .rd_done_head              (rd_done_head),
  .rd_done_slot              (rd_done_slot),
  .wr_done_valid             (wr_done_valid),
  .wr_done_head              (wr_done_head),
  .wr_done_slot              (wr_done_slot)
);
