// Memory fabric testbench

module tb_fabric;
  import sfr_pkg::*;

  localparam int NUM_HEADS = 4;
  localparam logic [AXI_ADDR_W-1:0] WINDOW_SIZE = 40'h40_0000;
  localparam logic [AXI_ADDR_W-1:0] ERROR_SIZE  = 40'h8000;
  localparam logic [AXI_ADDR_W-1:0] NORMAL_SIZE = WINDOW_SIZE - 2 * ERROR_SIZE;
  localparam int SHARE_WARMUP = 200;

  // Isolation phases: the other heads' latency with and without head 0's firewall violations
  localparam int ISO_CYCLES       = 20000;
  localparam int ISO_WARMUP       = 500;
  localparam int FLOOD_PERIOD     = 2000;
  localparam int FLOOD_BURST      = 4;
  localparam real ISO_LATENCY_MAX = 1.05;

  // Unmetered phase: head 0 floods the cube writer without a stream bucket, so its write
  // credit regulator lets its bursts through at 6.25 bytes per cycle once the 64 KB depth
  // is spent, and holds the rest before the fabric. The others keep at least the bound
  // derived for the former design, (1 - 0.1953) / 2 of the beats.
  localparam int  CREDIT_RATE         = 100;
  localparam int  CREDIT_DEPTH        = 65536;
  localparam int  UNMETERED_SETTLE    = 10000;
  localparam real UNMETERED_OTHER_MIN = 40.0;

  // Bucket phase: rates in sixteenths of a byte per cycle, one per head, and the window
  localparam int BUCKET_CYCLES = 40000;
  localparam int BUCKET_DEPTH  = 2048;
  localparam int BURST_BYTES   = 512;
  localparam int CELL_BYTES    = 240;
  localparam int TILE_BYTES    = 114688;

  typedef enum int {
    KIND_OK       = 0,
    KIND_BUS      = 1,
    KIND_FIREWALL = 2
  } kind_e;

  typedef enum int {
    PHASE_RANDOM   = 0,
    PHASE_RESET    = 1,
    PHASE_SATURATE = 2,
    PHASE_MIXED    = 3,
    PHASE_DRAIN     = 4,
    PHASE_ISO_BASE  = 5,
    PHASE_ISO_FLOOD = 6,
    PHASE_BUCKET    = 7,
    PHASE_STARVED   = 8,
    PHASE_DONE      = 9,
    PHASE_UNMETERED = 10
  } phase_e;

  typedef struct {
    kind_e                 kind;
    logic                  write;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
    int unsigned           head;
    int unsigned           slot;
    longint unsigned       accepted;
    int unsigned           iso;
    bit                    maybe;
  } expect_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
  } region_t;

  typedef struct {
    expect_t               request;
    sfr_mem_req_t          fields;
    sfr_mem_wdat_t         beats [$];
  } generated_t;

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
  logic          [NUM_HEADS-1:0]                 stream_take;
  logic          [NUM_HEADS-1:0][3:0]            stream_len;
  logic          [NUM_HEADS-1:0]                 stream_open;

  // Job buckets of the scheduler, driven here by a model of its admission
  logic          [NUM_HEADS-1:0][17:0]           job_doppler_bytes;
  logic          [NUM_HEADS-1:0][17:0]           job_angle_bytes;
  logic                                          job_doppler_debit;
  logic          [HEAD_W-1:0]                    job_doppler_head;
  logic                                          job_angle_debit;
  logic          [HEAD_W-1:0]                    job_angle_head;
  logic          [NUM_HEADS-1:0]                 job_doppler_covered;
  logic          [NUM_HEADS-1:0]                 job_angle_covered;
  longint unsigned                               stream_bytes [NUM_HEADS];
  longint unsigned                               job_bytes [NUM_HEADS];
  longint unsigned                               starved_offered;
  longint unsigned                               starved_taken;
  int unsigned                                   starved_wait_max;
  int unsigned                                   starved_wait [NUM_CLIENTS];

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

  // Memory model settings and results
  int unsigned                          seed;
  int unsigned                          ready_percent;
  int unsigned                          delay_max;
  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0] window_base;
  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0] window_size;
  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0] slverr_base;
  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0] decerr_base;
  int unsigned                          mem_protocol_errors;
  int unsigned                          mem_window_errors;
  int unsigned                          mem_max_reads;
  int unsigned                          mem_max_writes;
  int unsigned                          mem_max_other_writes;
  int unsigned                          mem_reads_outstanding;
  int unsigned                          mem_writes_outstanding;
  int unsigned                          mem_aw_count [16];
  int unsigned                          mem_ar_count [16];

  // Scoreboard
  expect_t               exp_rd [NUM_CLIENTS][NUM_HEADS][$];
  expect_t               exp_wr [NUM_CLIENTS][NUM_HEADS][$];
  int unsigned           rd_beat [NUM_CLIENTS][NUM_HEADS];
  region_t               readable [NUM_HEADS][$];
  logic [AXI_DATA_W-1:0] shadow [logic [AXI_ADDR_W-6:0]];
  logic [AXI_ADDR_W-1:0] alloc_ptr [NUM_HEADS];
  int                    busy_model [NUM_HEADS][NUM_SLOTS];
  int unsigned           issued_aw [16];
  int unsigned           issued_ar [16];
  int unsigned           exp_firewall [NUM_HEADS];
  int unsigned           exp_bus [NUM_HEADS];
  int unsigned           seen_firewall [NUM_HEADS];
  int unsigned           seen_bus [NUM_HEADS];
  int unsigned           total_firewall;
  int unsigned           total_bus;
  int unsigned           responses;
  int unsigned           saturated_done [NUM_CLIENTS];
  int unsigned           requests;

  // Client drivers
  expect_t               pending [NUM_CLIENTS];
  sfr_mem_wdat_t         pending_beats [NUM_CLIENTS][$];
  sfr_mem_wdat_t         wbeat_q [NUM_CLIENTS][$];

  // Run control
  phase_e                phase;
  longint unsigned       cycle;
  longint unsigned       phase_cycle;
  int unsigned           random_cycles;
  int unsigned           saturate_cycles;
  int unsigned           drain_limit;
  logic [31:0]           rng;
  longint unsigned       share_cube;
  longint unsigned       share_other;
  longint unsigned       unmetered_cube;
  longint unsigned       unmetered_other;
  longint unsigned       metered_bytes;
  longint unsigned       held_cycles;
  logic                  flood_take_q;
  logic                  busy_check_on;
  sfr_head_evt_t         fabric_events;
  phase_e                after_drain;
  logic                  mem_reseed;
  logic                  mem_fixed;
  logic [31:0]           flood_rng;
  int unsigned           flood_left [NUM_CLIENTS];
  region_t               readable_saved [NUM_HEADS][$];
  logic [AXI_ADDR_W-1:0] alloc_saved [NUM_HEADS];
  longint unsigned       iso_sum [4];
  longint unsigned       iso_count [4];
  int unsigned           iso_flood_requests;
  generated_t            iso_queue [NUM_CLIENTS][$];
  longint unsigned       iso_start;

  // Named checks and their failures
  int unsigned           check_fail [string];
  int unsigned           check_runs [string];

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

  // Draw from a xorshift generator
  function automatic int unsigned draw(input int unsigned range);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return (range == 0) ? 0 : (rng % range);
  endfunction

  // Separate generator for head 0's violations, so the other heads' draws stay the same
  function automatic int unsigned flood_draw(input int unsigned range);
    flood_rng = flood_rng ^ (flood_rng << 13);
    flood_rng = flood_rng ^ (flood_rng >> 17);
    flood_rng = flood_rng ^ (flood_rng << 5);
    return (range == 0) ? 0 : (flood_rng % range);
  endfunction

  function automatic bit saturating();
    return (phase == PHASE_SATURATE) || (phase == PHASE_UNMETERED);
  endfunction

  function automatic bit iso_phase();
    return (phase == PHASE_ISO_BASE) || (phase == PHASE_ISO_FLOOD) || (phase == PHASE_STARVED);
  endfunction

  // A refused request of this client and head still waits for its completion
  function automatic bit refusal_open(input int client, input int unsigned head);
    foreach (exp_rd[client][head][i]) if (exp_rd[client][head][i].kind == KIND_FIREWALL) return 1'b1;
    foreach (exp_wr[client][head][i]) if (exp_wr[client][head][i].kind == KIND_FIREWALL) return 1'b1;
    return 1'b0;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_data();
    logic [AXI_DATA_W-1:0] data;
    for (int word = 0; word < AXI_DATA_W / 32; word++) begin
      data[32*word +: 32] = draw(32'hFFFF_FFFF) ^ (rng << 1);
    end
    return data;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] shadow_read(input logic [AXI_ADDR_W-1:0] addr);
    return shadow.exists(addr[AXI_ADDR_W-1:5]) ? shadow[addr[AXI_ADDR_W-1:5]] : '0;
  endfunction

  // Place a burst in fresh memory of the head, never across 4 KB
  function automatic logic [AXI_ADDR_W-1:0] allocate(input int unsigned head, input int unsigned len);
    logic [AXI_ADDR_W-1:0] addr;
    if (32'(alloc_ptr[head][11:5]) + len > 127) begin
      alloc_ptr[head] = {alloc_ptr[head][AXI_ADDR_W-1:12] + 1'b1, 12'h000};
    end
    if (alloc_ptr[head] + AXI_ADDR_W'((len + 1) * 32) > window_base[head] + NORMAL_SIZE) begin
      $display("ERROR: testbench ran out of fresh memory for head %0d", head);
      check("memory_budget", 1'b0, "fresh memory exhausted");
      alloc_ptr[head] = window_base[head];
    end
    addr = alloc_ptr[head];
    alloc_ptr[head] = alloc_ptr[head] + AXI_ADDR_W'((len + 1) * 32);
    return addr;
  endfunction

  // Address inside an error range of the head
  function automatic logic [AXI_ADDR_W-1:0] error_address(input int unsigned head, input int unsigned len);
    logic [AXI_ADDR_W-1:0] area;
    area = draw(2) ? slverr_base[head] : decerr_base[head];
    return area + AXI_ADDR_W'(draw(8) * 4096) + AXI_ADDR_W'(draw(128 - len) * 32);
  endfunction

  // Address that the firewall must refuse
  function automatic logic [AXI_ADDR_W-1:0] firewall_address(input int unsigned head, inout int unsigned len);
    case (draw(5))
      0: return window_base[head] - 40'h1000;
      1: return window_base[head] + WINDOW_SIZE + AXI_ADDR_W'(draw(64) * 32);
      2: begin
        if (len == 0) len = 1;
        return window_base[head] + WINDOW_SIZE - AXI_ADDR_W'((1 + draw(len)) * 32);
      end
      3: begin
        if (len == 0) len = 1;
        return window_base[head] + 40'h2000 - AXI_ADDR_W'((1 + draw(len)) * 32);
      end
      default: return window_base[(head + 1) % NUM_HEADS] + AXI_ADDR_W'(draw(64) * 32);
    endcase
  endfunction

  // Build the next request of a client
  function automatic bit make_request(input int client, output expect_t request,
                                      output sfr_mem_req_t fields);
    int unsigned head;
    int unsigned roll;
    bit          write;
    head = draw(NUM_HEADS);
    request.maybe = 1'b0;

    // A later request of an ID behind a refused one is refused too, so none is made
    if (refusal_open(client, head) && !iso_phase()) return 1'b0;
    case (client)
      CLIENT_CUBE:    write = 1'b1;
      CLIENT_OUTPUT:  write = 1'b1;
      CLIENT_ANGLE:   write = 1'b0;
      default:        write = saturating() ? 1'b1 : (draw(2) == 0);
    endcase
    request.write = write;
    request.head  = head;
    request.slot  = draw(NUM_SLOTS);
    request.len   = (client == CLIENT_OUTPUT) ? draw(4)
                  : ((client == CLIENT_CUBE) ? 3 + draw(13) : draw(16));

    // Saturation uses 128-byte cube segments against 16-beat Doppler write-back
    if (phase == PHASE_SATURATE) begin
      if (client == CLIENT_CUBE) request.len = 3;
      if (client == CLIENT_DOPPLER) request.len = 15;
    end

    // The unmetered flood is head 0's full-length segments against 16-beat write-back
    if (phase == PHASE_UNMETERED) begin
      if (client == CLIENT_CUBE) begin
        // Take a burst through the regulator only while it is open, one every other cycle
        // so that the next decision sees the debit
        if (!stream_open[0] || flood_take_q) return 1'b0;
        head         = 0;
        request.head = 0;
        request.len  = 15;
      end
      if (client == CLIENT_DOPPLER) request.len = 15;
    end
    roll = draw(100);
    if (saturating() || iso_phase() || (roll < 80)) begin
      request.kind = KIND_OK;
    end else if (roll < 90) begin
      request.kind = KIND_BUS;
    end else begin
      request.kind = KIND_FIREWALL;
    end
    if ((request.kind == KIND_OK) && !write) begin
      region_t region;
      int unsigned start;
      if (readable[head].size() == 0) return 1'b0;
      region = readable[head][draw(readable[head].size())];
      start = draw(region.len + 1);
      request.len  = draw(region.len - start + 1);
      request.addr = region.addr + AXI_ADDR_W'(start * 32);
    end else if (request.kind == KIND_OK) begin
      request.addr = allocate(head, request.len);
    end else if (request.kind == KIND_BUS) begin
      request.addr = error_address(head, request.len);
    end else begin
      request.addr = firewall_address(head, request.len);
    end
    fields.addr      = request.addr;
    fields.len       = 4'(request.len);
    fields.tag.head  = HEAD_W'(head);
    fields.tag.slot  = 1'(request.slot);
    fields.tag.epoch = EPOCH_W'(draw(16));
    return 1'b1;
  endfunction

  // A violation of head 0 from its own generator: a burst past the end of its window
  function automatic void make_flood(input int client, output expect_t request,
                                     output sfr_mem_req_t fields);
    case (client)
      CLIENT_ANGLE:   request.write = 1'b0;
      CLIENT_DOPPLER: request.write = (flood_draw(2) == 0);
      default:        request.write = 1'b1;
    endcase
    request.kind     = KIND_FIREWALL;
    request.head     = 0;
    request.slot     = flood_draw(NUM_SLOTS);
    request.len      = flood_draw(16);
    request.addr     = window_base[0] + WINDOW_SIZE + AXI_ADDR_W'(flood_draw(16) * 4096);
    request.accepted = 0;
    request.iso      = 0;
    request.maybe    = 1'b0;
    fields.addr      = request.addr;
    fields.len       = 4'(request.len);
    fields.tag.head  = '0;
    fields.tag.slot  = 1'(request.slot);
    fields.tag.epoch = '0;
    for (int unsigned beat = 0; beat <= request.len; beat++) begin
      sfr_mem_wdat_t one;
      one.data = {8{flood_rng}};
      one.strb = '1;
      one.last = (beat == request.len);
      if (request.write) pending_beats[client].push_back(one);
    end
  endfunction

  // Latency of another head's transaction, by the phase it was accepted in
  function automatic void record_latency(input expect_t done);
    if (done.iso != 0) begin
      iso_sum[done.iso]   += cycle - done.accepted;
      iso_count[done.iso] += 1;
    end
  endfunction

  // Beats of a write, strobes mostly full, halves for point output
  function automatic void make_beats(input int client, input expect_t request);
    for (int unsigned beat = 0; beat <= request.len; beat++) begin
      sfr_mem_wdat_t one;
      logic [AXI_DATA_W-1:0] merged;
      logic [AXI_ADDR_W-1:0] addr;
      one.data = random_data();
      if (client == CLIENT_OUTPUT) begin
        case (draw(3))
          0: one.strb = 32'h0000_FFFF;
          1: one.strb = 32'hFFFF_0000;
          default: one.strb = '1;
        endcase
      end else begin
        one.strb = (draw(5) == 0) ? 32'(draw(32'hFFFF_FFFF)) : '1;
      end
      one.last = (beat == request.len);
      pending_beats[client].push_back(one);
      if (request.kind == KIND_OK) begin
        addr   = request.addr + AXI_ADDR_W'(beat * 32);
        merged = shadow_read(addr);
        for (int b = 0; b < AXI_STRB_W; b++) begin
          if (one.strb[b]) merged[8*b +: 8] = one.data[8*b +: 8];
        end
        shadow[addr[AXI_ADDR_W-1:5]] = merged;
      end
    end
  endfunction

  function automatic int unsigned issue_percent(input int client);
    if (saturating()) return 100;
    if ((phase != PHASE_RANDOM) && (phase != PHASE_RESET) && (phase != PHASE_MIXED)
        && (phase != PHASE_STARVED) && !iso_phase()) return 0;

    // The isolation phases load the port to about two thirds, so latency is mostly transfer time
    if (iso_phase()) begin
      case (client)
        CLIENT_CUBE:    return 3;
        CLIENT_DOPPLER: return 4;
        CLIENT_ANGLE:   return 5;
        default:        return 4;
      endcase
    end
    case (client)
      CLIENT_CUBE:    return 30;
      CLIENT_DOPPLER: return 20;
      CLIENT_ANGLE:   return 20;
      default:        return 10;
    endcase
  endfunction

  // Events per head against the errors its requests should raise
  function automatic void check_attribution(input string when);
    for (int head = 0; head < NUM_HEADS; head++) begin
      check("error_attribution", ((seen_firewall[head] != 0) == (exp_firewall[head] != 0))
            && (seen_firewall[head] <= exp_firewall[head]),
            $sformatf("%s, head %0d: %0d firewall events for %0d refused requests", when, head,
                      seen_firewall[head], exp_firewall[head]));
      check("error_attribution", ((seen_bus[head] != 0) == (exp_bus[head] != 0))
            && (seen_bus[head] <= exp_bus[head]),
            $sformatf("%s, head %0d: %0d bus-error events for %0d error beats", when, head,
                      seen_bus[head], exp_bus[head]));
      $display("%s, head %0d: %0d firewall events (%0d refused), %0d bus-error events (%0d error beats)",
               when, head, seen_firewall[head], exp_firewall[head], seen_bus[head], exp_bus[head]);
    end
  endfunction

  function automatic void clear_scoreboard();
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      for (int head = 0; head < NUM_HEADS; head++) begin
        exp_rd[client][head].delete();
        exp_wr[client][head].delete();
        rd_beat[client][head] = 0;
      end
      pending_beats[client].delete();
      wbeat_q[client].delete();
    end
    for (int head = 0; head < NUM_HEADS; head++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) busy_model[head][slot] = 0;
      exp_firewall[head]  = 0;
      exp_bus[head]       = 0;
      seen_firewall[head] = 0;
      seen_bus[head]      = 0;
    end
    for (int id = 0; id < 16; id++) begin
      issued_aw[id] = 0;
      issued_ar[id] = 0;
    end
  endfunction

  sfr_fabric #(
    .NUM_HEADS (NUM_HEADS)
  ) u_dut (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ctrl_sup                  (ctrl_sup),
    .client_fabric_req_valid   (req_valid),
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
    .cube_fabric_stream_take   (stream_take),
    .cube_fabric_stream_len    (stream_len),
    .fabric_cube_stream_open   (stream_open),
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

  sfr_sched_bucket #(
    .NUM_HEADS (NUM_HEADS),
    .COST_W    (18)
  ) u_job_bucket (
    .clk                (clk),
    .rst_n              (rst_n),
    .bucket_enable      (ctrl_sup.job_bucket_enable[NUM_HEADS-1:0]),
    .bucket_rate        (ctrl_sup.job_bucket_rate[NUM_HEADS-1:0]),
    .bucket_depth       (ctrl_sup.job_bucket_depth[NUM_HEADS-1:0]),
    .doppler_bytes      (job_doppler_bytes),
    .angle_bytes        (job_angle_bytes),
    .doppler_debit      (job_doppler_debit),
    .doppler_debit_head (job_doppler_head),
    .angle_debit        (job_angle_debit),
    .angle_debit_head   (job_angle_head),
    .doppler_covered    (job_doppler_covered),
    .angle_covered      (job_angle_covered)
  );

  sfr_tb_axi_mem #(
    .NUM_HEADS     (NUM_HEADS),
    .REPLAY_TIMING (1'b1),
    .CHECK_CUBE    (1'b0),
    .CHECK_WINDOWS (1'b1)
  ) u_mem (
    .clk                (clk),
    .rst_n              (rst_n),
    .seed               (seed),
    .reseed             (mem_reseed),
    .ready_percent      (ready_percent),
    .latency_min        (0),
    .latency_max        (delay_max),
    .fixed_timing       (mem_fixed),
    .window_base        (window_base),
    .window_size        (window_size),
    .awid               (awid),
    .awaddr             (awaddr),
    .awlen              (awlen),
    .awsize             (awsize),
    .awburst            (awburst),
    .awcache            (awcache),
    .awprot             (awprot),
    .awvalid            (awvalid),
    .awready            (awready),
    .wdata              (wdata),
    .wstrb              (wstrb),
    .wlast              (wlast),
    .wvalid             (wvalid),
    .wready             (wready),
    .bid                (bid),
    .bresp              (bresp_code),
    .bvalid             (bvalid),
    .bready             (bready),
    .arid               (arid),
    .araddr             (araddr),
    .arlen              (arlen),
    .arsize             (arsize),
    .arburst            (arburst),
    .arcache            (arcache),
    .arprot             (arprot),
    .arvalid            (arvalid),
    .arready            (arready),
    .rid                (rid),
    .rdata              (rdata),
    .rresp              (rresp),
    .rlast              (rlast),
    .rvalid             (rvalid),
    .rready             (rready),
    .error_count        (),
    .protocol_errors    (mem_protocol_errors),
    .window_errors      (mem_window_errors),
    .write_bursts       (),
    .read_bursts        (),
    .writes_outstanding (mem_writes_outstanding),
    .reads_outstanding  (mem_reads_outstanding),
    .max_writes         (mem_max_writes),
    .max_reads          (mem_max_reads),
    .max_other_writes   (mem_max_other_writes),
    .aw_count           (mem_aw_count),
    .ar_count           (mem_ar_count)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Settings
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", random_cycles)) random_cycles = 20000;
    saturate_cycles = random_cycles;
    drain_limit     = 5000;
    rng             = seed * 32'h9E37_79B9 + 32'h1234_5677;
    ready_percent   = 70;
    delay_max       = 40;
    ctrl_sup        = '0;
    ctrl_sup.head_enable[NUM_HEADS-1:0] = '1;
    cycle           = 0;
    phase           = PHASE_RANDOM;
    phase_cycle     = 0;
    share_cube      = 0;
    share_other     = 0;
    unmetered_cube  = 0;
    unmetered_other = 0;
    metered_bytes   = 0;
    held_cycles     = 0;
    total_firewall  = 0;
    total_bus       = 0;
    responses       = 0;
    requests        = 0;
    fabric_events   = '0;
    after_drain     = PHASE_DONE;
    mem_reseed      = 1'b0;
    mem_fixed       = 1'b0;
    flood_rng       = seed * 32'h2545_F491 + 32'h0BAD_CAFE;
    iso_flood_requests = 0;
    iso_start          = 0;
    for (int index = 0; index < 4; index++) begin
      iso_sum[index]   = 0;
      iso_count[index] = 0;
    end
    starved_offered  = 0;
    starved_wait_max = 0;
    for (int client = 0; client < NUM_CLIENTS; client++) starved_wait[client] = 0;
    for (int client = 0; client < NUM_CLIENTS; client++) flood_left[client] = 0;
    for (int client = 0; client < NUM_CLIENTS; client++) saturated_done[client] = 0;
    fabric_events.bus_error = 1'b1;
    fabric_events.firewall  = 1'b1;
    for (int head = 0; head < NUM_HEADS; head++) begin
      window_base[head] = AXI_ADDR_W'(head + 1) << 32;
      window_size[head] = WINDOW_SIZE;
      slverr_base[head] = window_base[head] + NORMAL_SIZE;
      decerr_base[head] = window_base[head] + NORMAL_SIZE + ERROR_SIZE;
      u_mem.add_error_range(longint'(slverr_base[head]),
                            longint'(slverr_base[head] + ERROR_SIZE) - 1, 2'b10);
      u_mem.add_error_range(longint'(decerr_base[head]),
                            longint'(decerr_base[head] + ERROR_SIZE) - 1, 2'b11);
      ctrl_sup.window_base[head] = window_base[head];
      ctrl_sup.window_size[head] = window_size[head];
      alloc_ptr[head] = window_base[head];
    end
    $display("fabric testbench: seed %0d, %0d random and %0d saturated cycles",
             seed, random_cycles, saturate_cycles);
  end

  // Reset at the start and once in mid-traffic
  initial begin
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
  end

  // Requesters of the bucket phases: the cube writer has a burst ready for every head and
  // takes it while the head's stream bucket is open, and the scheduler model admits a tile
  // or a cell of a head while its job bucket covers it. The stream bucket's own open bit is
  // read so that the write credit regulator, checked in the flood phase, holds nothing here.
  logic [NUM_HEADS-1:0]      bucket_open;

  assign bucket_open = u_dut.u_credit.bucket_open;
  logic                      bucket_phase;
  logic [NUM_HEADS-1:0][3:0] stream_len_q;
  logic [HEAD_W-1:0]         dop_rr_q;
  logic [HEAD_W-1:0]         ang_rr_q;

  assign bucket_phase      = (phase == PHASE_BUCKET) || (phase == PHASE_STARVED);
  assign stream_take       = bucket_phase ? bucket_open : NUM_HEADS'(flood_take_q);
  assign stream_len        = bucket_phase ? stream_len_q : {NUM_HEADS{4'd15}};
  assign job_doppler_head  = dop_rr_q;
  assign job_angle_head    = ang_rr_q;
  assign job_doppler_debit = bucket_phase && job_doppler_covered[dop_rr_q];
  assign job_angle_debit   = bucket_phase && job_angle_covered[ang_rr_q];

  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      job_doppler_bytes[head] = 18'd8192;
      job_angle_bytes[head]   = 18'(CELL_BYTES);
    end
  end

  assign req_write[CLIENT_CUBE]   = 1'b1;
  assign req_write[CLIENT_ANGLE]  = 1'b0;
  assign req_write[CLIENT_OUTPUT] = 1'b1;

  // Scoreboard and client traffic, one step per clock
  always @(posedge clk) begin
    cycle++;
    phase_cycle++;
    if (!rst_n) begin
      req_valid        <= '0;
      wdat_valid       <= '0;
      busy_check_on    <= 1'b0;
      flood_take_q     <= 1'b0;
      clear_scoreboard();
    end else begin
      int unsigned delivered;
      busy_check_on <= 1'b1;

      // Read data in order per client and head
      delivered = 0;
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (rdat_valid[client]) begin
          int unsigned head;
          expect_t front;
          delivered++;
          head = int'(rdat.head);
          check("read_order", exp_rd[client][head].size() != 0,
                $sformatf("client %0d head %0d read data without request", client, head));
          if (exp_rd[client][head].size() != 0) begin
            int unsigned beat;
            front = exp_rd[client][head][0];
            beat  = rd_beat[client][head];
            check("read_error_flag", (rdat.err == (front.kind != KIND_OK)) || front.maybe,
                  $sformatf("client %0d head %0d addr %h err %0b kind %0d", client, head,
                            front.addr, rdat.err, front.kind));
            if ((front.kind == KIND_OK) && !(front.maybe && rdat.err)) begin
              check("read_data", rdat.data == shadow_read(front.addr + AXI_ADDR_W'(beat * 32)),
                    $sformatf("client %0d head %0d addr %h beat %0d", client, head, front.addr, beat));
            end
            if ((front.kind == KIND_FIREWALL) || (front.maybe && rdat.err)) begin
              check("firewall_completion", rdat.data == '0, "local read completion data not zero");
            end
            check("read_order", rdat.last == (beat == front.len),
                  $sformatf("client %0d head %0d last %0b at beat %0d of %0d", client, head,
                            rdat.last, beat, front.len + 1));
            if (beat == front.len) begin
              void'(exp_rd[client][head].pop_front());
              record_latency(front);
              if (front.maybe && rdat.err) issued_ar[{2'(client), 2'(head)}]--;
              rd_beat[client][head] = 0;
              busy_model[head][front.slot]--;
              responses++;
              if (phase == PHASE_SATURATE) saturated_done[client]++;
            end else begin
              rd_beat[client][head]++;
            end
          end
        end
      end
      check("response_bus", delivered <= 1, "more than one read beat in a cycle");
      check("read_clients", !rdat_valid[CLIENT_CUBE] && !rdat_valid[CLIENT_OUTPUT],
            "read data to a write-only client");

      // Write responses in order per client and head
      delivered = 0;
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (bresp_valid[client]) begin
          int unsigned head;
          expect_t front;
          delivered++;
          head = int'(bresp.head);
          check("write_order", exp_wr[client][head].size() != 0,
                $sformatf("client %0d head %0d write response without request", client, head));
          if (exp_wr[client][head].size() != 0) begin
            front = exp_wr[client][head].pop_front();
            record_latency(front);
            if (front.maybe && bresp.err) issued_aw[{2'(client), 2'(head)}]--;
            check("write_error_flag", (bresp.err == (front.kind != KIND_OK)) || front.maybe,
                  $sformatf("client %0d head %0d addr %h err %0b kind %0d", client, head,
                            front.addr, bresp.err, front.kind));
            if ((front.kind == KIND_OK) && !bresp.err && !iso_phase()) begin
              region_t region;
              region.addr = front.addr;
              region.len  = front.len;
              readable[head].push_back(region);
            end
            busy_model[head][front.slot]--;
            responses++;
            if (phase == PHASE_SATURATE) saturated_done[client]++;
          end
        end
      end
      check("response_bus", delivered <= 1, "more than one write response in a cycle");

      // Busy bits follow the transactions of each head and slot
      if (busy_check_on) begin
        for (int head = 0; head < NUM_HEADS; head++) begin
          for (int slot = 0; slot < NUM_SLOTS; slot++) begin
            check("busy_bits", busy[head][slot] == (busy_model[head][slot] != 0),
                  $sformatf("head %0d slot %0d busy %0b with %0d outstanding", head, slot,
                            busy[head][slot], busy_model[head][slot]));
          end
        end
      end

      // Error events per head
      for (int head = 0; head < NUM_HEADS; head++) begin
        if (evt[head].firewall) begin
          seen_firewall[head]++;
          total_firewall++;
        end
        if (evt[head].bus_error) begin
          seen_bus[head]++;
          total_bus++;
        end
        check("event_fields", (evt[head] & ~fabric_events) == '0,
              $sformatf("head %0d event other than bus error or firewall", head));
      end

      // Cube-writer share of write beats while it waits
      if ((phase == PHASE_SATURATE) && (phase_cycle > SHARE_WARMUP) && awvalid && awready && req_valid[CLIENT_CUBE]) begin
        if (awid[3:2] == CLIENT_CUBE) share_cube += longint'(awlen) + 1;
        else share_other += longint'(awlen) + 1;
      end
      if ((phase == PHASE_UNMETERED) && (phase_cycle > UNMETERED_SETTLE) && awvalid && awready) begin
        if (awid[3:2] == CLIENT_CUBE) unmetered_cube += longint'(awlen) + 1;
        else unmetered_other += longint'(awlen) + 1;
      end

      // Head 0's bytes taken through its regulator, and the cycles it held them, over the phase
      if (phase == PHASE_UNMETERED) begin
        if (stream_take[0]) metered_bytes += 32 * (longint'(stream_len[0]) + 1);
        if (!stream_open[0]) held_cycles++;
      end

      // Bytes taken through the buckets, and the next burst length of each head
      for (int head = 0; head < NUM_HEADS; head++) begin
        if (stream_take[head]) begin
          if (phase == PHASE_BUCKET) begin
            stream_bytes[head] += 32 * (longint'(stream_len[head]) + 1);
            stream_len_q[head] <= 4'(flood_draw(16));
          end
        end
      end
      if (job_doppler_debit && (phase == PHASE_BUCKET)) job_bytes[job_doppler_head] += 8192;
      if (job_angle_debit && (phase == PHASE_BUCKET)) job_bytes[job_angle_head] += CELL_BYTES;
      if (phase == PHASE_BUCKET) begin
        dop_rr_q <= (dop_rr_q >= 2) ? '0 : (dop_rr_q + 1'b1);
        if ((phase_cycle % 2) == 0) ang_rr_q <= (ang_rr_q >= 2) ? '0 : (ang_rr_q + 1'b1);
        check("bucket_disabled_open", bucket_open[3] && job_doppler_covered[3] && job_angle_covered[3],
              "a head without buckets was held");
      end else begin
        dop_rr_q <= dop_rr_q + 1'b1;
        ang_rr_q <= ang_rr_q + 1'b1;
      end

      // With every bucket empty the fabric still takes every request of an admitted job
      if ((phase == PHASE_STARVED) && (phase_cycle > 200)) begin
        check("buckets_closed", (stream_open == '0) && (job_doppler_covered == '0)
              && (job_angle_covered == '0), "a bucket with no refill still admits");
        for (int client = 0; client < NUM_CLIENTS; client++) begin
          if (req_valid[client] && !req_ready[client]) begin
            starved_wait[client]++;
          end else if (req_valid[client]) begin
            starved_offered++;
            if (starved_wait[client] > starved_wait_max) starved_wait_max = starved_wait[client];
            starved_wait[client] = 0;
          end
        end
      end

      // Write beats when the fabric pulls them
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (wdat_valid[client] && wdat_ready[client]) begin
          void'(wbeat_q[client].pop_front());
        end
      end

      // Requests taken by the fabric
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (req_valid[client] && req_ready[client]) begin
          expect_t taken;
          logic [AXI_ID_W-1:0] id;
          taken = pending[client];
          id    = {2'(client), 2'(taken.head)};
          taken.iso      = 0;
          if (!iso_phase()) taken.accepted = cycle;

          // Head 0's own requests behind one of its violations are refused as well
          if ((phase == PHASE_ISO_FLOOD) && (taken.head == 0) && (taken.kind == KIND_OK)) taken.maybe = 1'b1;
          if ((taken.head != 0) && (taken.accepted > iso_start + ISO_WARMUP)) begin
            if (phase == PHASE_ISO_BASE) taken.iso = 1;
            if (phase == PHASE_ISO_FLOOD) taken.iso = 2;
            if (phase == PHASE_STARVED) taken.iso = 3;
          end
          requests++;
          busy_model[taken.head][taken.slot]++;
          if (taken.write) begin
            exp_wr[client][taken.head].push_back(taken);
            while (pending_beats[client].size() != 0) wbeat_q[client].push_back(pending_beats[client].pop_front());
            if (taken.kind != KIND_FIREWALL) issued_aw[id]++;
          end else begin
            exp_rd[client][taken.head].push_back(taken);
            if (taken.kind != KIND_FIREWALL) issued_ar[id]++;
          end
          if (taken.kind == KIND_FIREWALL) exp_firewall[taken.head]++;
          if (taken.kind == KIND_BUS) exp_bus[taken.head] += taken.write ? 1 : taken.len + 1;
        end
      end

      // Head 0 turns violating in bursts, as many as reach the fabric before an abort
      if ((phase == PHASE_ISO_FLOOD) && ((phase_cycle % FLOOD_PERIOD) == 1)) begin
        for (int client = 0; client < NUM_CLIENTS; client++) flood_left[client] = FLOOD_BURST;
      end

      // Traffic of the other heads is made on a fixed schedule, whatever the flood does
      if (iso_phase()) begin
        for (int client = 0; client < NUM_CLIENTS; client++) begin
          generated_t    one;
          sfr_mem_wdat_t offered [$];
          if ((draw(100) < issue_percent(client)) && make_request(client, one.request, one.fields)) begin
            offered = pending_beats[client];
            pending_beats[client].delete();
            if (one.request.write) make_beats(client, one.request);
            one.beats = pending_beats[client];
            pending_beats[client] = offered;
            one.request.accepted = cycle;
            iso_queue[client].push_back(one);
          end
        end
      end

      // Offer new requests
      flood_take_q <= 1'b0;
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        if (!req_valid[client] || req_ready[client]) begin
          expect_t      request;
          sfr_mem_req_t fields;
          req_valid[client] <= 1'b0;
          if (iso_phase() && ((flood_left[client] == 0) || (phase != PHASE_ISO_FLOOD))) begin
            if (iso_queue[client].size() != 0) begin
              generated_t one;
              one = iso_queue[client].pop_front();
              pending[client]        = one.request;
              pending_beats[client]  = one.beats;
              req_valid[client]     <= 1'b1;
              req[client]           <= one.fields;
              if (client == CLIENT_DOPPLER) req_write[CLIENT_DOPPLER] <= one.request.write;
            end
          end else if ((flood_left[client] != 0) && (phase == PHASE_ISO_FLOOD)) begin
            pending_beats[client].delete();
            make_flood(client, request, fields);
            pending[client] = request;
            flood_left[client]--;
            iso_flood_requests++;
            req_valid[client] <= 1'b1;
            req[client]       <= fields;
            if (client == CLIENT_DOPPLER) req_write[CLIENT_DOPPLER] <= request.write;
          end else if ((draw(100) < issue_percent(client)) && make_request(client, request, fields)) begin
            pending[client] = request;
            pending_beats[client].delete();
            if (request.write) make_beats(client, request);
            if ((phase == PHASE_UNMETERED) && (client == CLIENT_CUBE)) flood_take_q <= 1'b1;
            req_valid[client] <= 1'b1;
            req[client]       <= fields;
            if (client == CLIENT_DOPPLER) req_write[CLIENT_DOPPLER] <= request.write;
          end
        end
      end

      // Present the oldest beat, with a rare gap
      for (int client = 0; client < NUM_CLIENTS; client++) begin
        wdat_valid[client] <= (wbeat_q[client].size() != 0) && (draw(100) < 95);
        if (wbeat_q[client].size() != 0) wdat[client] <= wbeat_q[client][0];
      end

      // Phase sequence
      case (phase)
        PHASE_RANDOM: begin
          if (phase_cycle == random_cycles / 2) begin
            phase <= PHASE_RESET;
            $display("cycle %0d: mid-traffic reset with %0d requests and %0d responses so far",
                     cycle, requests, responses);
          end
        end
        PHASE_SATURATE: begin
          if (phase_cycle >= saturate_cycles) begin
            // Head 0 back to the reset settings, every other head metered at a rate it never reaches
            ctrl_sup.stream_bucket_enable[0] = 1'b0;
            ctrl_sup.stream_bucket_rate[0]   = '0;
            ctrl_sup.stream_bucket_depth[0]  = '0;
            phase <= PHASE_UNMETERED;
            phase_cycle = 0;
            $display("cycle %0d: saturation done, head 0 floods the cube writer without a bucket", cycle);
          end
        end
        PHASE_UNMETERED: begin
          if (phase_cycle >= saturate_cycles / 2) begin
            // Heads 0 and 1 with stream buckets at the highest rate, heads 2 and 3 without
            for (int head = 0; head < NUM_HEADS; head++) begin
              ctrl_sup.stream_bucket_enable[head] = (head < 2);
              ctrl_sup.stream_bucket_rate[head]   = '1;
              ctrl_sup.stream_bucket_depth[head]  = '1;
            end
            phase <= PHASE_MIXED;
            phase_cycle = 0;
            ready_percent = 70;
            delay_max     = 40;
            $display("cycle %0d: flood without a bucket done, mixed traffic with errors again", cycle);
          end
        end
        PHASE_MIXED: begin
          if (phase_cycle >= random_cycles / 2) begin
            phase <= PHASE_DRAIN;
            phase_cycle = 0;
            after_drain = PHASE_ISO_BASE;
            $display("cycle %0d: stopping traffic, draining", cycle);
          end
        end
        PHASE_BUCKET: begin
          if (phase_cycle >= BUCKET_CYCLES) begin
            for (int head = 0; head < NUM_HEADS; head++) begin
              real expected;
              real slack;
              expected = real'(ctrl_sup.stream_bucket_rate[head]) * real'(BUCKET_CYCLES) / 16.0;
              slack    = real'(BUCKET_DEPTH + BURST_BYTES);
              if (head == 3) begin
                check("stream_bucket_off", stream_bytes[head] >= longint'(BUCKET_CYCLES) * 32,
                      $sformatf("head %0d without a bucket took %0d bytes", head, stream_bytes[head]));
              end else begin
                $display("stream bucket of head %0d: %0d bytes in %0d cycles, rate %0.1f bytes, %0.2f %% off (bound %0.0f bytes)",
                         head, stream_bytes[head], BUCKET_CYCLES, expected,
                         100.0 * (real'(stream_bytes[head]) - expected) / expected, slack);
                check("stream_bucket_rate", (real'(stream_bytes[head]) >= expected - real'(BURST_BYTES))
                      && (real'(stream_bytes[head]) <= expected + slack),
                      $sformatf("head %0d: %0d bytes against %0.1f", head, stream_bytes[head], expected));
              end
              expected = real'(ctrl_sup.job_bucket_rate[head]) * real'(BUCKET_CYCLES) / 16.0;
              slack    = real'(ctrl_sup.job_bucket_depth[head]) + 8192.0;
              if (head != 3) begin
                $display("job bucket of head %0d: %0d bytes in %0d cycles, rate %0.1f bytes, %0.2f %% off (bound %0.0f bytes)",
                         head, job_bytes[head], BUCKET_CYCLES, expected,
                         100.0 * (real'(job_bytes[head]) - expected) / expected, slack);
                check("job_bucket_rate", (real'(job_bytes[head]) >= expected - slack)
                      && (real'(job_bytes[head]) <= expected + slack),
                      $sformatf("head %0d: %0d bytes against %0.1f", head, job_bytes[head], expected));
              end
            end

            // Empty every bucket and stop its refill, then run traffic again
            for (int head = 0; head < NUM_HEADS; head++) begin
              ctrl_sup.stream_bucket_enable[head] = 1'b1;
              ctrl_sup.stream_bucket_rate[head]   = '0;
              ctrl_sup.job_bucket_enable[head]    = 1'b1;
              ctrl_sup.job_bucket_rate[head]      = '0;
            end
            starved_offered  = 0;
            starved_taken    = 0;
            starved_wait_max = 0;
            for (int client = 0; client < NUM_CLIENTS; client++) starved_wait[client] = 0;

            // The same traffic as the first isolation phase, from the same generator and memory
            rng           = seed * 32'h7FEB_352D + 32'h0000_1001;
            iso_start     = cycle;
            ready_percent = 100;
            delay_max     = 40;
            mem_fixed     = 1'b1;
            mem_reseed   <= 1'b1;
            for (int head = 0; head < NUM_HEADS; head++) begin
              readable[head]  = readable_saved[head];
              alloc_ptr[head] = alloc_saved[head];
            end
            phase <= PHASE_STARVED;
            phase_cycle = 0;
            $display("cycle %0d: every bucket emptied, traffic of admitted jobs again", cycle);
          end
        end
        PHASE_STARVED: begin
          if (phase_cycle >= ISO_CYCLES) begin
            for (int client = 0; client < NUM_CLIENTS; client++) iso_queue[client].delete();
            phase <= PHASE_DRAIN;
            phase_cycle = 0;
            after_drain = PHASE_DONE;
            $display("cycle %0d: starved phase done, %0d requests offered, longest wait %0d cycles",
                     cycle, starved_offered, starved_wait_max);
          end
        end
        PHASE_ISO_BASE, PHASE_ISO_FLOOD: begin
          if (phase_cycle >= ISO_CYCLES) begin
            for (int client = 0; client < NUM_CLIENTS; client++) begin
              check("isolation_queue", iso_queue[client].size() < 64,
                    $sformatf("client %0d has %0d requests waiting at the end of the phase", client,
                              iso_queue[client].size()));
              iso_queue[client].delete();
            end
            phase <= PHASE_DRAIN;
            phase_cycle = 0;
            after_drain = (phase == PHASE_ISO_BASE) ? PHASE_ISO_FLOOD : PHASE_BUCKET;

            // The bucket phase starts from disabled stream buckets of zero depth, so empty
            if (phase == PHASE_ISO_FLOOD) begin
              for (int head = 0; head < NUM_HEADS; head++) begin
                ctrl_sup.stream_bucket_enable[head] = 1'b0;
                ctrl_sup.stream_bucket_rate[head]   = '0;
                ctrl_sup.stream_bucket_depth[head]  = '0;
              end
            end
            for (int client = 0; client < NUM_CLIENTS; client++) flood_left[client] = 0;
            $display("cycle %0d: isolation phase %0d done, draining", cycle, phase);
          end
        end
        PHASE_DRAIN: begin
          bit empty;
          bit refilled;
          refilled = 1'b1;
          empty = (busy == '0) && (mem_reads_outstanding == 0) && (mem_writes_outstanding == 0);
          for (int client = 0; client < NUM_CLIENTS; client++) begin
            for (int head = 0; head < NUM_HEADS; head++) begin
              if ((exp_rd[client][head].size() != 0) || (exp_wr[client][head].size() != 0)) empty = 0;
            end
          end
          // The isolation phases start with every write credit regulator full, so both see
          // the same metering
          if ((after_drain == PHASE_ISO_BASE) || (after_drain == PHASE_ISO_FLOOD)) begin
            for (int head = 0; head < NUM_HEADS; head++) begin
              if (u_dut.u_credit.u_credit_bucket.level_q[head] != 30'(CREDIT_DEPTH * 16)) refilled = 1'b0;
            end
          end
          if (empty && (req_valid == '0) && refilled) begin
            phase <= after_drain;
            phase_cycle = 0;

            // Both isolation phases start from the same generator, memory and regions
            if ((after_drain == PHASE_ISO_BASE) || (after_drain == PHASE_ISO_FLOOD)) begin
              rng           = seed * 32'h7FEB_352D + 32'h0000_1001;
              iso_start     = cycle;
              ready_percent = 100;
              delay_max     = 40;
              mem_fixed     = 1'b1;
              mem_reseed   <= 1'b1;

              // Stream buckets enabled and full, so the cube writer is metered as in the starved phase
              for (int head = 0; head < NUM_HEADS; head++) begin
                ctrl_sup.stream_bucket_enable[head] = 1'b1;
                ctrl_sup.stream_bucket_rate[head]   = '1;
                ctrl_sup.stream_bucket_depth[head]  = '1;
              end
              for (int head = 0; head < NUM_HEADS; head++) begin
                if (after_drain == PHASE_ISO_BASE) begin
                  readable_saved[head] = readable[head];
                  alloc_saved[head]    = alloc_ptr[head];
                end else begin
                  readable[head]  = readable_saved[head];
                  alloc_ptr[head] = alloc_saved[head];
                end
              end
              $display("cycle %0d: isolation phase %0d, head 0 %s", cycle, after_drain,
                       (after_drain == PHASE_ISO_FLOOD) ? "violating in bursts" : "silent");
            end

            // Buckets enabled with their rates, every head's requester always ready
            if (after_drain == PHASE_BUCKET) begin
              mem_fixed = 1'b0;
              for (int head = 0; head < NUM_HEADS; head++) begin
                ctrl_sup.stream_bucket_enable[head] = (head != 3);
                ctrl_sup.stream_bucket_rate[head]   = 16'((head == 0) ? 100 : (head == 1) ? 400 : 16);
                ctrl_sup.stream_bucket_depth[head]  = 24'(BUCKET_DEPTH);
                ctrl_sup.job_bucket_enable[head]    = (head != 3);
                ctrl_sup.job_bucket_rate[head]      = 16'((head == 0) ? 300 : (head == 1) ? 1800 : 80);
                ctrl_sup.job_bucket_depth[head]     = 24'(8192 + 1024);
                stream_bytes[head] = 0;
                job_bytes[head]    = 0;
              end
              $display("cycle %0d: bucket phase, requesters of every head always ready", cycle);
            end
          end else if ((!empty || (req_valid != '0)) && (phase_cycle > drain_limit)) begin
            check("drain", 1'b0, "responses missing after the drain limit");
            phase <= PHASE_DONE;
          end else if (phase_cycle > drain_limit + CREDIT_DEPTH * 16 / CREDIT_RATE) begin
            check("credit_refill", 1'b0, "write credit regulators not full after their refill time");
            phase <= PHASE_DONE;
          end
        end
        default: ;
      endcase

      if (mem_reseed && (phase != PHASE_DRAIN)) mem_reseed <= 1'b0;
      if ((phase == PHASE_DONE) || ((phase == PHASE_DRAIN) && (after_drain == PHASE_DONE))) mem_fixed = 1'b0;

      if ((cycle % 5000) == 0) begin
        $display("cycle %0d: phase %0d, %0d requests, %0d responses, %0d firewall and %0d bus-error events",
                 cycle, phase, requests, responses, total_firewall, total_bus);
      end
    end
  end

  // Mid-traffic reset, then a request in the first cycle after it
  initial begin
    wait (phase == PHASE_RESET);
    repeat (3) @(posedge clk);
    check_attribution("before reset");
    rst_n <= 1'b0;
    ready_percent = 100;
    delay_max     = 2;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    phase <= PHASE_SATURATE;
    phase_cycle = 0;
    ready_percent = 100;
    delay_max     = 2;

    // Every head metered, with buckets that never close since no burst is taken through them
    for (int head = 0; head < NUM_HEADS; head++) begin
      ctrl_sup.stream_bucket_enable[head] = 1'b1;
      ctrl_sup.stream_bucket_rate[head]   = '1;
      ctrl_sup.stream_bucket_depth[head]  = '1;
    end
    $display("cycle %0d: reset released, saturating every client", cycle);
  end

  // Final checks
  initial begin
    wait (phase == PHASE_DONE);
    @(posedge clk);
    check("outstanding_reads", mem_max_reads <= AXI_OUTSTANDING,
          $sformatf("%0d reads outstanding", mem_max_reads));
    check("outstanding_writes", mem_max_writes <= AXI_OUTSTANDING,
          $sformatf("%0d writes outstanding", mem_max_writes));
    check("other_write_slots", mem_max_other_writes <= 8,
          $sformatf("%0d writes of other clients outstanding", mem_max_other_writes));
    check("axi_protocol", mem_protocol_errors == 0, "memory model saw protocol errors");
    check("firewall_never_on_axi", mem_window_errors == 0, "a transaction left its window");
    for (int id = 0; id < 16; id++) begin
      check("firewall_never_on_axi", (mem_aw_count[id] == issued_aw[id]) && (mem_ar_count[id] == issued_ar[id]),
            $sformatf("id %0d: %0d AW for %0d writes, %0d AR for %0d reads", id, mem_aw_count[id],
                      issued_aw[id], mem_ar_count[id], issued_ar[id]));
    end
    check_attribution("end of run");
    // The arbiters' round-robin positions differ between the two phases, so the sums may differ
    // by a few cycles. A held request would wait for a refill that never comes.
    check("admitted_never_held", (iso_count[3] >= 1000) && (iso_count[3] == iso_count[1])
          && (real'(iso_sum[3]) <= real'(iso_sum[1]) * 1.01),
          $sformatf("%0d transactions in %0d cycles with every bucket empty, %0d in %0d with full stream buckets",
                    iso_count[3], iso_sum[3], iso_count[1], iso_sum[1]));
    $display("requests with every bucket empty: %0d taken, longest wait at a port %0d cycles, latency %0d cycles over %0d transactions (stream buckets full and job buckets off: %0d over %0d)",
             starved_offered, starved_wait_max, iso_sum[3], iso_count[3], iso_sum[1], iso_count[1]);
    check("busy_clear", busy == '0, "busy bits left set");
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      check("client_progress", saturated_done[client] >= 100,
            $sformatf("client %0d completed %0d transactions under saturation", client,
                      saturated_done[client]));
    end
    $display("completed under saturation: cube %0d, Doppler %0d, angle %0d, output %0d",
             saturated_done[0], saturated_done[1], saturated_done[2], saturated_done[3]);
    $display("outstanding peaks: %0d reads, %0d writes, %0d writes of other clients",
             mem_max_reads, mem_max_writes, mem_max_other_writes);

    // Other heads' latency while head 0's violations are refused, against head 0 silent
    check("isolation_samples", (iso_count[1] >= 1000) && (iso_count[2] >= 1000)
          && (iso_flood_requests >= 100),
          $sformatf("%0d and %0d transactions measured, %0d violations", iso_count[1],
                    iso_count[2], iso_flood_requests));
    if ((iso_count[1] != 0) && (iso_count[2] != 0)) begin
      real base_mean;
      real flood_mean;
      base_mean  = real'(iso_sum[1]) / real'(iso_count[1]);
      flood_mean = real'(iso_sum[2]) / real'(iso_count[2]);
      $display("other heads' mean latency: %0.2f cycles without violations (%0d), %0.2f with %0d violations of head 0 (%0d), ratio %0.4f (limit %0.2f)",
               base_mean, iso_count[1], flood_mean, iso_flood_requests, iso_count[2],
               flood_mean / base_mean, ISO_LATENCY_MAX);
      check("isolation_latency", flood_mean <= base_mean * ISO_LATENCY_MAX,
            $sformatf("%0.2f against %0.2f cycles", flood_mean, base_mean));
    end
    if (share_cube + share_other == 0) begin
      check("cube_share", 1'b0, "no write beats measured");
    end else begin
      real share;
      share = 100.0 * real'(share_cube) / real'(share_cube + share_other);
      $display("cube writer share of write beats while backlogged: %0.2f %% of %0d beats (target 80.00)",
               share, share_cube + share_other);
      check("cube_share", share >= 80.0, $sformatf("share %0.2f %%", share));
    end

    // Head 0 without a stream bucket passes its regulator only within the credit rate and depth
    begin
      real bound;
      bound = real'(CREDIT_RATE) * real'(saturate_cycles / 2) / 16.0 + real'(CREDIT_DEPTH) + 512.0;
      $display("head 0 flooding without a bucket: %0d bytes taken (bound %0.0f), held in %0d of %0d cycles",
               metered_bytes, bound, held_cycles, saturate_cycles / 2);
      check("credit_rate", (real'(metered_bytes) <= bound) && (held_cycles > 0),
            $sformatf("%0d bytes taken against %0.0f, held in %0d cycles", metered_bytes, bound, held_cycles));
    end
    if (unmetered_cube + unmetered_other < 1000) begin
      check("unmetered_share", 1'b0, $sformatf("%0d write beats measured", unmetered_cube + unmetered_other));
    end else begin
      real share;
      share = 100.0 * real'(unmetered_other) / real'(unmetered_cube + unmetered_other);
      $display("other clients' share of write beats while head 0 floods the cube writer past its credit: %0.2f %% of %0d beats (at least %0.2f)",
               share, unmetered_cube + unmetered_other, UNMETERED_OTHER_MIN);
      check("unmetered_share", share >= UNMETERED_OTHER_MIN, $sformatf("share %0.2f %%", share));
    end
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
    #(64'd4_000_000);
    $display("ERROR: time limit reached in phase %0d", phase);
    $display("0 passed, 1 failed");
    $finish;
  end

endmodule
