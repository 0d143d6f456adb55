// Testbench AXI memory with protocol and cube invariant checks

module sfr_tb_axi_mem
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS     = NUM_HEADS_MAX,
  // The fabric testbench replays a phase with exactly the same memory timing. With
  // REPLAY_TIMING the model draws from its own generator, restarted from seed by reseed, picks
  // the next response among IDs in ID order, times write responses from the last beat and
  // fills error read data with random bits. Otherwise it draws from $urandom (or a hash with
  // +mem_hashed) and picks among transactions in arrival order.
  parameter bit REPLAY_TIMING = 1'b0,
  parameter bit CHECK_CUBE    = 1'b1,
  parameter bit CHECK_WINDOWS = 1'b0
) (
  input  logic                                 clk,
  input  logic                                 rst_n,

  // Timing and windows from the testbench
  input  int unsigned                          seed,
  input  logic                                 reseed,
  input  int unsigned                          ready_percent,
  input  int unsigned                          latency_min,
  input  int unsigned                          latency_max,
  input  logic                                 fixed_timing,
  input  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0] window_base,
  input  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0] window_size,

  input  logic [AXI_ID_W-1:0]                  awid,
  input  logic [AXI_ADDR_W-1:0]                awaddr,
  input  logic [AXI_LEN_W-1:0]                 awlen,
  input  logic [2:0]                           awsize,
  input  logic [1:0]                           awburst,
  input  logic [3:0]                           awcache,
  input  logic [2:0]                           awprot,
  input  logic                                 awvalid,
  output logic                                 awready,
  input  logic [AXI_DATA_W-1:0]                wdata,
  input  logic [AXI_STRB_W-1:0]                wstrb,
  input  logic                                 wlast,
  input  logic                                 wvalid,
  output logic                                 wready,
  output logic [AXI_ID_W-1:0]                  bid,
  output logic [1:0]                           bresp,
  output logic                                 bvalid,
  input  logic                                 bready,
  input  logic [AXI_ID_W-1:0]                  arid,
  input  logic [AXI_ADDR_W-1:0]                araddr,
  input  logic [AXI_LEN_W-1:0]                 arlen,
  input  logic [2:0]                           arsize,
  input  logic [1:0]                           arburst,
  input  logic [3:0]                           arcache,
  input  logic [2:0]                           arprot,
  input  logic                                 arvalid,
  output logic                                 arready,
  output logic [AXI_ID_W-1:0]                  rid,
  output logic [AXI_DATA_W-1:0]                rdata,
  output logic [1:0]                           rresp,
  output logic                                 rlast,
  output logic                                 rvalid,
  input  logic                                 rready,

  // Results for the testbench
  output int unsigned                          error_count,
  output int unsigned                          protocol_errors,
  output int unsigned                          window_errors,
  output int unsigned                          write_bursts,
  output int unsigned                          read_bursts,
  output int unsigned                          writes_outstanding,
  output int unsigned                          reads_outstanding,
  output int unsigned                          max_writes,
  output int unsigned                          max_reads,
  output int unsigned                          max_other_writes,
  output int unsigned                          aw_count [1 << AXI_ID_W],
  output int unsigned                          ar_count [1 << AXI_ID_W]
);

  localparam int NUM_IDS = 1 << AXI_ID_W;

  localparam logic [1:0] RESP_OKAY = 2'b00;

  // Cube word states, one per 4-byte sample
  localparam byte unsigned CUBE_EMPTY         = 8'd0;
  localparam byte unsigned CUBE_RANGE_WRITTEN = 8'd1;
  localparam byte unsigned CUBE_RANGE_ACKED   = 8'd2;
  localparam byte unsigned CUBE_RANGE_READ    = 8'd3;
  localparam byte unsigned CUBE_VC_WRITTEN    = 8'd4;
  localparam byte unsigned CUBE_VC_ACKED      = 8'd5;

  localparam int WORDS_PER_BEAT = AXI_DATA_W / 32;

  // Draw channels of the hashed generator
  localparam int DRAW_AWREADY = 0;
  localparam int DRAW_WREADY  = 1;
  localparam int DRAW_ARREADY = 2;
  localparam int DRAW_RVALID  = 3;
  localparam int DRAW_BVALID  = 4;
  localparam int DRAW_B_PICK  = 5;
  localparam int DRAW_R_PICK  = 6;
  localparam int DRAW_RDATA   = 7;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
  } addr_cmd_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [1:0]            resp;
    longint unsigned       due;
    longint unsigned       first_key;
    logic [1:0]            client;
    bit                    complete;
    logic [BURST_BEATS_MAX-1:0][AXI_STRB_W-1:0] strobes;
  } bresp_t;

  typedef struct {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           len;
    int unsigned           beat;
    logic [1:0]            resp;
    longint unsigned       due;
  } rburst_t;

  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    logic [1:0]      resp;
  } err_range_t;

  // Doppler tiles of one cube buffer, in 4-byte words
  typedef struct {
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned tile_words;
    longint unsigned vc_words;
  } tile_map_t;

  // Storage, sparse by 32-byte beat
  logic [AXI_DATA_W-1:0] mem [longint unsigned];
  byte unsigned          cube_state [longint unsigned];

  addr_cmd_t  aw_queue [$];
  wbeat_t     w_queue [$];
  bresp_t     b_pending [$];
  rburst_t    r_pending [$];
  err_range_t err_ranges [$];
  tile_map_t  tile_maps [$];
  bit         tile_fenced [longint unsigned];

  bit              allow_rewrite;
  longint unsigned ignore_lo [$];
  longint unsigned ignore_hi [$];
  int              cube_log;
  int              summary_log;
  int              ar_log;
  longint unsigned cycle;
  int unsigned     w_beat_index;
  int unsigned     other_writes;
  int              b_pick;
  int              r_pick;
  int unsigned     b_extra [4];
  int unsigned     b_extra_head [4][1 << HEAD_W];
  int unsigned     r_extra [4];
  int unsigned     r_extra_head [4][1 << HEAD_W];
  bit              summary_after_gathers;
  longint unsigned phase_start [longint unsigned];
  logic [HEAD_W-1:0] phase_head [longint unsigned];
  logic [31:0]     replay_state;

  // With +mem_hashed every random choice is a hash of the cycle, or of the ID and its own
  // transaction count, so one head's traffic never changes another head's memory timing.
  bit              hashed;
  int unsigned     id_writes [longint unsigned];
  int unsigned     id_reads [longint unsigned];

  // Options of a run
  initial begin
    foreach (b_extra[client]) begin
      string name;
      name = client_name(2'(client));
      if (!$value$plusargs({"mem_b_extra_", name, "=%d"}, b_extra[client])) b_extra[client] = 0;
      if (!$value$plusargs({"mem_r_extra_", name, "=%d"}, r_extra[client])) r_extra[client] = 0;

      // Slow the write responses or the read data of one head's client alone
      for (int head = 0; head < (1 << HEAD_W); head++) begin
        if (!$value$plusargs($sformatf("mem_b_extra_%s_h%0d=%%d", name, head),
                             b_extra_head[client][head])) begin
          b_extra_head[client][head] = 0;
        end
        if (!$value$plusargs($sformatf("mem_r_extra_%s_h%0d=%%d", name, head),
                             r_extra_head[client][head])) begin
          r_extra_head[client][head] = 0;
        end
      end
    end
    summary_after_gathers = $test$plusargs("mem_summary_after_gathers");
    ar_log = 0;
    begin
      string path;
      if ($value$plusargs("mem_ar_log=%s", path)) ar_log = $fopen(path, "w");
    end
    allow_rewrite   = $test$plusargs("mem_allow_rewrite");
    hashed          = $test$plusargs("mem_hashed");
    cube_log        = 0;
    summary_log     = 0;
    error_count     = 0;
    protocol_errors = 0;
    window_errors   = 0;
    write_bursts    = 0;
    read_bursts     = 0;
  end

  function automatic string client_name(input logic [1:0] client);
    case (client)
      CLIENT_CUBE:    return "cube";
      CLIENT_DOPPLER: return "doppler";
      CLIENT_ANGLE:   return "angle";
      default:        return "output";
    endcase
  endfunction

  // Find the cube buffer that holds a byte address, as the first word of its tile map
  function automatic bit buffer_of(input logic [AXI_ADDR_W-1:0] addr,
                                   output longint unsigned buffer);
    longint unsigned word;
    word = longint'(addr) >> 2;
    foreach (tile_maps[i]) begin
      if (word >= tile_maps[i].lo && word < tile_maps[i].hi) begin
        buffer = tile_maps[i].lo;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit in_buffer(input logic [AXI_ADDR_W-1:0] addr,
                                   input longint unsigned buffer);
    longint unsigned found;
    return buffer_of(addr, found) && found == buffer;
  endfunction

  // Open a frame's write-back phase in its cube buffer at its first Doppler write. A range
  // write into a buffer closes a phase that never got its summary (a dropped or aborted frame).
  function automatic void note_write_phase(input addr_cmd_t cmd);
    longint unsigned buffer;
    logic [1:0] client;
    client = cmd.id[AXI_ID_W-1 -: 2];
    if (!summary_after_gathers || !(client == CLIENT_DOPPLER || client == CLIENT_CUBE)) return;
    if (!buffer_of(cmd.addr, buffer)) begin
      if (client == CLIENT_DOPPLER) begin
        fail($sformatf("Doppler write of head %0d at %h lies in no cube buffer",
                       cmd.id[HEAD_W-1:0], cmd.addr));
      end
      return;
    end
    if (client == CLIENT_CUBE) begin
      if (phase_start.exists(buffer)) begin
        phase_start.delete(buffer);
        phase_head.delete(buffer);
      end
    end else if (!phase_start.exists(buffer)) begin
      phase_start[buffer] = cycle;
      phase_head[buffer] = cmd.id[HEAD_W-1:0];
    end
  endfunction

  // Pick the cube buffer of the frame whose summary is written, the head's oldest open phase,
  // because a head's newer frame gets no tile while its older frame has tiles left
  function automatic bit summary_buffer(input logic [HEAD_W-1:0] head,
                                        output longint unsigned buffer);
    longint unsigned candidate;
    bit found;
    found = 1'b0;
    if (phase_start.first(candidate) != 0) begin
      do begin
        if (phase_head[candidate] == head
            && (!found || phase_start[candidate] < phase_start[buffer])) begin
          buffer = candidate;
          found = 1'b1;
        end
      end while (phase_start.next(candidate) != 0);
    end
    return found;
  endfunction

  // Count the gathers and write-backs of one head and cube buffer that are still open
  function automatic int unsigned frame_work_of_head(input logic [HEAD_W-1:0] head,
                                                     input longint unsigned buffer);
    int unsigned open;
    open = 0;
    foreach (r_pending[i]) begin
      if (r_pending[i].id == {CLIENT_ANGLE, head} && in_buffer(r_pending[i].addr, buffer)) open++;
    end
    foreach (aw_queue[i]) begin
      if (aw_queue[i].id == {CLIENT_DOPPLER, head} && in_buffer(aw_queue[i].addr, buffer)) open++;
    end
    foreach (b_pending[i]) begin
      if (b_pending[i].id == {CLIENT_DOPPLER, head}
          && in_buffer(AXI_ADDR_W'(b_pending[i].first_key << 5), buffer)) begin
        open++;
      end
    end
    return open;
  endfunction

  // Check a summary against the open work of its own frame, then close that frame's phase
  function automatic void check_summary(input logic [HEAD_W-1:0] head,
                                        input logic [15:0] frame);
    longint unsigned buffer;
    int unsigned open;
    if (!summary_buffer(head, buffer)) begin
      fail($sformatf("summary of head %0d frame %0d written with no Doppler write of its frame",
                     head, frame));
      return;
    end
    open = frame_work_of_head(head, buffer);
    if (open != 0) begin
      fail($sformatf({"summary of head %0d frame %0d written with %0d gathers or write-backs ",
                      "open in its cube buffer at %h"}, head, frame, open, buffer << 2));
    end
    phase_start.delete(buffer);
    phase_head.delete(buffer);
  endfunction

  // Report a failed memory check
  function automatic void fail(input string message);
    error_count++;
    if (error_count <= 20) $display("%t MEM ERROR: %s", $time, message);
  endfunction

  function automatic void protocol_fail(input string message);
    protocol_errors++;
    fail(message);
  endfunction

  function automatic int unsigned mix(input longint unsigned a, input longint unsigned b);
    longint unsigned z;
    z = 64'(seed) * 64'h9e37_79b9_7f4a_7c15 + a * 64'hbf58_476d_1ce4_e5b9 + b;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return 32'(z ^ (z >> 31));
  endfunction

  // Draw 32 random bits for a channel in this cycle
  function automatic int unsigned draw(input int unsigned channel);
    if (REPLAY_TIMING) begin
      replay_state = replay_state ^ (replay_state << 13);
      replay_state = replay_state ^ (replay_state >> 17);
      replay_state = replay_state ^ (replay_state << 5);
      return replay_state;
    end
    return hashed ? mix(cycle, 64'(channel)) : $urandom;
  endfunction

  function automatic int unsigned draw_below(input int unsigned range, input int unsigned channel);
    int unsigned value;
    value = draw(channel);
    return (range == 0) ? 0 : value % range;
  endfunction

  function automatic bit chance(input int unsigned percent, input int unsigned channel);
    return draw_below(100, channel) < percent;
  endfunction

  // Latency of a transaction, hashed from its ID and its count within that ID and direction
  function automatic longint unsigned latency(input logic [AXI_ID_W-1:0] id, input bit write);
    int unsigned span;
    int unsigned value;
    int unsigned count;
    if (fixed_timing) return longint'(latency_max);
    span = latency_max - latency_min + 1;
    if (!hashed) begin
      value = latency_min + draw_below(span, 0);
      return longint'(value);
    end
    if (write) begin
      count = id_writes.exists(64'(id)) ? id_writes[64'(id)] : 0;
      id_writes[64'(id)] = count + 1;
    end else begin
      count = id_reads.exists(64'(id)) ? id_reads[64'(id)] : 0;
      id_reads[64'(id)] = count + 1;
    end
    value = latency_min + mix(64'(id) * 2 + 64'(write), 64'(count) + 64'h1_0000_0000) % span;
    return longint'(value);
  endfunction

  // Add an address range that answers with an error
  function automatic void add_error_range(input longint unsigned lo, input longint unsigned hi,
                                          input logic [1:0] resp);
    err_range_t range;
    range.lo = lo;
    range.hi = hi;
    range.resp = resp;
    err_ranges.push_back(range);
  endfunction

  function automatic void clear_error_ranges();
    err_ranges.delete();
  endfunction

  // Log the time of every summary record written to a ring
  function automatic void open_summary_log(input int fd);
    summary_log = fd;
  endfunction

  function automatic logic [1:0] response_for(input logic [AXI_ADDR_W-1:0] addr,
                                              input int unsigned len);
    longint unsigned first;
    longint unsigned last;
    first = longint'(addr);
    last  = first + longint'(64'(len) + 64'd1) * longint'(BEAT_BYTES) - 64'd1;
    foreach (err_ranges[i]) begin
      if (first <= err_ranges[i].hi && last >= err_ranges[i].lo) return err_ranges[i].resp;
    end
    return RESP_OKAY;
  endfunction

  // Check a request's attributes, its 4 KB page and its head's window
  function automatic void check_request(input string channel, input logic [AXI_ID_W-1:0] id,
                                        input logic [AXI_ADDR_W-1:0] addr,
                                        input logic [AXI_LEN_W-1:0] len, input logic [2:0] size,
                                        input logic [1:0] burst, input logic [3:0] cache,
                                        input logic [2:0] prot);
    int unsigned head;
    logic [AXI_ADDR_W:0] last_byte;
    head      = int'(id[HEAD_W-1:0]);
    last_byte = {1'b0, addr} + ((AXI_ADDR_W + 1)'(len) + 1) * BEAT_BYTES - 1;
    if ((size != 3'd5) || (burst != 2'b01) || (cache != 4'b0011) || (prot != 3'b000)
        || (32'(len) >= BURST_BEATS_MAX) || (addr[4:0] != 0)) begin
      protocol_fail($sformatf("%s id %0d addr %h len %0d has wrong attributes", channel, id, addr,
                              len));
    end
    if (addr[AXI_ADDR_W-1:12] != last_byte[AXI_ADDR_W-1:12]) begin
      protocol_fail($sformatf("%s id %0d addr %h len %0d crosses 4 KB", channel, id, addr, len));
    end
    if (CHECK_WINDOWS && ((head >= NUM_HEADS) || (addr < window_base[head])
        || (last_byte >= {1'b0, window_base[head]} + {1'b0, window_size[head]}))) begin
      window_errors++;
      fail($sformatf("%s id %0d addr %h len %0d leaves the window of head %0d", channel, id,
                     addr, len, head));
    end
  endfunction

  // Backdoor access for the host model
  function automatic logic [127:0] read_entry(input longint unsigned addr);
    logic [AXI_DATA_W-1:0] beat;
    longint unsigned key;
    key = addr >> 5;
    beat = mem.exists(key) ? mem[key] : '0;
    return addr[4] ? beat[255:128] : beat[127:0];
  endfunction

  function automatic void open_cube_log(input string path);
    cube_log = $fopen(path, "w");
  endfunction

  // Leave an address range out of the cube checks, for a head whose frames are dropped
  function automatic void ignore_cube(input longint unsigned lo, input longint unsigned hi);
    ignore_lo.push_back(lo >> 2);
    ignore_hi.push_back(hi >> 2);
  endfunction

  function automatic bit ignored(input longint unsigned word);
    foreach (ignore_lo[i]) begin
      if (word >= ignore_lo[i] && word < ignore_hi[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Forget the cube state of an address range once its head has drained
  function automatic void forget_cube(input longint unsigned lo, input longint unsigned hi);
    longint unsigned word;
    longint unsigned doomed [$];
    if (cube_state.first(word) != 0) begin
      do begin
        if (word >= (lo >> 2) && word < (hi >> 2)) doomed.push_back(word);
      end while (cube_state.next(word) != 0);
    end
    foreach (doomed[i]) cube_state.delete(doomed[i]);
    tile_fenced.delete();
    doomed.delete();
    if (phase_start.first(word) != 0) begin
      do begin
        if (word >= (lo >> 2) && word < (hi >> 2)) doomed.push_back(word);
      end while (phase_start.next(word) != 0);
    end
    foreach (doomed[i]) begin
      phase_start.delete(doomed[i]);
      phase_head.delete(doomed[i]);
    end
  endfunction

  // Describe the Doppler tiles of a cube buffer, so that gathers are checked against the fence
  function automatic void add_tile_map(input longint unsigned lo, input longint unsigned hi,
                                       input longint unsigned tile_bytes,
                                       input longint unsigned vc_bytes);
    tile_map_t map;
    map.lo = lo >> 2;
    map.hi = hi >> 2;
    map.tile_words = tile_bytes >> 2;
    map.vc_words = vc_bytes >> 2;
    foreach (tile_maps[i]) begin
      if (tile_maps[i].lo == map.lo) begin
        tile_maps[i] = map;
        return;
      end
    end
    tile_maps.push_back(map);
  endfunction

  // Find the tile that holds a word, as its first word and the word's offset in it
  function automatic bit tile_of(input longint unsigned word, output longint unsigned first,
                                 output longint unsigned offset, output longint unsigned vc_words);
    foreach (tile_maps[i]) begin
      if (word >= tile_maps[i].lo && word < tile_maps[i].hi) begin
        offset = (word - tile_maps[i].lo) % tile_maps[i].tile_words;
        first = word - offset;
        vc_words = tile_maps[i].vc_words;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Forget that a tile was found fenced once a new write lands in it
  function automatic void touch_tile(input longint unsigned word);
    longint unsigned first;
    longint unsigned offset;
    longint unsigned vc_words;
    if (tile_of(word, first, offset, vc_words) && tile_fenced.exists(first)) begin
      tile_fenced.delete(first);
    end
  endfunction

  // A tile is fenced when every word of its VC data has its write response
  function automatic bit fenced(input longint unsigned first, input longint unsigned vc_words,
                                output longint unsigned pending_word);
    if (tile_fenced.exists(first)) return 1'b1;
    for (longint unsigned w = first; w < first + vc_words; w++) begin
      if (ignored(w)) continue;
      if (!cube_state.exists(w) || cube_state[w] != CUBE_VC_ACKED) begin
        pending_word = w;
        return 1'b0;
      end
    end
    tile_fenced[first] = 1'b1;
    return 1'b1;
  endfunction

  // Count the transactions of one head that are still open
  function automatic int unsigned open_of_head(input logic [HEAD_W-1:0] head);
    int unsigned open;
    open = 0;
    foreach (aw_queue[i]) if (aw_queue[i].id[HEAD_W-1:0] == head) open++;
    foreach (b_pending[i]) if (b_pending[i].id[HEAD_W-1:0] == head) open++;
    foreach (r_pending[i]) if (r_pending[i].id[HEAD_W-1:0] == head) open++;
    return open;
  endfunction

  // Drop every transaction when the interconnect is reset with the core
  function automatic void clear_transactions();
    aw_queue.delete();
    w_queue.delete();
    b_pending.delete();
    r_pending.delete();
    cube_state.delete();
    tile_fenced.delete();
    phase_start.delete();
    phase_head.delete();
    w_beat_index       = 0;
    writes_outstanding = 0;
    reads_outstanding  = 0;
    other_writes       = 0;
    max_writes         = 0;
    max_reads          = 0;
    max_other_writes   = 0;
    foreach (aw_count[id]) aw_count[id] = 0;
    foreach (ar_count[id]) ar_count[id] = 0;
  endfunction

  // Apply one write beat to memory and to the cube state
  function automatic void write_beat(input addr_cmd_t cmd, input wbeat_t beat,
                                     input logic [1:0] resp);
    longint unsigned key;
    logic [AXI_DATA_W-1:0] old;
    logic [1:0] client;
    key = (longint'(cmd.addr) >> 5) + longint'(w_beat_index);
    client = cmd.id[AXI_ID_W-1 -: 2];
    if (resp == RESP_OKAY) begin
      old = mem.exists(key) ? mem[key] : '0;
      for (int b = 0; b < AXI_STRB_W; b++) begin
        if (beat.strb[b]) old[8*b +: 8] = beat.data[8*b +: 8];
      end
      mem[key] = old;
    end
    if (cube_log != 0 && client == CLIENT_CUBE) begin
      $fdisplay(cube_log, "%h %h %h", key << 5, beat.strb, beat.data);
    end
    if (summary_after_gathers && client == CLIENT_OUTPUT && resp == RESP_OKAY) begin
      for (int half = 0; half < 2; half++) begin
        if (beat.strb[16*half] && beat.data[128*half +: 2] == REC_SUMMARY) begin
          check_summary(cmd.id[HEAD_W-1:0], beat.data[128*half + 8 +: 16]);
        end
      end
    end
    if (summary_log != 0 && client == CLIENT_OUTPUT) begin
      for (int half = 0; half < 2; half++) begin
        if (beat.strb[16*half] && beat.data[128*half +: 2] == REC_SUMMARY) begin
          $fdisplay(summary_log, "summary %0d %0d %0t", cmd.id[HEAD_W-1:0],
                    beat.data[128*half + 8 +: 16], $time);
        end
      end
    end
    if (!CHECK_CUBE) return;
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      logic [3:0] strobes;
      longint unsigned word;
      strobes = beat.strb[4*w +: 4];
      word = key * WORDS_PER_BEAT + longint'(w);
      if (strobes != 4'h0 && strobes != 4'hf) begin
        fail($sformatf("client %0d writes part of a sample at %h", client, word << 2));
      end
      if (strobes != 4'h0 && !ignored(word)
          && (client == CLIENT_CUBE || client == CLIENT_DOPPLER)) begin
        byte unsigned state;
        state = cube_state.exists(word) ? cube_state[word] : CUBE_EMPTY;
        touch_tile(word);
        if (client == CLIENT_CUBE) begin
          if (state == CUBE_RANGE_WRITTEN || (state == CUBE_RANGE_ACKED && !allow_rewrite)) begin
            fail($sformatf("range sample at %h written twice before the Doppler read", word << 2));
          end else if (state == CUBE_VC_WRITTEN) begin
            fail($sformatf("range sample at %h written over an unacknowledged VC write", word << 2));
          end
          cube_state[word] = CUBE_RANGE_WRITTEN;
        end else begin
          if (state == CUBE_VC_WRITTEN || state == CUBE_VC_ACKED) begin
            fail($sformatf("VC sample at %h written twice", word << 2));
          end else if (state != CUBE_RANGE_READ) begin
            fail($sformatf("VC write at %h before its range data was read (state %0d)",
                           word << 2, state));
          end
          cube_state[word] = CUBE_VC_WRITTEN;
        end
      end
    end
  endfunction

  // Apply a write response to the cube state
  function automatic void ack_write(input bresp_t pend);
    if (!CHECK_CUBE || !(pend.client == CLIENT_CUBE || pend.client == CLIENT_DOPPLER)) return;
    for (int i = 0; i < BURST_BEATS_MAX * WORDS_PER_BEAT; i++) begin
      longint unsigned word;
      word = pend.first_key * WORDS_PER_BEAT + longint'(i);
      if (ignored(word)) continue;
      if (pend.strobes[i / WORDS_PER_BEAT][4 * (i % WORDS_PER_BEAT)] && cube_state.exists(word)) begin
        if (pend.client == CLIENT_CUBE && cube_state[word] == CUBE_RANGE_WRITTEN) begin
          cube_state[word] = CUBE_RANGE_ACKED;
        end
        if (pend.client == CLIENT_DOPPLER && cube_state[word] == CUBE_VC_WRITTEN) begin
          cube_state[word] = CUBE_VC_ACKED;
        end
      end
    end
  endfunction

  // Check a read request against the cube phases
  function automatic void check_read(input addr_cmd_t cmd);
    logic [1:0] client;
    client = cmd.id[AXI_ID_W-1 -: 2];
    if (!CHECK_CUBE) return;
    for (int beat = 0; beat <= int'(cmd.len); beat++) begin
      longint unsigned key;
      int vc_words;
      int stale_words;
      key = (longint'(cmd.addr) >> 5) + longint'(beat);
      if (ignored(key * WORDS_PER_BEAT)) continue;
      vc_words = 0;
      stale_words = 0;
      for (int w = 0; w < WORDS_PER_BEAT; w++) begin
        longint unsigned word;
        longint unsigned first;
        longint unsigned offset;
        longint unsigned vc_words;
        longint unsigned pending_word;
        byte unsigned state;
        word = key * WORDS_PER_BEAT + longint'(w);
        state = cube_state.exists(word) ? cube_state[word] : CUBE_EMPTY;
        if (client == CLIENT_ANGLE && tile_of(word, first, offset, vc_words) && offset < vc_words
            && !fenced(first, vc_words, pending_word)) begin
          fail($sformatf("angle gather of %h from the tile at %h before its fence (%h in state %0d)",
                         word << 2, first << 2, pending_word << 2,
                         cube_state.exists(pending_word) ? cube_state[pending_word] : CUBE_EMPTY));
        end
        if (client == CLIENT_DOPPLER) begin
          if (state != CUBE_RANGE_ACKED && state != CUBE_RANGE_READ) begin
            fail($sformatf("Doppler read of %h before its write response (state %0d)",
                           word << 2, state));
          end
        end else if (client == CLIENT_ANGLE) begin
          if (state == CUBE_VC_ACKED) vc_words++;
          else if (state == CUBE_RANGE_READ) stale_words++;
          else begin
            fail($sformatf("angle gather of %h before its VC write response (state %0d)",
                           word << 2, state));
          end
        end
      end
      if (client == CLIENT_ANGLE && vc_words == 0 && stale_words != 0) begin
        fail($sformatf("angle gather of beat %h holding no written-back VC data", key << 5));
      end
    end
  endfunction

  function automatic void mark_read(input longint unsigned key, input logic [1:0] client);
    if (!CHECK_CUBE || client != CLIENT_DOPPLER) return;
    for (int w = 0; w < WORDS_PER_BEAT; w++) begin
      longint unsigned word;
      word = key * WORDS_PER_BEAT + longint'(w);
      if (ignored(word)) continue;
      if (cube_state.exists(word) && cube_state[word] == CUBE_RANGE_ACKED) begin
        cube_state[word] = CUBE_RANGE_READ;
      end
    end
  endfunction

  function automatic logic [AXI_ID_W-1:0] pending_id(input bit is_read, input int index);
    return is_read ? r_pending[index].id : b_pending[index].id;
  endfunction

  function automatic longint unsigned pending_due(input bit is_read, input int index);
    return is_read ? r_pending[index].due : b_pending[index].due;
  endfunction

  function automatic bit pending_ready(input bit is_read, input int index);
    return (is_read || b_pending[index].complete) && pending_due(is_read, index) <= cycle;
  endfunction

  // Pick a random transaction that is due and the oldest of its ID
  function automatic int pick(input bit is_read);
    int candidates [$];
    int oldest [NUM_IDS];
    int count;
    int choice;
    count = is_read ? r_pending.size() : b_pending.size();
    foreach (oldest[id]) oldest[id] = -1;
    for (int i = 0; i < count; i++) begin
      if (oldest[pending_id(is_read, i)] < 0) begin
        oldest[pending_id(is_read, i)] = i;
        if (!REPLAY_TIMING && pending_ready(is_read, i)) candidates.push_back(i);
      end
    end
    if (REPLAY_TIMING) begin
      foreach (oldest[id]) begin
        if (oldest[id] >= 0 && pending_ready(is_read, oldest[id])) candidates.push_back(oldest[id]);
      end
    end
    if (candidates.size() == 0) return -1;

    // Fixed timing answers the earliest due first
    if (fixed_timing) begin
      choice = candidates[0];
      foreach (candidates[i]) begin
        if (pending_due(is_read, candidates[i]) < pending_due(is_read, choice)) choice = candidates[i];
      end
      return choice;
    end
    return candidates[draw_below(candidates.size(), is_read ? DRAW_R_PICK : DRAW_B_PICK)];
  endfunction

  // Accept a read address
  function automatic void accept_read();
    addr_cmd_t cmd;
    rburst_t burst;
    cmd.id   = arid;
    cmd.addr = araddr;
    cmd.len  = int'(arlen);
    check_request("AR", arid, araddr, arlen, arsize, arburst, arcache, arprot);
    check_read(cmd);
    burst.id   = arid;
    burst.addr = araddr;
    burst.len  = int'(arlen);
    burst.beat = 0;
    burst.resp = response_for(araddr, int'(arlen));
    burst.due  = cycle + latency(arid, 1'b0) + longint'(r_extra[arid[AXI_ID_W-1 -: 2]])
                 + longint'(r_extra_head[arid[AXI_ID_W-1 -: 2]][arid[HEAD_W-1:0]]);
    if (ar_log != 0) begin
      $fdisplay(ar_log, "%0d %0d %h %0d %0d", arid[AXI_ID_W-1 -: 2], arid[HEAD_W-1:0], araddr,
                arlen, cycle);
    end
    r_pending.push_back(burst);
    read_bursts++;
    ar_count[arid]++;
    reads_outstanding++;
    if (reads_outstanding > max_reads) max_reads = reads_outstanding;
  endfunction

  // Channel behaviour
  // The model keeps its queues with blocking updates, in order within the cycle, while the
  // channel outputs it drives are nonblocking.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      arready <= 1'b0;
      bvalid  <= 1'b0;
      rvalid  <= 1'b0;
      bid     <= '0;
      bresp   <= '0;
      rid     <= '0;
      rdata   <= '0;
      rresp   <= '0;
      rlast   <= 1'b0;
      b_pick  <= -1;
      r_pick  <= -1;
      clear_transactions();
      replay_state = seed | 32'h1;
      cycle   <= 0;
    end else begin
      cycle <= cycle + 1;
      if (reseed) replay_state = seed | 32'h1;

      // accept write addresses
      if (awvalid && awready) begin
        addr_cmd_t cmd;
        check_request("AW", awid, awaddr, awlen, awsize, awburst, awcache, awprot);
        cmd.id   = awid;
        cmd.addr = awaddr;
        cmd.len  = int'(awlen);
        aw_queue.push_back(cmd);
        note_write_phase(cmd);
        write_bursts++;
        aw_count[awid]++;
        writes_outstanding++;
        if (awid[AXI_ID_W-1 -: 2] != CLIENT_CUBE) other_writes++;
        if (writes_outstanding > max_writes) max_writes = writes_outstanding;
        if (other_writes > max_other_writes) max_other_writes = other_writes;
      end

      // accept write data
      if (wvalid && wready) begin
        wbeat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        w_queue.push_back(beat);
      end

      // retire write beats against their bursts
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        addr_cmd_t cmd;
        wbeat_t beat;
        logic [1:0] resp;
        longint unsigned delay;
        cmd = aw_queue[0];
        beat = w_queue.pop_front();
        resp = response_for(cmd.addr, cmd.len);
        if (w_beat_index == 0) begin
          bresp_t pend;
          pend.id = cmd.id;
          pend.resp = resp;
          pend.first_key = longint'(cmd.addr) >> 5;
          pend.client = cmd.id[AXI_ID_W-1 -: 2];
          pend.complete = 1'b0;
          pend.strobes = '0;
          pend.due = 0;
          b_pending.push_back(pend);
        end

        // Slow responses of one client alone make its transactions overlap
        if (w_beat_index == (REPLAY_TIMING ? cmd.len : 0)) begin
          delay = latency(cmd.id, 1'b1) + longint'(b_extra[cmd.id[AXI_ID_W-1 -: 2]])
                  + longint'(b_extra_head[cmd.id[AXI_ID_W-1 -: 2]][cmd.id[HEAD_W-1:0]]);
          b_pending[b_pending.size() - 1].due = cycle + delay;
        end
        write_beat(cmd, beat, resp);
        if (w_beat_index < BURST_BEATS_MAX) begin
          b_pending[b_pending.size() - 1].strobes[w_beat_index] = beat.strb;
        end
        if (beat.last != (w_beat_index == cmd.len)) begin
          protocol_fail($sformatf("WLAST %0d on beat %0d of a %0d-beat burst at %h", beat.last,
                                  w_beat_index, cmd.len + 1, cmd.addr));
        end
        if (w_beat_index == cmd.len) begin
          b_pending[b_pending.size() - 1].complete = 1'b1;
          void'(aw_queue.pop_front());
          w_beat_index = 0;
        end else begin
          w_beat_index++;
        end
      end

      // The two testbenches drew their read latency before and after the write response
      if (REPLAY_TIMING && arvalid && arready) accept_read();

      // write responses, reordered across IDs
      if (bvalid && bready) begin
        ack_write(b_pending[b_pick]);
        if (b_pending[b_pick].client != CLIENT_CUBE) other_writes--;
        b_pending.delete(b_pick);
        writes_outstanding--;
      end
      if (!bvalid || bready) begin
        int choice;
        choice = pick(1'b0);
        if (REPLAY_TIMING && choice >= 0 && !chance(ready_percent, DRAW_BVALID)) choice = -1;
        if (choice >= 0) begin
          bvalid <= 1'b1;
          bid    <= b_pending[choice].id;
          bresp  <= b_pending[choice].resp;
          b_pick <= choice;
        end else begin
          bvalid <= 1'b0;
          b_pick <= -1;
        end
      end

      // accept read addresses
      if (!REPLAY_TIMING && arvalid && arready) accept_read();

      // read data, interleaved across IDs
      if (rvalid && rready) begin
        mark_read((longint'(r_pending[r_pick].addr) >> 5) + longint'(r_pending[r_pick].beat),
                  r_pending[r_pick].id[AXI_ID_W-1 -: 2]);
        if (r_pending[r_pick].beat == r_pending[r_pick].len) begin
          r_pending.delete(r_pick);
          reads_outstanding--;
        end else begin
          r_pending[r_pick].beat++;
        end
      end
      if (!rvalid || rready) begin
        int choice;
        if (REPLAY_TIMING) begin
          choice = pick(1'b1);
          if (choice >= 0 && !chance(ready_percent, DRAW_RVALID)) choice = -1;
        end else begin
          choice = chance(ready_percent, DRAW_RVALID) ? pick(1'b1) : -1;
        end
        if (choice >= 0) begin
          longint unsigned key;
          key = (longint'(r_pending[choice].addr) >> 5) + longint'(r_pending[choice].beat);
          rvalid <= 1'b1;
          rid    <= r_pending[choice].id;
          rresp  <= r_pending[choice].resp;
          if (REPLAY_TIMING && r_pending[choice].resp != RESP_OKAY) begin
            rdata <= {WORDS_PER_BEAT{draw_below(32'hFFFF_FFFF, DRAW_RDATA)}};
          end else begin
            rdata <= mem.exists(key) ? mem[key] : '0;
          end
          rlast  <= (r_pending[choice].beat == r_pending[choice].len);
          r_pick <= choice;
        end else begin
          rvalid <= 1'b0;
          r_pick <= -1;
        end
      end

      // random ready on the request channels
      awready <= chance(ready_percent, DRAW_AWREADY);
      wready  <= chance(ready_percent, DRAW_WREADY);
      arready <= chance(ready_percent, DRAW_ARREADY);
    end
  end

  /* verilator lint_on BLKSEQ */

endmodule
