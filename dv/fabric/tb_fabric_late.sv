// Memory fabric per-head caps and response limit

module tb_fabric_late;
  import sfr_pkg::*;

  localparam int NUM_HEADS = 4;
  localparam int NUM_IDS = 1 << AXI_ID_W;
  localparam int MEM_LATENCY = 12;
  localparam int LIMIT = 300;
  localparam int SHARED_CAP = 4;
  localparam int READ_CAP = 16;
  localparam int CUBE_CAP = 6;
  localparam int RESET_LIMIT = 4096;
  localparam logic [AXI_ADDR_W-1:0] WINDOW_SIZE = 40'h10_0000;

  // Expected completion of one request
  typedef enum int {
    ERR_NONE   = 0,
    ERR_SET    = 1,
    ERR_ANY    = 2
  } err_e;

  typedef struct {
    logic        write;
    int unsigned head;
    int unsigned len;
    int unsigned slot;
    err_e        err;
  } creq_t;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
    longint unsigned       due;
  } txn_t;

  logic clk;
  logic rst_n;

  // Fabric ports
  sfr_sup_cfg_t                                  ctrl_sup;
  logic          [NUM_CLIENTS-1:0]               req_valid;
  logic          [NUM_CLIENTS-1:0]               req_ready;
  logic          [NUM_CLIENTS-1:0]               req_write;
  sfr_mem_req_t  [NUM_CLIENTS-1:0]               req;
  logic          [NUM_CLIENTS-1:0]               wdat_valid;
  logic          [NUM_CLIENTS-1:0]               wdat_ready;
  sfr_mem_wdat_t [NUM_CLIENTS-1:0]               wdat;
  logic          [NUM_CLIENTS-1:0]               rdat_valid;
  sfr_mem_rdat_t                                 rdat;
  logic          [NUM_CLIENTS-1:0]               bresp_valid;
  sfr_mem_bresp_t                                bresp;
  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0]  busy;
  sfr_head_evt_t [NUM_HEADS-1:0]                 evt;
  logic          [NUM_HEADS-1:0]                 stream_open;
  logic          [NUM_HEADS-1:0]                 doppler_rd_room;
  logic          [NUM_HEADS-1:0]                 doppler_wr_room;
  logic          [NUM_CLIENTS-1:0]               req_valid_dut;
  logic                                          doppler_room;
  bit                                            doppler_by_room;

  logic [AXI_ID_W-1:0]   awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0]  awlen;
  logic [2:0]            awsize;
  logic [1:0]            awburst;
  logic [3:0]            awcache;
  logic [2:0]            awprot;
  logic                  awvalid;
  logic                  awready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic                  wlast;
  logic                  wvalid;
  logic                  wready;
  logic [AXI_ID_W-1:0]   bid;
  logic [1:0]            bresp_code;
  logic                  bvalid;
  logic                  bready;
  logic [AXI_ID_W-1:0]   arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0]  arlen;
  logic [2:0]            arsize;
  logic [1:0]            arburst;
  logic [3:0]            arcache;
  logic [2:0]            arprot;
  logic                  arvalid;
  logic                  arready;
  logic [AXI_ID_W-1:0]   rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [1:0]            rresp;
  logic                  rlast;
  logic                  rvalid;
  logic                  rready;

  // Memory model state
  txn_t            aw_wait [$];
  int unsigned     w_lasts;
  txn_t            b_queue [NUM_IDS][$];
  txn_t            r_queue [NUM_IDS][$];
  int              b_allow [NUM_IDS];
  int              r_pause [NUM_IDS];
  int              r_allow [NUM_IDS];
  logic [1:0]      b_code [NUM_IDS];
  txn_t            r_current;
  bit              r_busy;
  int unsigned     r_beat;
  int unsigned     aw_count [NUM_IDS];
  int unsigned     ar_count [NUM_IDS];
  longint unsigned aw_first [NUM_IDS];
  longint unsigned ar_first [NUM_IDS];
  int unsigned     run_cycles;

  // Clients and scoreboard
  creq_t                 offer_q [NUM_CLIENTS][$];
  creq_t                 pending [NUM_CLIENTS];
  creq_t                 expect_rd [NUM_CLIENTS][NUM_HEADS][$];
  creq_t                 expect_wr [NUM_CLIENTS][NUM_HEADS][$];
  int unsigned           rd_beat [NUM_CLIENTS][NUM_HEADS];
  sfr_mem_wdat_t         wbeat_q [NUM_CLIENTS][$];
  logic [AXI_ADDR_W-1:0] alloc [NUM_HEADS];
  logic [AXI_ADDR_W-1:0] pending_alloc;
  int unsigned           done_count [NUM_CLIENTS][NUM_HEADS];
  int unsigned           err_count [NUM_CLIENTS][NUM_HEADS];
  int unsigned           err_beats [NUM_CLIENTS][NUM_HEADS];

  // Monitors
  longint unsigned cycle;
  int              shared_out [NUM_HEADS];
  int              read_out [NUM_HEADS];
  int              shared_max [NUM_HEADS];
  int              read_max [NUM_HEADS];
  int unsigned     late_events [NUM_HEADS];
  longint unsigned late_cycle [NUM_HEADS];
  int unsigned     bus_events [NUM_HEADS];
  int unsigned     firewall_events [NUM_HEADS];
  int unsigned     doppler_wait;
  int unsigned     doppler_wait_max;

  // Named checks and their failures
  int unsigned check_fail [string];
  int unsigned check_runs [string];

  function automatic void check(input string name, input bit ok, input string detail);
    if (!check_runs.exists(name)) begin
      check_runs[name] = 0;
      check_fail[name] = 0;
    end
    check_runs[name]++;
    if (!ok) begin
      if (check_fail[name] < 5) $display("ERROR: [%s] cycle %0d: %s", name, cycle, detail);
      check_fail[name]++;
    end
  endfunction

  function automatic logic [AXI_ID_W-1:0] id_of(input int client, input int unsigned head);
    return {2'(client), 2'(head)};
  endfunction

  function automatic logic [AXI_DATA_W-1:0] pattern(input logic [AXI_ADDR_W-1:0] addr);
    return {8{addr[31:0] ^ 32'hA5A5_0000}};
  endfunction

  sfr_fabric #(
    .NUM_HEADS (NUM_HEADS)
  ) u_dut (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ctrl_sup                  (ctrl_sup),
    .client_fabric_req_valid   (req_valid_dut),
    .client_fabric_req_ready   (req_ready),
    .client_fabric_req_write   (req_write),
    .client_fabric_req         (req),
    .client_fabric_wdat_valid  (wdat_valid),
    .client_fabric_wdat_ready  (wdat_ready),
    .client_fabric_wdat        (wdat),
    .fabric_client_rdat_valid  (rdat_valid),
    .fabric_client_rdat        (rdat),
    .fabric_client_bresp_valid (bresp_valid),
    .fabric_client_bresp       (bresp),
    .fabric_sched_busy         (busy),
    .fabric_ctrl_evt           (evt),
    .cube_fabric_stream_take   ('0),
    .cube_fabric_stream_len    ('0),
    .fabric_cube_stream_open   (stream_open),
    .fabric_doppler_rd_room    (doppler_rd_room),
    .fabric_doppler_wr_room    (doppler_wr_room),
    .m_axi_awid                (awid),
    .m_axi_awaddr              (awaddr),
    .m_axi_awlen               (awlen),
    .m_axi_awsize              (awsize),
    .m_axi_awburst             (awburst),
    .m_axi_awcache             (awcache),
    .m_axi_awprot              (awprot),
    .m_axi_awvalid             (awvalid),
    .m_axi_awready             (awready),
    .m_axi_wdata               (wdata),
    .m_axi_wstrb               (wstrb),
    .m_axi_wlast               (wlast),
    .m_axi_wvalid              (wvalid),
    .m_axi_wready              (wready),
    .m_axi_bid                 (bid),
    .m_axi_bresp               (bresp_code),
    .m_axi_bvalid              (bvalid),
    .m_axi_bready              (bready),
    .m_axi_arid                (arid),
    .m_axi_araddr              (araddr),
    .m_axi_arlen               (arlen),
    .m_axi_arsize              (arsize),
    .m_axi_arburst             (arburst),
    .m_axi_arcache             (arcache),
    .m_axi_arprot              (arprot),
    .m_axi_arvalid             (arvalid),
    .m_axi_arready             (arready),
    .m_axi_rid                 (rid),
    .m_axi_rdata               (rdata),
    .m_axi_rresp               (rresp),
    .m_axi_rlast               (rlast),
    .m_axi_rvalid              (rvalid),
    .m_axi_rready              (rready)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  assign awready = 1'b1;
  assign wready  = 1'b1;
  assign arready = 1'b1;
  assign req_write[CLIENT_CUBE]   = 1'b1;
  assign req_write[CLIENT_ANGLE]  = 1'b0;
  assign req_write[CLIENT_OUTPUT] = 1'b1;

  // A Doppler client that follows the room offers its request only while its head has room
  assign doppler_room = req_write[CLIENT_DOPPLER] ? doppler_wr_room[req[CLIENT_DOPPLER].tag.head]
                                                  : doppler_rd_room[req[CLIENT_DOPPLER].tag.head];

  always_comb begin
    req_valid_dut = req_valid;
    if (doppler_by_room) begin
      req_valid_dut[CLIENT_DOPPLER] = req_valid[CLIENT_DOPPLER] && doppler_room;
    end
  end

  function automatic void clear_memory();
    aw_wait.delete();
    w_lasts = 0;
    r_busy  = 1'b0;
    r_beat  = 0;
    for (int id = 0; id < NUM_IDS; id++) begin
      b_queue[id].delete();
      r_queue[id].delete();
      b_allow[id] = -1;
      r_allow[id] = -1;
      b_code[id]  = 2'b00;
      r_pause[id] = -1;
    end
  endfunction

  function automatic void clear_clients();
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      offer_q[client].delete();
      wbeat_q[client].delete();
      for (int head = 0; head < NUM_HEADS; head++) begin
        expect_rd[client][head].delete();
        expect_wr[client][head].delete();
        rd_beat[client][head] = 0;
      end
    end
    for (int head = 0; head < NUM_HEADS; head++) begin
      shared_out[head] = 0;
      read_out[head]   = 0;
    end
  endfunction

  // Memory: takes every address and beat at once, answers each ID in order after its latency
  // unless the ID is held, one B and one R burst at a time
  always @(posedge clk) begin
    if (!rst_n) begin
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      run_cycles = 0;
      clear_memory();
    end else begin
      txn_t one;
      bit   found;

      if (awvalid && awready) begin
        one.id   = awid;
        one.addr = awaddr;
        one.len  = int'(awlen);
        one.due  = 0;
        aw_wait.push_back(one);
        if (aw_count[awid] == 0) aw_first[awid] = cycle;
        aw_count[awid]++;
        if (awid[3:2] inside {CLIENT_DOPPLER, CLIENT_OUTPUT}) shared_out[awid[1:0]]++;
      end
      if (wvalid && wready && wlast) w_lasts++;
      while ((aw_wait.size() != 0) && (w_lasts != 0)) begin
        one = aw_wait.pop_front();
        one.due = cycle + MEM_LATENCY;
        b_queue[one.id].push_back(one);
        w_lasts--;
      end
      if (arvalid && arready) begin
        one.id   = arid;
        one.addr = araddr;
        one.len  = int'(arlen);
        one.due  = cycle + MEM_LATENCY;
        r_queue[arid].push_back(one);
        if (ar_count[arid] == 0) ar_first[arid] = cycle;
        ar_count[arid]++;
        if (arid[3:2] inside {CLIENT_DOPPLER, CLIENT_ANGLE}) read_out[arid[1:0]]++;
      end

      // Write responses
      run_cycles++;
      if (run_cycles > 2) check("ready_high", bready && rready, "BREADY or RREADY low out of reset");
      bvalid <= 1'b0;
      found = 1'b0;
      for (int id = 0; id < NUM_IDS; id++) begin
        if (!found && (b_queue[id].size() != 0) && (b_queue[id][0].due <= cycle)
            && (b_allow[id] != 0)) begin
          one = b_queue[id].pop_front();
          found = 1'b1;
          if (b_allow[id] > 0) b_allow[id]--;
          bvalid     <= 1'b1;
          bid        <= one.id;
          bresp_code <= b_code[id];
          if (one.id[3:2] inside {CLIENT_DOPPLER, CLIENT_OUTPUT}) shared_out[one.id[1:0]]--;
        end
      end

      // Read data, one burst at a time
      rvalid <= 1'b0;
      if (!r_busy) begin
        for (int id = 0; id < NUM_IDS; id++) begin
          if (!r_busy && (r_queue[id].size() != 0) && (r_queue[id][0].due <= cycle)
              && (r_allow[id] != 0)) begin
            r_current = r_queue[id].pop_front();
            r_busy    = 1'b1;
            r_beat    = 0;
            if (r_allow[id] > 0) r_allow[id]--;
          end
        end
      end
      if (r_busy && (r_pause[r_current.id] == int'(r_beat))) begin
        // Part of the burst delivered, the rest held
      end else if (r_busy) begin
        rvalid <= 1'b1;
        rid    <= r_current.id;
        rdata  <= pattern(r_current.addr + AXI_ADDR_W'(32 * r_beat));
        rresp  <= 2'b00;
        rlast  <= (r_beat == r_current.len);
        if (r_beat == r_current.len) begin
          r_busy = 1'b0;
          if (r_current.id[3:2] inside {CLIENT_DOPPLER, CLIENT_ANGLE}) read_out[r_current.id[1:0]]--;
        end
        r_beat++;
      end

      for (int head = 0; head < NUM_HEADS; head++) begin
        if (shared_out[head] > shared_max[head]) shared_max[head] = shared_out[head];
        if (read_out[head] > read_max[head]) read_max[head] = read_out[head];
        check("shared_cap", shared_out[head] <= SHARED_CAP,
              $sformatf("head %0d holds %0d shared write slots", head, shared_out[head]));
        check("read_cap", read_out[head] <= READ_CAP,
              $sformatf("head %0d holds %0d reads", head, read_out[head]));
      end
    end
  end

  // Clients: requests in order, write beats as the fabric pulls them, responses in order per head
  always @(posedge clk) begin
    bit withdrawn;
    cycle++;
    if (!rst_n) begin
      req_valid  <= '0;
      wdat_valid <= '0;
      clear_clients();
    end else begin
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (rdat_valid[client]) begin
          int unsigned head;
          head = int'(rdat.head);
          check("read_order", expect_rd[client][head].size() != 0,
                $sformatf("client %0d head %0d read data without request", client, head));
          if (expect_rd[client][head].size() != 0) begin
            creq_t front;
            front = expect_rd[client][head][0];
            if (rdat.err) err_beats[client][head]++;
            check("read_error_flag", (rdat.err == (front.err == ERR_SET)) || (front.err == ERR_ANY),
                  $sformatf("client %0d head %0d err %0b, expected %0d", client, head, rdat.err,
                            front.err));
            check("read_last", rdat.last == (rd_beat[client][head] == front.len),
                  $sformatf("client %0d head %0d last %0b at beat %0d of %0d", client, head,
                            rdat.last, rd_beat[client][head], front.len + 1));
            if (rdat.last) begin
              void'(expect_rd[client][head].pop_front());
              rd_beat[client][head] = 0;
              done_count[client][head]++;
              if (rdat.err) err_count[client][head]++;
            end else begin
              rd_beat[client][head]++;
            end
          end
        end
        if (bresp_valid[client]) begin
          int unsigned head;
          head = int'(bresp.head);
          check("write_order", expect_wr[client][head].size() != 0,
                $sformatf("client %0d head %0d write response without request", client, head));
          if (expect_wr[client][head].size() != 0) begin
            creq_t front;
            front = expect_wr[client][head].pop_front();
            check("write_error_flag", bresp.err == (front.err == ERR_SET),
                  $sformatf("client %0d head %0d err %0b, expected %0d", client, head, bresp.err,
                            front.err));
            done_count[client][head]++;
            if (bresp.err) err_count[client][head]++;
          end
        end

        // Write beats
        if (wdat_valid[client] && wdat_ready[client]) void'(wbeat_q[client].pop_front());

        // Requests
        if (req_valid[client] && req_ready[client]) begin
          if (pending[client].write) begin
            expect_wr[client][pending[client].head].push_back(pending[client]);
          end else begin
            expect_rd[client][pending[client].head].push_back(pending[client]);
          end
          if (pending[client].write) begin
            for (int unsigned beat = 0; beat <= pending[client].len; beat++) begin
              sfr_mem_wdat_t one;
              one.data = {8{32'(beat)}};
              one.strb = '1;
              one.last = (beat == pending[client].len);
              wbeat_q[client].push_back(one);
            end
          end
        end
        // A raised request that lost its room before the port saw it goes back to the queue
        withdrawn = 1'b0;
        if ((client == CLIENT_DOPPLER) && doppler_by_room && req_valid[client]
            && !req_valid_dut[client]) begin
          offer_q[client].push_front(pending[client]);
          alloc[pending[client].head] = pending_alloc;
          withdrawn = 1'b1;
        end
        if (!req_valid[client] || req_ready[client] || withdrawn) begin
          req_valid[client] <= 1'b0;
          if (offer_q[client].size() != 0) begin
            creq_t one;
            int    pick;
            pick = 0;

            // Take the oldest request whose head has room, so the others' heads go ahead
            if ((client == CLIENT_DOPPLER) && doppler_by_room) begin
              pick = -1;
              for (int index = 0; index < offer_q[client].size(); index++) begin
                if ((pick < 0) && (offer_q[client][index].write
                                   ? doppler_wr_room[offer_q[client][index].head]
                                   : doppler_rd_room[offer_q[client][index].head])) begin
                  pick = index;
                end
              end
            end
            if (pick >= 0) begin
            one = offer_q[client][pick];
            offer_q[client].delete(pick);
            pending_alloc         = alloc[one.head];
            pending[client]       = one;
            req_valid[client]    <= 1'b1;
            req[client].addr     <= alloc[one.head];
            req[client].len      <= 4'(one.len);
            req[client].tag.head <= HEAD_W'(one.head);
            req[client].tag.slot <= 1'(one.slot);
            req[client].tag.epoch <= '0;
            if (client == CLIENT_DOPPLER) req_write[CLIENT_DOPPLER] <= one.write;
            alloc[one.head] = alloc[one.head] + AXI_ADDR_W'(32 * (one.len + 1));
            if (alloc[one.head][11:0] > 12'hE00) begin
              alloc[one.head] = {alloc[one.head][AXI_ADDR_W-1:12] + 1'b1, 12'h000};
            end
            end
          end
        end
        wdat_valid[client] <= (wbeat_q[client].size() != 0);
        if (wbeat_q[client].size() != 0) wdat[client] <= wbeat_q[client][0];
      end

      // Cycles a Doppler request offered with room waits at the port
      if (req_valid_dut[CLIENT_DOPPLER] && !req_ready[CLIENT_DOPPLER]) begin
        doppler_wait++;
        if (doppler_wait > doppler_wait_max) doppler_wait_max = doppler_wait;
      end else begin
        doppler_wait = 0;
      end

      // Events
      for (int head = 0; head < NUM_HEADS; head++) begin
        if (evt[head].resp_late) begin
          late_events[head]++;
          late_cycle[head] = cycle;
        end
        if (evt[head].bus_error) bus_events[head]++;
        if (evt[head].firewall) firewall_events[head]++;
      end
    end
  end

  task automatic offer(input int client, input bit write, input int unsigned head,
                       input int unsigned len, input err_e err);
    creq_t one;
    one.write = write;
    one.head  = head;
    one.len   = len;
    one.slot  = 0;
    one.err   = err;
    offer_q[client].push_back(one);
  endtask

  task automatic wait_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  function automatic bit idle();
    if ((req_valid != '0) || (busy != '0)) return 1'b0;
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      if (offer_q[client].size() != 0) return 1'b0;
      for (int head = 0; head < NUM_HEADS; head++) begin
        if (expect_rd[client][head].size() != 0) return 1'b0;
        if (expect_wr[client][head].size() != 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  task automatic wait_idle(input string name, input int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (!idle() && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    check(name, idle(), $sformatf("traffic still open after %0d cycles", limit));
  endtask

  function automatic void clear_events();
    for (int head = 0; head < NUM_HEADS; head++) begin
      late_events[head]     = 0;
      bus_events[head]      = 0;
      firewall_events[head] = 0;
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        done_count[client][head] = 0;
        err_count[client][head]  = 0;
        err_beats[client][head]  = 0;
      end
    end
    for (int id = 0; id < NUM_IDS; id++) begin
      aw_count[id] = 0;
      ar_count[id] = 0;
    end
  endfunction

  task automatic expect_events(input string name, input int unsigned late_head, input bit any_late);
    for (int head = 0; head < NUM_HEADS; head++) begin
      check(name, (late_events[head] == ((any_late && (head == late_head)) ? 1 : 0))
            && (bus_events[head] == 0) && (firewall_events[head] == 0),
            $sformatf("head %0d: %0d response-limit, %0d bus-error and %0d firewall events", head,
                      late_events[head], bus_events[head], firewall_events[head]));
    end
  endtask

  // Directed cases
  initial begin
    doppler_by_room = 1'b0;
    ctrl_sup = '0;
    ctrl_sup.head_enable[NUM_HEADS-1:0] = '1;
    for (int head = 0; head < NUM_HEADS; head++) begin
      ctrl_sup.window_base[head] = AXI_ADDR_W'(head + 1) << 32;
      ctrl_sup.window_size[head] = WINDOW_SIZE;
      alloc[head] = AXI_ADDR_W'(head + 1) << 32;
      shared_max[head] = 0;
      read_max[head]   = 0;
    end
    ctrl_sup.resp_limit = 20'(RESET_LIMIT);
    cycle = 0;
    clear_memory();
    clear_events();
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(2);

    // Shared write cap
    $display("cycle %0d: head 1's Doppler write responses held, head 2's point output writes", cycle);
    ctrl_sup.resp_limit = '0;
    b_allow[id_of(CLIENT_DOPPLER, 1)] = 0;
    for (int index = 0; index < 6; index++) offer(CLIENT_DOPPLER, 1'b1, 1, 0, ERR_NONE);
    for (int index = 0; index < 6; index++) offer(CLIENT_OUTPUT, 1'b1, 2, 1, ERR_NONE);
    wait_cycles(300);
    check("shared_cap_held", aw_count[id_of(CLIENT_DOPPLER, 1)] == SHARED_CAP,
          $sformatf("%0d writes of head 1 issued with its responses held",
                    aw_count[id_of(CLIENT_DOPPLER, 1)]));
    check("shared_cap_others", done_count[CLIENT_OUTPUT][2] == 6,
          $sformatf("head 2 completed %0d of 6 point output writes", done_count[CLIENT_OUTPUT][2]));
    check("shared_cap_waits", done_count[CLIENT_DOPPLER][1] == 0,
          "a write of head 1 completed with its responses held");
    $display("cycle %0d: %0d writes of head 1 issued, head 2 completed %0d writes", cycle,
             aw_count[id_of(CLIENT_DOPPLER, 1)], done_count[CLIENT_OUTPUT][2]);
    b_allow[id_of(CLIENT_DOPPLER, 1)] = -1;
    wait_idle("shared_cap_release", 2000);
    check("shared_cap_release", done_count[CLIENT_DOPPLER][1] == 6,
          $sformatf("head 1 completed %0d of 6 writes", done_count[CLIENT_DOPPLER][1]));
    expect_events("cap_events", 0, 1'b0);

    // Cube write cap
    $display("cycle %0d: head 3's cube write responses held, head 0's cube writes", cycle);
    clear_events();
    b_allow[id_of(CLIENT_CUBE, 3)] = 0;
    for (int index = 0; index < 8; index++) offer(CLIENT_CUBE, 1'b1, 3, 3, ERR_NONE);
    wait_cycles(300);
    check("cube_cap_held", aw_count[id_of(CLIENT_CUBE, 3)] == CUBE_CAP,
          $sformatf("%0d cube writes of head 3 issued with its responses held",
                    aw_count[id_of(CLIENT_CUBE, 3)]));
    b_allow[id_of(CLIENT_CUBE, 3)] = -1;
    for (int index = 0; index < 8; index++) offer(CLIENT_CUBE, 1'b1, 0, 3, ERR_NONE);
    wait_idle("cube_cap_release", 2000);
    check("cube_cap_release", (done_count[CLIENT_CUBE][3] == 8) && (done_count[CLIENT_CUBE][0] == 8),
          $sformatf("%0d and %0d cube writes completed", done_count[CLIENT_CUBE][3],
                    done_count[CLIENT_CUBE][0]));
    expect_events("cap_events", 0, 1'b0);

    // Read cap
    $display("cycle %0d: head 1's gathers held, head 2's tile reads", cycle);
    clear_events();
    r_allow[id_of(CLIENT_ANGLE, 1)] = 0;
    for (int index = 0; index < 20; index++) offer(CLIENT_ANGLE, 1'b0, 1, 0, ERR_NONE);
    for (int index = 0; index < 6; index++) offer(CLIENT_DOPPLER, 1'b0, 2, 3, ERR_NONE);
    wait_cycles(300);
    check("read_cap_held", ar_count[id_of(CLIENT_ANGLE, 1)] == READ_CAP,
          $sformatf("%0d reads of head 1 issued with its data held", ar_count[id_of(CLIENT_ANGLE, 1)]));
    check("read_cap_others", done_count[CLIENT_DOPPLER][2] == 6,
          $sformatf("head 2 completed %0d of 6 reads", done_count[CLIENT_DOPPLER][2]));
    $display("cycle %0d: %0d reads of head 1 issued, head 2 completed %0d reads", cycle,
             ar_count[id_of(CLIENT_ANGLE, 1)], done_count[CLIENT_DOPPLER][2]);
    r_allow[id_of(CLIENT_ANGLE, 1)] = -1;
    wait_idle("read_cap_release", 2000);
    expect_events("cap_events", 0, 1'b0);

    // Doppler requests by room: a head at its shared write cap never holds the port
    $display("cycle %0d: head 1's Doppler write responses held, the Doppler client offers by room",
             cycle);
    clear_events();
    doppler_by_room  = 1'b1;
    doppler_wait     = 0;
    doppler_wait_max = 0;
    b_allow[id_of(CLIENT_DOPPLER, 1)] = 0;
    for (int index = 0; index < 6; index++) offer(CLIENT_DOPPLER, 1'b1, 1, 3, ERR_NONE);
    for (int index = 0; index < 4; index++) begin
      offer(CLIENT_DOPPLER, 1'b1, 2, 15, ERR_NONE);
      offer(CLIENT_DOPPLER, 1'b0, 3, 15, ERR_NONE);
    end
    wait_cycles(400);
    check("room_cap_held", aw_count[id_of(CLIENT_DOPPLER, 1)] == SHARED_CAP,
          $sformatf("%0d writes of head 1 issued with its responses held",
                    aw_count[id_of(CLIENT_DOPPLER, 1)]));
    check("room_others_pass", (done_count[CLIENT_DOPPLER][2] == 4) && (done_count[CLIENT_DOPPLER][3] == 4),
          $sformatf("heads 2 and 3 completed %0d and %0d of 4 Doppler requests behind head 1",
                    done_count[CLIENT_DOPPLER][2], done_count[CLIENT_DOPPLER][3]));
    check("room_port_free", doppler_wait_max <= 3,
          $sformatf("a Doppler request offered with room waited %0d cycles at the port",
                    doppler_wait_max));
    $display("cycle %0d: heads 2 and 3 completed %0d and %0d requests, longest wait %0d cycles",
             cycle, done_count[CLIENT_DOPPLER][2], done_count[CLIENT_DOPPLER][3], doppler_wait_max);
    b_allow[id_of(CLIENT_DOPPLER, 1)] = -1;
    wait_idle("room_release", 3000);
    check("room_release", done_count[CLIENT_DOPPLER][1] == 6,
          $sformatf("head 1 completed %0d of 6 writes", done_count[CLIENT_DOPPLER][1]));
    expect_events("room_events", 0, 1'b0);

    // The last read unit of a head, wanted by the angle engine and the Doppler engine at once
    $display("cycle %0d: head 0's gathers held at 15 reads, both engines want its last read", cycle);
    clear_events();
    doppler_wait     = 0;
    doppler_wait_max = 0;
    r_allow[id_of(CLIENT_ANGLE, 0)] = 0;
    for (int index = 0; index < 15; index++) offer(CLIENT_ANGLE, 1'b0, 0, 0, ERR_NONE);
    wait_cycles(60);
    for (int index = 0; index < 3; index++) offer(CLIENT_ANGLE, 1'b0, 0, 0, ERR_NONE);
    for (int index = 0; index < 3; index++) begin
      offer(CLIENT_DOPPLER, 1'b0, 0, 1, ERR_NONE);
      offer(CLIENT_DOPPLER, 1'b0, 2, 1, ERR_NONE);
    end
    wait_cycles(300);
    check("last_unit_cap", ar_count[id_of(CLIENT_ANGLE, 0)] == READ_CAP,
          $sformatf("%0d gathers of head 0 issued with their data held",
                    ar_count[id_of(CLIENT_ANGLE, 0)]));
    check("last_unit_others", done_count[CLIENT_DOPPLER][2] == 3,
          $sformatf("head 2 completed %0d of 3 tile reads", done_count[CLIENT_DOPPLER][2]));
    check("last_unit_port_free", doppler_wait_max <= 3,
          $sformatf("a Doppler read offered with room waited %0d cycles at the port",
                    doppler_wait_max));
    r_allow[id_of(CLIENT_ANGLE, 0)] = -1;
    wait_idle("last_unit_release", 3000);
    check("last_unit_release", (done_count[CLIENT_ANGLE][0] == 18) && (done_count[CLIENT_DOPPLER][0] == 3),
          $sformatf("head 0 completed %0d of 18 gathers and %0d of 3 tile reads",
                    done_count[CLIENT_ANGLE][0], done_count[CLIENT_DOPPLER][0]));
    expect_events("last_unit_events", 0, 1'b0);
    doppler_by_room = 1'b0;

    // Late write response
    $display("cycle %0d: head 2's Doppler write response held past a limit of %0d", cycle, LIMIT);
    clear_events();
    ctrl_sup.resp_limit = 20'(LIMIT);
    b_allow[id_of(CLIENT_DOPPLER, 2)] = 0;
    offer(CLIENT_DOPPLER, 1'b1, 2, 3, ERR_SET);
    for (int index = 0; index < 8; index++) begin
      offer(CLIENT_ANGLE, 1'b0, 0, 1, ERR_NONE);
      offer(CLIENT_OUTPUT, 1'b1, 0, 0, ERR_NONE);
    end
    wait_cycles(LIMIT + 20);
    check("late_write_event", (late_events[2] == 1)
          && (late_cycle[2] >= aw_first[id_of(CLIENT_DOPPLER, 2)] + LIMIT - 2)
          && (late_cycle[2] <= aw_first[id_of(CLIENT_DOPPLER, 2)] + LIMIT + 4),
          $sformatf("%0d events of head 2, at cycle %0d for an address at cycle %0d", late_events[2],
                    late_cycle[2], aw_first[id_of(CLIENT_DOPPLER, 2)]));
    $display("cycle %0d: response limit of head 2 fired %0d cycles after its address", cycle,
             late_cycle[2] - aw_first[id_of(CLIENT_DOPPLER, 2)]);

    // Requests of the stopped head are refused and wait for the late response
    offer(CLIENT_DOPPLER, 1'b1, 2, 1, ERR_SET);
    offer(CLIENT_DOPPLER, 1'b0, 2, 2, ERR_SET);
    offer(CLIENT_OUTPUT, 1'b1, 2, 0, ERR_SET);
    for (int index = 0; index < 8; index++) offer(CLIENT_ANGLE, 1'b0, 0, 3, ERR_NONE);
    wait_cycles(400);
    check("stopped_refused", (aw_count[id_of(CLIENT_DOPPLER, 2)] == 1)
          && (ar_count[id_of(CLIENT_DOPPLER, 2)] == 0) && (aw_count[id_of(CLIENT_OUTPUT, 2)] == 0),
          $sformatf("%0d writes, %0d reads of head 2 issued", aw_count[id_of(CLIENT_DOPPLER, 2)]
                    + aw_count[id_of(CLIENT_OUTPUT, 2)], ar_count[id_of(CLIENT_DOPPLER, 2)]));
    check("stopped_ports_free", (offer_q[CLIENT_DOPPLER].size() == 0) && !req_valid[CLIENT_DOPPLER]
          && (offer_q[CLIENT_OUTPUT].size() == 0) && !req_valid[CLIENT_OUTPUT],
          "a request of the stopped head still holds its client's port");
    check("late_others", (done_count[CLIENT_ANGLE][0] == 16) && (done_count[CLIENT_OUTPUT][0] == 8)
          && (err_count[CLIENT_ANGLE][0] == 0) && (err_count[CLIENT_OUTPUT][0] == 0),
          $sformatf("head 0 completed %0d reads and %0d writes", done_count[CLIENT_ANGLE][0],
                    done_count[CLIENT_OUTPUT][0]));
    check("late_busy", busy[2][0], "head 2's slot not busy before the late response");
    check("late_answered", (done_count[CLIENT_DOPPLER][2] == 3) && (err_count[CLIENT_DOPPLER][2] == 3),
          $sformatf("head 2: %0d of 3 Doppler completions before the late response, %0d with err",
                    done_count[CLIENT_DOPPLER][2], err_count[CLIENT_DOPPLER][2]));
    check("late_output_refused", done_count[CLIENT_OUTPUT][2] == 1,
          "the refused ring write of an ID without outstanding transactions was not completed");
    expect_events("late_write_events", 2, 1'b1);

    // The late response arrives with SLVERR, is counted and reaches no client
    b_code[id_of(CLIENT_DOPPLER, 2)]  = 2'b10;
    b_allow[id_of(CLIENT_DOPPLER, 2)] = -1;
    wait_idle("late_write_drained", 2000);
    check("late_write_discarded", (done_count[CLIENT_DOPPLER][2] == 3)
          && (err_count[CLIENT_DOPPLER][2] == 3),
          $sformatf("head 2: %0d Doppler completions after the late response, %0d with err",
                    done_count[CLIENT_DOPPLER][2], err_count[CLIENT_DOPPLER][2]));
    expect_events("late_write_consumed", 2, 1'b1);
    b_code[id_of(CLIENT_DOPPLER, 2)] = 2'b00;
    offer(CLIENT_DOPPLER, 1'b1, 2, 0, ERR_NONE);
    wait_idle("late_write_restart", 500);
    check("late_write_restart", aw_count[id_of(CLIENT_DOPPLER, 2)] == 2,
          "head 2 still stopped after its late response");

    // Late read data
    $display("cycle %0d: head 3's gather data held past the limit", cycle);
    clear_events();
    r_allow[id_of(CLIENT_ANGLE, 3)] = 0;
    offer(CLIENT_ANGLE, 1'b0, 3, 3, ERR_SET);
    wait_cycles(LIMIT + 20);
    check("late_read_event", (late_events[3] == 1)
          && (late_cycle[3] >= ar_first[id_of(CLIENT_ANGLE, 3)] + LIMIT - 2)
          && (late_cycle[3] <= ar_first[id_of(CLIENT_ANGLE, 3)] + LIMIT + 4),
          $sformatf("%0d events of head 3, at cycle %0d", late_events[3], late_cycle[3]));
    offer(CLIENT_DOPPLER, 1'b0, 3, 1, ERR_SET);
    offer(CLIENT_DOPPLER, 1'b0, 1, 1, ERR_NONE);
    wait_cycles(100);
    check("late_read_refused", (ar_count[id_of(CLIENT_DOPPLER, 3)] == 0)
          && (done_count[CLIENT_DOPPLER][3] == 1) && (err_count[CLIENT_DOPPLER][3] == 1)
          && (done_count[CLIENT_DOPPLER][1] == 1) && (err_count[CLIENT_DOPPLER][1] == 0),
          "the stopped head's tile read was issued or not completed, or head 1's read was held");
    check("late_read_answered", (done_count[CLIENT_ANGLE][3] == 1) && (err_beats[CLIENT_ANGLE][3] == 4)
          && busy[3][0],
          $sformatf("head 3's late gather: %0d completions and %0d err beats before its data, busy %0b",
                    done_count[CLIENT_ANGLE][3], err_beats[CLIENT_ANGLE][3], busy[3][0]));
    r_allow[id_of(CLIENT_ANGLE, 3)] = -1;
    wait_idle("late_read_drained", 2000);
    check("late_read_discarded", (done_count[CLIENT_ANGLE][3] == 1) && (err_beats[CLIENT_ANGLE][3] == 4),
          "the late gather's data reached the angle engine");
    expect_events("late_read_events", 3, 1'b1);

    // Part of a gather delivered before the limit, the rest answered, then discarded
    $display("cycle %0d: head 0's gather held after 3 of its 8 beats", cycle);
    clear_events();
    r_pause[id_of(CLIENT_ANGLE, 0)] = 3;
    offer(CLIENT_ANGLE, 1'b0, 0, 7, ERR_ANY);
    wait_cycles(LIMIT + 40);
    check("partial_answered", (late_events[0] == 1) && (done_count[CLIENT_ANGLE][0] == 1)
          && (err_beats[CLIENT_ANGLE][0] == 5),
          $sformatf("%0d events, %0d completions, %0d err beats of 8 with 3 delivered",
                    late_events[0], done_count[CLIENT_ANGLE][0], err_beats[CLIENT_ANGLE][0]));
    r_pause[id_of(CLIENT_ANGLE, 0)] = -1;
    wait_idle("partial_drained", 2000);
    check("partial_discarded", (done_count[CLIENT_ANGLE][0] == 1) && (err_beats[CLIENT_ANGLE][0] == 5),
          "beats of the answered gather reached the angle engine");
    expect_events("partial_events", 0, 1'b1);

    // Each response of an ID has the limit from the one before it, and zero turns it off
    $display("cycle %0d: two writes answered %0d cycles apart, then the limit turned off", cycle,
             LIMIT - 50);
    clear_events();
    b_allow[id_of(CLIENT_OUTPUT, 0)] = 0;
    offer(CLIENT_OUTPUT, 1'b1, 0, 0, ERR_NONE);
    offer(CLIENT_OUTPUT, 1'b1, 0, 0, ERR_NONE);
    wait_cycles(LIMIT - 50);
    b_allow[id_of(CLIENT_OUTPUT, 0)] = 1;
    wait_cycles(LIMIT - 50);
    b_allow[id_of(CLIENT_OUTPUT, 0)] = -1;
    wait_idle("front_timer", 500);
    ctrl_sup.resp_limit = '0;
    b_allow[id_of(CLIENT_DOPPLER, 0)] = 0;
    offer(CLIENT_DOPPLER, 1'b1, 0, 0, ERR_NONE);
    wait_cycles(RESET_LIMIT + 1000);
    b_allow[id_of(CLIENT_DOPPLER, 0)] = -1;
    wait_idle("limit_off", 500);
    expect_events("front_timer_events", 0, 1'b0);

    // Core reset with a late transaction, then a request in the first cycle after it
    $display("cycle %0d: core and memory reset while head 1 is stopped", cycle);
    ctrl_sup.resp_limit = 20'(LIMIT);
    b_allow[id_of(CLIENT_DOPPLER, 1)] = 0;
    offer(CLIENT_DOPPLER, 1'b1, 1, 0, ERR_SET);
    wait_cycles(LIMIT + 20);
    check("reset_late_event", late_events[1] == 1, "head 1's limit did not fire");
    rst_n <= 1'b0;
    wait_cycles(4);
    clear_events();
    rst_n <= 1'b1;
    @(negedge clk);
    offer(CLIENT_DOPPLER, 1'b1, 1, 0, ERR_NONE);
    offer(CLIENT_ANGLE, 1'b0, 1, 0, ERR_NONE);
    wait_idle("after_reset", 500);
    check("after_reset", (done_count[CLIENT_DOPPLER][1] == 1) && (err_count[CLIENT_DOPPLER][1] == 0)
          && (done_count[CLIENT_ANGLE][1] == 1) && (err_count[CLIENT_ANGLE][1] == 0),
          $sformatf("head 1 after the reset: %0d writes (%0d err), %0d reads (%0d err)",
                    done_count[CLIENT_DOPPLER][1], err_count[CLIENT_DOPPLER][1],
                    done_count[CLIENT_ANGLE][1], err_count[CLIENT_ANGLE][1]));
    expect_events("after_reset_events", 0, 1'b0);

    $display("largest holds: shared writes %0d %0d %0d %0d (cap %0d), reads %0d %0d %0d %0d (cap %0d)",
             shared_max[0], shared_max[1], shared_max[2], shared_max[3], SHARED_CAP,
             read_max[0], read_max[1], read_max[2], read_max[3], READ_CAP);
    begin
      int unsigned passed;
      int unsigned failed;
      passed = 0;
      failed = 0;
      foreach (check_runs[name]) begin
        if (check_fail[name] == 0) begin
          passed++;
        end else begin
          failed++;
          $display("FAILED %s: %0d of %0d", name, check_fail[name], check_runs[name]);
        end
      end
      $display("%0d passed, %0d failed", passed, failed);
    end
    $finish;
  end

  // Time limit
  initial begin
    #(64'd400_000);
    $display("ERROR: time limit reached");
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
