// Silverfish-RSP top-level testbench

module sfr_tb_top
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS        = NUM_HEADS_MAX,
  parameter int RANGE_FFT_SIZE   = RANGE_FFT_MAX,
  parameter int DOPPLER_FFT_SIZE = DOPPLER_FFT_MAX,
  parameter int TILE_SIZE        = TILE_SAMPLES
);

  localparam int CLK_HALF_PS = 1176;
  localparam int RING_POLL_CYCLES = 500;

  // Register offsets (interface specification, Registers)
  localparam logic [14:0] REG_HEAD_PAGE   = 15'h1000;
  localparam logic [14:0] REG_RING_WR_PTR = 15'h0cc;
  localparam logic [14:0] REG_RING_RD_PTR = 15'h0d0;

  // The resets drive asynchronous flops in the design and synchronous ones in the checkers.
  /* verilator lint_off SYNCASYNCNET */
  logic clk;
  logic rst_n;
  logic pclk;
  logic presetn;
  /* verilator lint_on SYNCASYNCNET */

  logic [NUM_HEADS-1:0][127:0] s_axis_tdata;
  logic [NUM_HEADS-1:0][3:0]   s_axis_tuser;
  logic [NUM_HEADS-1:0]        s_axis_tlast;
  logic [NUM_HEADS-1:0]        s_axis_tvalid;
  logic [NUM_HEADS-1:0]        s_axis_tready;

  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;

  logic [AXI_ID_W-1:0]   m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [AXI_LEN_W-1:0]  m_axi_awlen;
  logic [2:0]            m_axi_awsize;
  logic [1:0]            m_axi_awburst;
  logic [3:0]            m_axi_awcache;
  logic [2:0]            m_axi_awprot;
  logic                  m_axi_awvalid;
  logic                  m_axi_awready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [AXI_ID_W-1:0]   m_axi_bid;
  logic [1:0]            m_axi_bresp;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic [AXI_ID_W-1:0]   m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [AXI_LEN_W-1:0]  m_axi_arlen;
  logic [2:0]            m_axi_arsize;
  logic [1:0]            m_axi_arburst;
  logic [3:0]            m_axi_arcache;
  logic [2:0]            m_axi_arprot;
  logic                  m_axi_arvalid;
  logic                  m_axi_arready;
  logic [AXI_ID_W-1:0]   m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [1:0]            m_axi_rresp;
  logic                  m_axi_rlast;
  logic                  m_axi_rvalid;
  logic                  m_axi_rready;

  logic [NUM_HEADS-1:0]  irq_head;
  logic                  irq_safety;

  // Clocks, pclk asynchronous to clk
  int unsigned pclk_half_ps;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF_PS) clk = ~clk;
  end

  // The APB half period comes from a plusarg and is never zero.
  /* verilator lint_off ZERODLY */
  initial begin
    if (!$value$plusargs("pclk_half_ps=%d", pclk_half_ps)) pclk_half_ps = 4987;
    pclk = 1'b0;
    #(1733);
    forever #(pclk_half_ps) pclk = ~pclk;
  end
  /* verilator lint_on ZERODLY */

  longint unsigned cycle;
  longint unsigned max_cycles;

  always @(posedge clk) cycle <= cycle + 1;

  // Cycle watchdog
  initial begin
    cycle = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 2000000;
    wait (cycle >= max_cycles);
    $display("%t TB ERROR: watchdog expired after %0d cycles", $time, cycle);
    finish_test(1);
  end

  // Design under test
  sfr_top #(
    .NUM_HEADS        (NUM_HEADS),
    .RANGE_FFT_SIZE   (RANGE_FFT_SIZE),
    .DOPPLER_FFT_SIZE (DOPPLER_FFT_SIZE),
    .TILE_SIZE        (TILE_SIZE)
  ) u_dut (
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

  // Memory behind the AXI master
  int unsigned mem_seed;
  int unsigned mem_ready_percent;
  int unsigned mem_latency_min;
  int unsigned mem_latency_max;
  int unsigned mem_errors;
  int unsigned mem_write_bursts;
  int unsigned mem_read_bursts;

  // Read the memory's timing, and seed every $urandom draw of the testbench with it
  initial begin
    if (!$value$plusargs("mem_seed=%d", mem_seed)) mem_seed = 1;
    void'($urandom(mem_seed));
    if (!$value$plusargs("mem_ready_pct=%d", mem_ready_percent)) mem_ready_percent = 70;
    if (!$value$plusargs("mem_lat_min=%d", mem_latency_min)) mem_latency_min = 10;
    if (!$value$plusargs("mem_lat_max=%d", mem_latency_max)) mem_latency_max = 80;
  end

  sfr_tb_axi_mem #(
    .NUM_HEADS (NUM_HEADS)
  ) u_mem (
    .clk                (clk),
    .rst_n              (rst_n),
    .seed               (mem_seed),
    .reseed             (1'b0),
    .ready_percent      (mem_ready_percent),
    .latency_min        (mem_latency_min),
    .latency_max        (mem_latency_max),
    .fixed_timing       (1'b0),
    .window_base        ('0),
    .window_size        ('0),
    .awid               (m_axi_awid),
    .awaddr             (m_axi_awaddr),
    .awlen              (m_axi_awlen),
    .awsize             (m_axi_awsize),
    .awburst            (m_axi_awburst),
    .awcache            (m_axi_awcache),
    .awprot             (m_axi_awprot),
    .awvalid            (m_axi_awvalid),
    .awready            (m_axi_awready),
    .wdata              (m_axi_wdata),
    .wstrb              (m_axi_wstrb),
    .wlast              (m_axi_wlast),
    .wvalid             (m_axi_wvalid),
    .wready             (m_axi_wready),
    .bid                (m_axi_bid),
    .bresp              (m_axi_bresp),
    .bvalid             (m_axi_bvalid),
    .bready             (m_axi_bready),
    .arid               (m_axi_arid),
    .araddr             (m_axi_araddr),
    .arlen              (m_axi_arlen),
    .arsize             (m_axi_arsize),
    .arburst            (m_axi_arburst),
    .arcache            (m_axi_arcache),
    .arprot             (m_axi_arprot),
    .arvalid            (m_axi_arvalid),
    .arready            (m_axi_arready),
    .rid                (m_axi_rid),
    .rdata              (m_axi_rdata),
    .rresp              (m_axi_rresp),
    .rlast              (m_axi_rlast),
    .rvalid             (m_axi_rvalid),
    .rready             (m_axi_rready),
    .error_count        (mem_errors),
    .protocol_errors    (),
    .window_errors      (),
    .write_bursts       (mem_write_bursts),
    .read_bursts        (mem_read_bursts),
    .writes_outstanding (),
    .reads_outstanding  (),
    .max_writes         (),
    .max_reads          (),
    .max_other_writes   (),
    .aw_count           (),
    .ar_count           ()
  );

  // APB host
  sfr_tb_apb_host u_apb (
    .pclk    (pclk),
    .presetn (presetn),
    .psel    (psel),
    .penable (penable),
    .pwrite  (pwrite),
    .paddr   (paddr),
    .pwdata  (pwdata),
    .pstrb   (pstrb),
    .pprot   (pprot),
    .pready  (pready),
    .prdata  (prdata),
    .pslverr (pslverr)
  );

  // Transceivers
  string sensor_scene [NUM_HEADS];
  string sensor_log [NUM_HEADS];
  bit    sensor_go [NUM_HEADS];
  bit    sensor_busy [NUM_HEADS];
  bit    sensor_stop [NUM_HEADS];

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_sensor
    sfr_tb_sensor #(
      .HEAD (h)
    ) u_sensor (
      .clk    (clk),
      .rst_n  (rst_n),
      .tdata  (s_axis_tdata[h]),
      .tuser  (s_axis_tuser[h]),
      .tlast  (s_axis_tlast[h]),
      .tvalid (s_axis_tvalid[h]),
      .tready (s_axis_tready[h])
    );

    initial begin
      forever begin
        wait (sensor_go[h]);
        sensor_busy[h] = 1'b1;
        sensor_go[h] = 1'b0;
        u_sensor.run(sensor_scene[h], sensor_log[h]);
        sensor_busy[h] = 1'b0;
      end
    end

    // Cut the running scene short after the current beat
    initial begin
      forever begin
        wait (sensor_stop[h]);
        sensor_stop[h] = 1'b0;
        if (sensor_busy[h]) u_sensor.aborted = 1'b1;
      end
    end
  end

  // Host model of the point rings
  logic [AXI_ADDR_W-1:0] ring_base [NUM_HEADS];
  int unsigned           ring_size_log2 [NUM_HEADS];
  int unsigned           ring_target [NUM_HEADS];
  int unsigned           ring_summaries [NUM_HEADS];
  int unsigned           ring_records [NUM_HEADS];
  int unsigned           ring_generation [NUM_HEADS];
  bit                    ring_active [NUM_HEADS];
  int                    ring_file [NUM_HEADS];
  logic [31:0]           ring_rd [NUM_HEADS];
  logic [31:0]           ring_wr_last [NUM_HEADS];
  bit                    ring_polling [NUM_HEADS];
  int unsigned           tb_errors;
  int                    dump_file;
  int                    probe_file;
  bit                    script_lock;
  int unsigned           apb_reset_base;

  // AXI handshakes per head, client and channel, for script steps timed on traffic
  localparam int AXI_KINDS = 4;
  localparam logic [1:0] AXI_AR = 2'd0;
  localparam logic [1:0] AXI_R  = 2'd1;
  localparam logic [1:0] AXI_AW = 2'd2;
  localparam logic [1:0] AXI_B  = 2'd3;

  longint unsigned axi_count [NUM_HEADS][NUM_CLIENTS][AXI_KINDS];
  longint unsigned axi_mark_count [NUM_HEADS][NUM_CLIENTS][AXI_KINDS];
  bit              axi_quiet [NUM_HEADS];

  function automatic void count_axi(input logic [AXI_ID_W-1:0] id, input logic [1:0] kind);
    axi_count[id[HEAD_W-1:0]][id[AXI_ID_W-1 -: 2]][kind]++;
  endfunction

  // A drained head issues nothing until it is started again
  function automatic void check_quiet(input logic [AXI_ID_W-1:0] id, input string channel);
    if (axi_quiet[id[HEAD_W-1:0]]) begin
      tb_errors++;
      $display("%t AXI ERROR: head %0d client %0d issued %s after its drain", $time,
               id[HEAD_W-1:0], id[AXI_ID_W-1 -: 2], channel);
    end
  endfunction

  initial begin
    foreach (axi_count[h, c, k]) begin
      axi_count[h][c][k] = 0;
      axi_mark_count[h][c][k] = 0;
    end
    foreach (axi_quiet[h]) axi_quiet[h] = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_arvalid && m_axi_arready) begin
        count_axi(m_axi_arid, AXI_AR);
        check_quiet(m_axi_arid, "a read");
      end
      if (m_axi_rvalid && m_axi_rready) count_axi(m_axi_rid, AXI_R);
      if (m_axi_awvalid && m_axi_awready) begin
        count_axi(m_axi_awid, AXI_AW);
        check_quiet(m_axi_awid, "a write");
      end
      if (m_axi_bvalid && m_axi_bready) count_axi(m_axi_bid, AXI_B);
    end
  end

  function automatic longint unsigned axi_since_mark(input logic [HEAD_W-1:0] head,
                                                     input logic [1:0] client,
                                                     input logic [1:0] kind);
    return axi_count[head][client][kind] - axi_mark_count[head][client][kind];
  endfunction

  // Log one head's traffic since the mark, as the probe file and the run log see it
  function automatic void probe_axi(input string tag, input int head);
    string text;
    text = "";
    for (int c = 0; c < NUM_CLIENTS; c++) begin
      for (int k = 0; k < AXI_KINDS; k++) begin
        text = {text, $sformatf(" %0d", axi_since_mark(HEAD_W'(head), 2'(c), 2'(k)))};
      end
    end
    $fdisplay(probe_file, "axi %s%s", tag, text);
    $fflush(probe_file);
    $display("%t TB: traffic of head %0d at %s (ar r aw b per client):%s", $time, head, tag,
             text);
  endfunction

  // Bus lock for script steps, skipped while the script holds the bus for a sequence
  task automatic script_bus_get();
    if (!script_lock) u_apb.bus_lock.get(1);
  endtask

  task automatic script_bus_put();
    if (!script_lock) u_apb.bus_lock.put(1);
  endtask

  // Read one head's new entries and hand back the read pointer
  task automatic ring_poll(input int head);
    logic [31:0] wr;
    logic [14:0] page;
    int unsigned generation;
    page = REG_HEAD_PAGE + 15'(head) * REG_HEAD_PAGE;
    generation = ring_generation[head];
    ring_polling[head] = 1'b1;
    u_apb.bus_lock.get(1);
    u_apb.read(page + REG_RING_WR_PTR, wr, 1'b0);
    u_apb.bus_lock.put(1);

    // A core reset during the read cleared the pointer the host was following
    if (ring_generation[head] != generation) begin
      ring_polling[head] = 1'b0;
      return;
    end
    if (wr - ring_wr_last[head] > 32'h8000_0000) begin
      tb_errors++;
      $display("%t RING ERROR: head %0d wr_ptr went back from %h to %h", $time, head,
               ring_wr_last[head], wr);
    end
    if (wr - ring_rd[head] > (32'd1 << ring_size_log2[head])) begin
      tb_errors++;
      $display("%t RING ERROR: head %0d wr_ptr %h runs more than a ring ahead of rd_ptr %h",
               $time, head, wr, ring_rd[head]);
    end
    ring_wr_last[head] = wr;
    if (wr == ring_rd[head]) begin
      ring_polling[head] = 1'b0;
      return;
    end
    while (ring_rd[head] != wr) begin
      logic [127:0] entry;
      logic [31:0] index;
      index = ring_rd[head] & ((32'd1 << ring_size_log2[head]) - 1);
      entry = u_mem.read_entry(longint'(ring_base[head]) + longint'(index) * 16);
      $fdisplay(ring_file[head], "%h", entry);
      if (entry[1:0] == REC_SUMMARY) ring_summaries[head]++;
      else ring_records[head]++;
      ring_rd[head]++;
    end
    $fflush(ring_file[head]);
    u_apb.bus_lock.get(1);
    u_apb.write(page + REG_RING_RD_PTR, ring_rd[head], 1'b0);
    u_apb.bus_lock.put(1);
    ring_polling[head] = 1'b0;
  endtask

  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_ring
    initial begin
      ring_active[h] = 1'b0;
      ring_polling[h] = 1'b0;
      forever begin
        int unsigned generation;
        wait (ring_active[h]);
        generation = ring_generation[h];
        while (ring_active[h] && ring_generation[h] == generation
               && ring_summaries[h] < ring_target[h]) begin
          repeat (RING_POLL_CYCLES + $urandom % RING_POLL_CYCLES) @(posedge clk);
          if (ring_active[h] && ring_generation[h] == generation && rst_n && presetn) begin
            ring_poll(h);
          end
        end
        if (ring_generation[h] == generation) ring_active[h] = 1'b0;
      end
    end
  end

  // End the run with a result line
  task automatic finish_test(input int forced_failure);
    int unsigned total;
    total = tb_errors + u_apb.error_count + mem_errors + forced_failure;
    foreach (ring_file[h]) begin
      if (ring_file[h] != 0) $fclose(ring_file[h]);
    end
    if (latency_log != 0) $fclose(latency_log);
    if (axi_trace != 0) $fclose(axi_trace);
    $display("TB: %0d cycles, APB errors %0d, memory errors %0d, testbench errors %0d",
             cycle, u_apb.error_count, mem_errors, tb_errors);
    $display("TB: write bursts %0d, read bursts %0d", mem_write_bursts, mem_read_bursts);
    if (total == 0) $display("TB RESULT: PASS");
    else $display("TB RESULT: FAIL");
    $finish;
  endtask

  // Script interpreter
  task automatic run_script(input string path);
    int fd;
    string op;
    int code;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_errors++;
      $display("TB ERROR: cannot open script %s", path);
      return;
    end
    while (!$feof(fd)) begin
      longint unsigned a;
      longint unsigned b;
      longint unsigned c;
      longint unsigned limit_count;
      logic [31:0] data;
      logic [HEAD_W-1:0] hx;
      string text;
      code = $fscanf(fd, "%s", op);
      if (code != 1) break;
      if (op == "#") begin
        code = $fgets(text, fd);
        continue;
      end
      case (op)
        "apb_w", "apb_we": begin
          code = $fscanf(fd, "%h %h", a, b);
          script_bus_get();
          u_apb.write(15'(a), 32'(b), op == "apb_we");
          script_bus_put();
        end
        "apb_r": begin
          code = $fscanf(fd, "%h %h %h", a, b, c);
          script_bus_get();
          u_apb.read_check(15'(a), 32'(b), 32'(c));
          script_bus_put();
        end
        "apb_re": begin
          code = $fscanf(fd, "%h", a);
          script_bus_get();
          u_apb.read(15'(a), data, 1'b1);
          script_bus_put();
        end
        "apb_poll": begin
          longint unsigned limit;
          longint unsigned start;
          code = $fscanf(fd, "%h %h %h %d", a, b, c, limit);
          start = cycle;
          do begin
            script_bus_get();
            u_apb.read(15'(a), data, 1'b0);
            script_bus_put();
            if ((data & 32'(c)) == (32'(b) & 32'(c))) break;
            repeat (100) @(posedge clk);
          end while (cycle - start < limit);
          if ((data & 32'(c)) != (32'(b) & 32'(c))) begin
            tb_errors++;
            $display("%t TB ERROR: register %h still %h, waited for %h under %h", $time, a, data,
                     b, c);
          end
        end
        "stream": begin
          code = $fscanf(fd, "%d", a);
          hx = HEAD_W'(a);
          code = $fscanf(fd, "%s %s", sensor_scene[hx], sensor_log[hx]);
          sensor_go[hx] = 1'b1;
          wait (sensor_busy[hx]);
        end
        "stream_wait": begin
          code = $fscanf(fd, "%d", a);
          hx = HEAD_W'(a);
          wait (!sensor_busy[hx]);
        end
        "ring": begin
          code = $fscanf(fd, "%d %h %d %s", a, b, c, text);
          hx = HEAD_W'(a);
          ring_base[hx] = AXI_ADDR_W'(b);
          ring_size_log2[hx] = int'(c);
          ring_rd[hx] = '0;
          ring_wr_last[hx] = '0;
          ring_summaries[hx] = 0;
          ring_records[hx] = 0;
          ring_file[hx] = $fopen(text, "w");
        end
        "ring_start": begin
          code = $fscanf(fd, "%d %d", a, b);
          hx = HEAD_W'(a);
          ring_target[hx] = int'(b);
          ring_generation[hx]++;
          ring_active[hx] = 1'b1;
        end
        "ring_wait": begin
          code = $fscanf(fd, "%d", a);
          hx = HEAD_W'(a);
          wait (!ring_active[hx]);
          $display("%t TB: head %0d ring drained, %0d records and %0d summaries", $time, a,
                   ring_records[hx], ring_summaries[hx]);
        end
        "ring_stop": begin
          code = $fscanf(fd, "%d", a);
          hx = HEAD_W'(a);
          ring_active[hx] = 1'b0;
          ring_generation[hx]++;
        end
        "ring_reset": begin
          code = $fscanf(fd, "%d", a);
          hx = HEAD_W'(a);
          ring_rd[hx] = '0;
          ring_wr_last[hx] = '0;
        end
        "wait": begin
          code = $fscanf(fd, "%d", a);
          repeat (int'(a)) @(posedge clk);
        end
        "wait_until": begin
          // Fails when the cycle has already passed, since two runs aligned on it would differ
          code = $fscanf(fd, "%d", a);
          if (cycle > longint'(a)) begin
            $display("%t TB ERROR: wait_until %0d reached at cycle %0d", $time, a, cycle);
            tb_errors++;
          end
          while (cycle < longint'(a)) @(posedge clk);
        end
        "core_reset": begin
          code = $fscanf(fd, "%d", a);
          $display("%t TB: core reset for %0d cycles", $time, a);
          #(317);
          rst_n = 1'b0;
          repeat (int'(a)) @(posedge clk);
          rst_n = 1'b1;
        end
        "core_reset_hold": begin
          $display("%t TB: core reset asserted", $time);

          // Stop every ring host, since the reset clears the pointers they follow
          foreach (ring_active[h]) begin
            ring_active[h] = 1'b0;
            ring_generation[h]++;
          end
          #(317);
          rst_n = 1'b0;
          repeat (4) @(posedge clk);
        end
        "core_reset_release": begin
          repeat (4) @(posedge pclk);
          @(posedge clk);
          rst_n = 1'b1;
          $display("%t TB: core reset released", $time);
        end
        "apb_reset": begin
          code = $fscanf(fd, "%d", a);
          $display("%t TB: APB reset for %0d pclk cycles", $time, a);
          script_bus_get();
          #(211);
          presetn = 1'b0;
          repeat (int'(a)) @(posedge pclk);
          presetn = 1'b1;
          apb_reset_base = u_apb.access_count;
          script_bus_put();
        end
        "apb_reset_first": begin
          code = $fscanf(fd, "%d", a);
          $display("%t TB: APB reset for %0d pclk cycles, then an access at once", $time, a);
          script_bus_get();
          #(211);
          presetn = 1'b0;
          repeat (int'(a)) @(posedge pclk);
          presetn = 1'b1;
          apb_reset_base = u_apb.access_count;
          u_apb.start_now = 1'b1;
          script_bus_put();
        end
        "apb_bg_read": begin
          code = $fscanf(fd, "%h", a);
          fork
            begin
              u_apb.bus_lock.get(1);
              u_apb.read_any(15'(a));
              u_apb.bus_lock.put(1);
            end
          join_none
          @(posedge pclk);
          @(posedge pclk);
        end
        "apb_reset_now": begin
          code = $fscanf(fd, "%d", a);
          $display("%t TB: APB reset for %0d pclk cycles", $time, a);
          #(211);
          presetn = 1'b0;
          repeat (int'(a)) @(posedge pclk);
          presetn = 1'b1;
        end
        "apb_access": begin
          logic [31:0] mask;
          int unsigned expect_error;
          int unsigned max_wait;
          code = $fscanf(fd, "%d %h %h %h %d %d", a, b, c, mask, expect_error, max_wait);
          script_bus_get();
          u_apb.access_check(a != 0, 15'(b), 32'(c), mask, expect_error != 0, max_wait);
          script_bus_put();
        end
        "reset_access": begin
          int unsigned offset;
          int unsigned write;
          logic [31:0] mask;
          int unsigned max_wait;
          bit          core_domain;
          code = $fscanf(fd, "%s %d %d %d %h %h %h %d", text, a, offset, write, b, c, mask,
                         max_wait);
          core_domain = (text == "core");
          $display("%t TB: %s reset for %0d pclk cycles, released %0d ps after the edge that drives a setup phase",
                   $time, text, a, offset);
          script_bus_get();

          // Stop every ring host before a core reset, since it clears the pointers they follow
          if (core_domain) begin
            foreach (ring_active[h]) begin
              ring_active[h] = 1'b0;
              ring_generation[h]++;
            end
          end
          #(211);
          if (core_domain) rst_n = 1'b0;
          else presetn = 1'b0;
          repeat (int'(a)) @(posedge pclk);

          // Release the reset inside the cycle whose edge put the setup phase on the bus. The
          // offsets of the scripts are never zero.
          /* verilator lint_off ZERODLY */
          fork
            begin
              #(offset);
              if (core_domain) rst_n = 1'b1;
              else presetn = 1'b1;
            end
          join_none
          /* verilator lint_on ZERODLY */
          if (!core_domain) apb_reset_base = u_apb.access_count;
          u_apb.start_now = 1'b1;
          u_apb.access_check(write != 0, 15'(b), 32'(c), mask, 1'b0, max_wait);
          script_bus_put();
        end
        "core_reset_in_access": begin
          int unsigned delay;
          int unsigned write;
          int unsigned max_wait;
          code = $fscanf(fd, "%d %d %h %h %d", delay, write, a, b, max_wait);
          $display("%t TB: core reset %0d ps after the edge that drives a setup phase", $time,
                   delay);
          script_bus_get();
          foreach (ring_active[h]) begin
            ring_active[h] = 1'b0;
            ring_generation[h]++;
          end
          @(posedge pclk);

          // Assert the reset while the access started at this edge waits
          /* verilator lint_off ZERODLY */
          fork
            begin
              #(delay);
              rst_n = 1'b0;
            end
          join_none
          /* verilator lint_on ZERODLY */
          u_apb.start_now = 1'b1;
          u_apb.access_check(write != 0, 15'(a), 32'(b), '0, 1'b1, max_wait);
          script_bus_put();
        end
        "apb_dump": begin
          code = $fscanf(fd, "%h", a);
          script_bus_get();
          u_apb.read(15'(a), data, 1'b0);
          script_bus_put();
          $fdisplay(dump_file, "%h %h", 15'(a), data);
          $fflush(dump_file);
        end
        "mem_error": begin
          code = $fscanf(fd, "%h %h %d", a, b, c);
          u_mem.add_error_range(a, b, 2'(c));
        end
        "mem_error_clear": begin
          u_mem.clear_error_ranges();
        end
        "cube_log": begin
          code = $fscanf(fd, "%s", text);
          u_mem.open_cube_log(text);
        end
        "apb_lock": begin
          u_apb.bus_lock.get(1);
          script_lock = 1'b1;
        end
        "apb_unlock": begin
          script_lock = 1'b0;
          u_apb.bus_lock.put(1);
        end
        "apb_parity": begin
          code = $fscanf(fd, "%d", a);
          script_bus_get();
          if ((u_apb.access_count - apb_reset_base) % 2 != int'(a)) u_apb.read(15'h000, data, 1'b0);
          script_bus_put();
          $display("%t TB: %0d APB accesses since the APB reset", $time,
                   u_apb.access_count - apb_reset_base);
        end
        "apb_probe": begin
          code = $fscanf(fd, "%s %h", text, a);
          script_bus_get();
          u_apb.read(15'(a), data, 1'b0);
          script_bus_put();
          $fdisplay(probe_file, "reg %s %h %h", text, 15'(a), data);
          $fflush(probe_file);
          $display("%t TB: %s register %h reads %h", $time, text, 15'(a), data);
        end
        "apb_w_timed": begin
          code = $fscanf(fd, "%s %d %h %h", text, c, a, b);
          script_bus_get();
          probe_axi({text, "_issue"}, int'(c));
          u_apb.write(15'(a), 32'(b), 1'b0);
          probe_axi({text, "_done"}, int'(c));
          script_bus_put();
        end
        "axi_mark": begin
          foreach (axi_count[h, k, n]) axi_mark_count[h][k][n] = axi_count[h][k][n];
        end
        "axi_wait": begin
          code = $fscanf(fd, "%d %d %d %d", a, b, c, limit_count);
          while (axi_since_mark(HEAD_W'(a), 2'(b), 2'(c)) < limit_count) @(posedge clk);
        end
        "axi_quiet": begin
          code = $fscanf(fd, "%d %d", a, b);
          hx = HEAD_W'(a);
          if (b != 0 && u_mem.open_of_head(hx) != 0) begin
            tb_errors++;
            $display("%t AXI ERROR: head %0d has %0d transactions open after its drain", $time,
                     a, u_mem.open_of_head(hx));
          end
          axi_quiet[hx] = (b != 0);
        end
        "irq_expect": begin
          code = $fscanf(fd, "%d %d", a, b);
          if (irq_head[HEAD_W'(a)] != 1'(b)) begin
            tb_errors++;
            $display("%t TB ERROR: interrupt of head %0d is %0d, expected %0d", $time, a,
                     irq_head[HEAD_W'(a)], b);
          end
        end
        "irq_safety_expect": begin
          code = $fscanf(fd, "%d", a);
          if (irq_safety != 1'(a)) begin
            tb_errors++;
            $display("%t TB ERROR: safety interrupt is %0d, expected %0d", $time, irq_safety, a);
          end
        end
        "stream_abort": begin
          code = $fscanf(fd, "%d", a);
          hx = HEAD_W'(a);
          sensor_stop[hx] = 1'b1;
          wait (!sensor_busy[hx]);
        end
        "cube_forget": begin
          code = $fscanf(fd, "%h %h", a, b);
          u_mem.forget_cube(a, b);
        end
        "cube_tiles": begin
          code = $fscanf(fd, "%h %h %h %h", a, b, c, limit_count);
          u_mem.add_tile_map(a, b, c, limit_count);
        end
        "cube_ignore": begin
          code = $fscanf(fd, "%h %h", a, b);
          u_mem.ignore_cube(a, b);
        end
        "ring_next": begin
          code = $fscanf(fd, "%d %s", a, text);
          hx = HEAD_W'(a);
          ring_active[hx] = 1'b0;
          ring_generation[hx]++;
          wait (!ring_polling[hx]);
          ring_poll(int'(a));
          $display("%t TB: head %0d ring file closed with %0d records and %0d summaries", $time,
                   a, ring_records[hx], ring_summaries[hx]);
          if (ring_file[hx] != 0) $fclose(ring_file[hx]);
          ring_file[hx] = $fopen(text, "w");
          ring_summaries[hx] = 0;
          ring_records[hx] = 0;
        end
        "print": begin
          code = $fgets(text, fd);
          $display("%t TB:%s", $time, text.substr(0, text.len() - 2));
        end
        "end": begin
          break;
        end
        default: begin
          tb_errors++;
          $display("TB ERROR: unknown script operation %s", op);
          break;
        end
      endcase
    end
    $fclose(fd);
  endtask

  // Stream handshakes with their cycle, written only when a trace file is given
  int stream_trace;

  initial begin
    string path;
    if ($value$plusargs("stream_trace=%s", path)) stream_trace = $fopen(path, "w");
    else stream_trace = 0;
  end

  always @(posedge clk) begin
    if (stream_trace != 0) begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (s_axis_tvalid[h] && s_axis_tready[h]) begin
          $fdisplay(stream_trace, "%0d %0d %h %b", cycle, h, s_axis_tuser[h], s_axis_tlast[h]);
        end
      end
    end
  end

  // Port traffic with its cycle, written only when a trace file is given. W beats carry no ID
  // and are matched to the AW order afterwards.
  int axi_trace;

  initial begin
    string path;
    if ($value$plusargs("axi_trace=%s", path)) axi_trace = $fopen(path, "w");
    else axi_trace = 0;
  end

  always @(posedge clk) begin
    if (axi_trace != 0 && rst_n) begin
      if (m_axi_awvalid && m_axi_awready) begin
        $fdisplay(axi_trace, "aw %0d %0d %0d", cycle, m_axi_awid, m_axi_awlen);
      end
      if (m_axi_wvalid && m_axi_wready) $fdisplay(axi_trace, "w %0d", cycle);
      if (m_axi_bvalid && m_axi_bready) begin
        $fdisplay(axi_trace, "b %0d %0d %0d", cycle, m_axi_bid, m_axi_bresp);
      end
      if (m_axi_arvalid && m_axi_arready) begin
        $fdisplay(axi_trace, "ar %0d %0d %0d", cycle, m_axi_arid, m_axi_arlen);
      end
      if (m_axi_rvalid && m_axi_rready && m_axi_rlast) begin
        $fdisplay(axi_trace, "rl %0d %0d", cycle, m_axi_rid);
      end
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (s_axis_tvalid[h] && s_axis_tready[h] && s_axis_tlast[h]) begin
          $fdisplay(axi_trace, "chirp %0d %0d %0d", cycle, h, s_axis_tuser[h][2]);
        end
      end
    end
  end

  // Frame end beats and ring summaries with their time, written only when a file is given
  int latency_log;

  initial begin
    string path;
    if ($value$plusargs("latency_log=%s", path)) latency_log = $fopen(path, "w");
    else latency_log = 0;
    // Hand the file over after the memory's own initial block has cleared its handle
    #(1);
    u_mem.open_summary_log(latency_log);
  end

  always @(posedge clk) begin
    if (latency_log != 0 && rst_n) begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (s_axis_tvalid[h] && s_axis_tready[h] && s_axis_tuser[h][2]) begin
          $fdisplay(latency_log, "end %0d %0t", h, $time);
        end
      end
    end
  end

  // Cache attributes are checked by the port checker
  wire unused_ok = &{1'b0, m_axi_awcache, m_axi_awprot, m_axi_arcache, m_axi_arprot};

  // Test sequence
  initial begin
    string script;
    string dump_path;
    tb_errors = 0;
    script_lock = 1'b0;
    apb_reset_base = 0;

    // Start both resets high so that their assertion is an edge for every flop
    rst_n = 1'b1;
    presetn = 1'b1;
    #(100);
    rst_n = 1'b0;
    presetn = 1'b0;
    foreach (sensor_go[h]) begin
      sensor_go[h] = 1'b0;
      sensor_busy[h] = 1'b0;
      sensor_stop[h] = 1'b0;
      ring_file[h] = 0;
      ring_generation[h] = 0;
      ring_target[h] = 0;
    end
    if ($value$plusargs("dump=%s", dump_path)) dump_file = $fopen(dump_path, "w");
    else dump_file = $fopen("/dev/null", "w");
    if ($value$plusargs("probe=%s", dump_path)) probe_file = $fopen(dump_path, "w");
    else probe_file = $fopen("/dev/null", "w");
    if (!$value$plusargs("script=%s", script)) begin
      $display("TB ERROR: no +script given");
      finish_test(1);
    end
    repeat (10) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge pclk);
    presetn = 1'b1;
    repeat (10) @(posedge clk);
    $display("%t TB: running %s", $time, script);
    run_script(script);
    finish_test(0);
  end

endmodule
