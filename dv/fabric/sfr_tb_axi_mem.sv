// AXI memory model for the fabric testbench

module sfr_tb_axi_mem
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = 4
) (
  input  logic                                  clk,
  input  logic                                  rst_n,

  // Settings from the testbench
  input  int unsigned                           seed,
  input  int unsigned                           ready_percent,
  input  int unsigned                           delay_max,
  input  logic                                  reseed,
  input  logic                                  fixed_timing,
  input  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0]  window_base,
  input  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0]  window_size,
  input  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0]  slverr_base,
  input  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0]  decerr_base,
  input  logic [AXI_ADDR_W-1:0]                 error_size,

  input  logic [AXI_ID_W-1:0]                   awid,
  input  logic [AXI_ADDR_W-1:0]                 awaddr,
  input  logic [AXI_LEN_W-1:0]                  awlen,
  input  logic [2:0]                            awsize,
  input  logic [1:0]                            awburst,
  input  logic [3:0]                            awcache,
  input  logic [2:0]                            awprot,
  input  logic                                  awvalid,
  output logic                                  awready,
  input  logic [AXI_DATA_W-1:0]                 wdata,
  input  logic [AXI_STRB_W-1:0]                 wstrb,
  input  logic                                  wlast,
  input  logic                                  wvalid,
  output logic                                  wready,
  output logic [AXI_ID_W-1:0]                   bid,
  output logic [1:0]                            bresp,
  output logic                                  bvalid,
  input  logic                                  bready,
  input  logic [AXI_ID_W-1:0]                   arid,
  input  logic [AXI_ADDR_W-1:0]                 araddr,
  input  logic [AXI_LEN_W-1:0]                  arlen,
  input  logic [2:0]                            arsize,
  input  logic [1:0]                            arburst,
  input  logic [3:0]                            arcache,
  input  logic [2:0]                            arprot,
  input  logic                                  arvalid,
  output logic                                  arready,
  output logic [AXI_ID_W-1:0]                   rid,
  output logic [AXI_DATA_W-1:0]                 rdata,
  output logic [1:0]                            rresp,
  output logic                                  rlast,
  output logic                                  rvalid,
  input  logic                                  rready,

  // Results for the testbench
  output int unsigned                           protocol_errors,
  output int unsigned                           window_errors,
  output int unsigned                           max_reads,
  output int unsigned                           max_writes,
  output int unsigned                           max_other_writes,
  output int unsigned                           reads_outstanding,
  output int unsigned                           writes_outstanding,
  output int unsigned                           aw_count [16],
  output int unsigned                           ar_count [16]
);

  localparam int NUM_IDS = 16;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
    int unsigned           beat;
    logic [1:0]            resp;
    longint unsigned       ready_time;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } beat_t;

  logic [AXI_DATA_W-1:0] mem [logic [AXI_ADDR_W-6:0]];
  burst_t                w_wait_q [$];
  beat_t                 w_beat_q [$];
  burst_t                b_q [NUM_IDS][$];
  burst_t                r_q [NUM_IDS][$];
  longint unsigned       now;
  int unsigned           other_writes;
  logic [31:0]           rng;

  // Draw from a xorshift generator
  function automatic int unsigned draw(input int unsigned range);
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return (range == 0) ? 0 : (rng % range);
  endfunction

  // Classify an address for error injection
  function automatic logic [1:0] resp_of(input logic [AXI_ADDR_W-1:0] addr);
    for (int head = 0; head < NUM_HEADS; head++) begin
      if ((addr >= slverr_base[head]) && (addr < slverr_base[head] + error_size)) return 2'b10;
      if ((addr >= decerr_base[head]) && (addr < decerr_base[head] + error_size)) return 2'b11;
    end
    return 2'b00;
  endfunction

  // Check one address request against the master's rules
  function automatic void check_request(input string channel, input logic [AXI_ID_W-1:0] id,
                                        input logic [AXI_ADDR_W-1:0] addr,
                                        input logic [AXI_LEN_W-1:0] len, input logic [2:0] size,
                                        input logic [1:0] burst, input logic [3:0] cache,
                                        input logic [2:0] prot);
    int unsigned head;
    logic [AXI_ADDR_W:0] last_byte;
    head      = int'(id[1:0]);
    last_byte = {1'b0, addr} + ((AXI_ADDR_W + 1)'(len) + 1) * 32 - 1;
    if ((size != 3'd5) || (burst != 2'b01) || (cache != 4'b0011) || (prot != 3'b000)
        || (len > 15) || (addr[4:0] != 0)) begin
      $display("ERROR: %s id %0d addr %h len %0d has wrong attributes", channel, id, addr, len);
      protocol_errors++;
    end
    if (addr[39:12] != last_byte[39:12]) begin
      $display("ERROR: %s id %0d addr %h len %0d crosses 4 KB", channel, id, addr, len);
      protocol_errors++;
    end
    if ((head >= NUM_HEADS) || (addr < window_base[head])
        || (last_byte >= {1'b0, window_base[head]} + {1'b0, window_size[head]})) begin
      $display("ERROR: %s id %0d addr %h len %0d leaves the window of head %0d",
               channel, id, addr, len, head);
      window_errors++;
    end
  endfunction

  // Merge a beat into memory under its strobes
  function automatic void write_beat(input logic [AXI_ADDR_W-1:0] addr, input beat_t beat);
    logic [AXI_DATA_W-1:0] old;
    old = mem.exists(addr[AXI_ADDR_W-1:5]) ? mem[addr[AXI_ADDR_W-1:5]] : '0;
    for (int b = 0; b < AXI_STRB_W; b++) begin
      if (beat.strb[b]) old[8*b +: 8] = beat.data[8*b +: 8];
    end
    mem[addr[AXI_ADDR_W-1:5]] = old;
  endfunction

  // Pick a random ID whose oldest response is due
  function automatic int pick_due(input bit is_read);
    int candidates [$];
    for (int id = 0; id < NUM_IDS; id++) begin
      if (is_read && (r_q[id].size() != 0) && (r_q[id][0].ready_time <= now)) candidates.push_back(id);
      if (!is_read && (b_q[id].size() != 0) && (b_q[id][0].ready_time <= now)) candidates.push_back(id);
    end
    if (candidates.size() == 0) return -1;
    if (fixed_timing) begin
      int oldest;
      oldest = candidates[0];
      foreach (candidates[i]) begin
        if ((is_read ? r_q[candidates[i]][0].ready_time : b_q[candidates[i]][0].ready_time)
            < (is_read ? r_q[oldest][0].ready_time : b_q[oldest][0].ready_time)) begin
          oldest = candidates[i];
        end
      end
      return oldest;
    end
    return candidates[draw(candidates.size())];
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      w_wait_q.delete();
      w_beat_q.delete();
      for (int id = 0; id < NUM_IDS; id++) begin
        b_q[id].delete();
        r_q[id].delete();
      end
      other_writes       = 0;
      reads_outstanding  = 0;
      writes_outstanding = 0;
      rng                = seed | 32'h1;
      now                = 0;
      protocol_errors    = 0;
      window_errors      = 0;
      max_reads          = 0;
      max_writes         = 0;
      max_other_writes   = 0;
      for (int id = 0; id < NUM_IDS; id++) begin
        aw_count[id] = 0;
        ar_count[id] = 0;
      end
    end else begin
      now++;
      if (reseed) rng = seed | 32'h1;

      // Accept write addresses
      if (awvalid && awready) begin
        burst_t burst;
        check_request("AW", awid, awaddr, awlen, awsize, awburst, awcache, awprot);
        burst.id   = awid;
        burst.addr = awaddr;
        burst.len  = int'(awlen);
        burst.beat = 0;
        burst.resp = resp_of(awaddr);
        burst.ready_time = 0;
        w_wait_q.push_back(burst);
        aw_count[awid]++;
        writes_outstanding++;
        if (awid[3:2] != CLIENT_CUBE) other_writes++;
        if (writes_outstanding > max_writes) max_writes = writes_outstanding;
        if (other_writes > max_other_writes) max_other_writes = other_writes;
      end

      // Accept write data, possibly ahead of its address
      if (wvalid && wready) begin
        beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_beat_q.push_back(beat);
      end

      // Pair data beats with addresses in order
      while ((w_wait_q.size() != 0) && (w_beat_q.size() != 0)) begin
        beat_t beat;
        beat = w_beat_q.pop_front();
        if (beat.last != (w_wait_q[0].beat == w_wait_q[0].len)) begin
          $display("ERROR: WLAST %0b at beat %0d of a %0d-beat burst", beat.last,
                   w_wait_q[0].beat, w_wait_q[0].len + 1);
          protocol_errors++;
        end
        if (w_wait_q[0].resp == 2'b00) begin
          write_beat(w_wait_q[0].addr + AXI_ADDR_W'(w_wait_q[0].beat * 32), beat);
        end
        if (w_wait_q[0].beat == w_wait_q[0].len) begin
          burst_t done;
          done = w_wait_q.pop_front();
          done.ready_time = now + (fixed_timing ? delay_max : draw(delay_max + 1));
          b_q[done.id].push_back(done);
        end else begin
          w_wait_q[0].beat++;
        end
      end

      // Accept read addresses
      if (arvalid && arready) begin
        burst_t burst;
        check_request("AR", arid, araddr, arlen, arsize, arburst, arcache, arprot);
        burst.id   = arid;
        burst.addr = araddr;
        burst.len  = int'(arlen);
        burst.beat = 0;
        burst.resp = resp_of(araddr);
        burst.ready_time = now + (fixed_timing ? delay_max : draw(delay_max + 1));
        r_q[arid].push_back(burst);
        ar_count[arid]++;
        reads_outstanding++;
        if (reads_outstanding > max_reads) max_reads = reads_outstanding;
      end

      // Write responses, any due ID first
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        writes_outstanding--;
        if (bid[3:2] != CLIENT_CUBE) other_writes--;
      end
      if (!bvalid || bready) begin
        int id;
        id = pick_due(1'b0);
        if ((id >= 0) && (draw(100) < ready_percent)) begin
          burst_t done;
          done = b_q[id].pop_front();
          bvalid <= 1'b1;
          bid    <= done.id;
          bresp  <= done.resp;
        end
      end

      // Read data, beats of different IDs interleaved
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        if (rlast) reads_outstanding--;
      end
      if (!rvalid || rready) begin
        int id;
        id = pick_due(1'b1);
        if ((id >= 0) && (draw(100) < ready_percent)) begin
          logic [AXI_ADDR_W-1:0] addr;
          addr   = r_q[id][0].addr + AXI_ADDR_W'(r_q[id][0].beat * 32);
          rvalid <= 1'b1;
          rid    <= AXI_ID_W'(id);
          rresp  <= r_q[id][0].resp;
          rdata  <= (r_q[id][0].resp != 2'b00) ? {8{draw(32'hFFFF_FFFF)}}
                  : (mem.exists(addr[AXI_ADDR_W-1:5]) ? mem[addr[AXI_ADDR_W-1:5]] : '0);
          rlast  <= (r_q[id][0].beat == r_q[id][0].len);
          if (r_q[id][0].beat == r_q[id][0].len) begin
            void'(r_q[id].pop_front());
          end else begin
            r_q[id][0].beat++;
          end
        end
      end

      // Random backpressure on every address and data channel
      awready <= (draw(100) < ready_percent);
      wready  <= (draw(100) < ready_percent);
      arready <= (draw(100) < ready_percent);
    end
  end

endmodule
