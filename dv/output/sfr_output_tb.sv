// Point output testbench

module sfr_output_tb;
  import sfr_pkg::*;

  parameter int  NH          = NUM_HEADS_MAX;
  localparam int NS          = NUM_SLOTS;
  localparam int WATCHDOG    = 400000;

  // Host modes for the ring read pointer
  localparam int HOST_PROMPT = 0;
  localparam int HOST_LAG    = 1;
  localparam int HOST_HOLD   = 2;

  // One frame of one head, as the scheduler sees it
  class frame_c;
    int          head;
    int          slot;
    int          epoch;
    int          number;
    int          points;
    int          excess;
    bit          sat;
    bit          late;
    logic [13:0] wide;
    int          popped;
    bit          started;
    bit          marker_popped;
    bit          marker_taken;
    bit          released;
    bit          aborted;
    longint      abort_cycle;
    bit          skipped_any;
    int          written;
    int          drops;
    bit          summary_written;
    bit          summary_dropped;
    bit          summary_err;
    bit          summary_reported;
    longint      summary_bresp_cycle;
    logic [127:0] point_rec[$];
  endclass

  // One message taken by point output
  class msg_c;
    frame_c       frame;
    bit           frame_end;
    bit           stale_at_accept;
    int           epoch;
    logic [127:0] record;
    int           excess;
    longint       accept_cycle;
    int unsigned  rd_at_accept;
    bit           presented;
  endclass

  typedef int unsigned rd_vec_t[NH];

  // One ring burst seen on the fabric ports
  class burst_c;
    int           id;
    int           head;
    sfr_mem_req_t req;
    longint       present_cycle;
    int unsigned  rd_at_present;
    rd_vec_t      rd_beats[$];
    logic [AXI_DATA_W-1:0] data[$];
    logic [AXI_STRB_W-1:0] strb[$];
    int           entries;
    int unsigned  first_entry;
    bit           err;
    longint       due;
    longint       bresp_cycle;
    msg_c         msgs[$];
  endclass

  // Knobs
  string       test_name;
  int          frames_per_head;
  int          points_max;
  int          excess_pct;
  int          pop_pct;
  int          req_ready_pct;
  int          wdat_ready_pct;
  int          lat_min;
  int          lat_max;
  int          err_pct;
  int          aborts_wanted;
  int          epoch_only_pct;
  int          stall_test;
  int          stall_on;
  int          stall_off;
  int          ring_full_test;
  int          reset_test;
  int          lag_pct;
  int          trace_head;
  int          host_mode[NH];
  int          ring_log2[NH];

  // Status
  int          errors;
  int          checks;
  longint      cycle;
  bit          done;

  logic clk;
  logic rst_n;

  // DUT ports
  sfr_ring_cfg_t [NH-1:0]                        ctrl_ring;
  logic          [NH-1:0][NS-1:0][EPOCH_W-1:0]   sched_slot_epoch;
  logic          [NH-1:0][NS-1:0]                sched_slot_sat;
  logic          [NH-1:0][NS-1:0]                sched_slot_late;
  logic          [NH-1:0][NS-1:0][13:0]          ingest_slot_wide;
  logic          [NH-1:0]                        sched_head_purge;
  logic                                          sched_detect_pop_valid;
  logic          [HEAD_W-1:0]                    sched_detect_pop_head;
  logic                                          angle_output_valid;
  logic                                          angle_output_ready;
  sfr_rec_msg_t                                  angle_output_msg;
  logic          [NH-1:0]                        output_sched_room;
  logic                                          output_sched_summary_valid;
  sfr_tag_t                                      output_sched_summary;
  logic          [NH-1:0][NS-1:0]                output_sched_busy;
  logic          [NH-1:0][31:0]                  output_ctrl_wr_ptr;
  sfr_head_evt_t [NH-1:0]                        output_ctrl_evt;
  logic                                          output_fabric_req_valid;
  logic                                          output_fabric_req_ready;
  sfr_mem_req_t                                  output_fabric_req;
  logic                                          output_fabric_wdat_valid;
  logic                                          output_fabric_wdat_ready;
  sfr_mem_wdat_t                                 output_fabric_wdat;
  logic                                          fabric_output_bresp_valid;
  sfr_mem_bresp_t                                fabric_output_bresp;
  sfr_ecc_ctl_t                                  ctrl_output_ecc;
  sfr_ecc_evt_t  [1:0]                           output_ctrl_ecc;

  sfr_output #(
    .NUM_HEADS (NH)
  ) u_dut (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .ctrl_ring                  (ctrl_ring),
    .sched_slot_epoch           (sched_slot_epoch),
    .sched_slot_sat             (sched_slot_sat),
    .sched_slot_late            (sched_slot_late),
    .ingest_slot_wide           (ingest_slot_wide),
    .sched_head_purge           (sched_head_purge),
    .sched_detect_pop_valid     (sched_detect_pop_valid),
    .sched_detect_pop_head      (sched_detect_pop_head),
    .angle_output_valid         (angle_output_valid),
    .angle_output_ready         (angle_output_ready),
    .angle_output_msg           (angle_output_msg),
    .output_sched_room          (output_sched_room),
    .output_sched_summary_valid (output_sched_summary_valid),
    .output_sched_summary       (output_sched_summary),
    .output_sched_busy          (output_sched_busy),
    .output_ctrl_wr_ptr         (output_ctrl_wr_ptr),
    .output_ctrl_evt            (output_ctrl_evt),
    .output_fabric_req_valid    (output_fabric_req_valid),
    .output_fabric_req_ready    (output_fabric_req_ready),
    .output_fabric_req          (output_fabric_req),
    .output_fabric_wdat_valid   (output_fabric_wdat_valid),
    .output_fabric_wdat_ready   (output_fabric_wdat_ready),
    .output_fabric_wdat         (output_fabric_wdat),
    .fabric_output_bresp_valid  (fabric_output_bresp_valid),
    .fabric_output_bresp        (fabric_output_bresp),
    .ctrl_output_ecc            (ctrl_output_ecc),
    .output_ctrl_ecc            (output_ctrl_ecc)
  );

  // Scheduler and host state
  frame_c      frames[NH][$];
  int          next_frame[NH];
  frame_c      slot_frame[NH][NS];
  bit          slot_busy[NH][NS];
  int          epoch[NH][NS];
  bit          purge[NH];
  longint      purge_since[NH];
  int          aborts_done;
  longint      last_pop;
  int unsigned rd_ptr[NH];

  // Angle engine model: popped items wait here in pop order
  msg_c        angle_q[$];
  longint      angle_due[$];
  int          angle_items[NH][NS];
  longint      last_accept[NH][NS];

  // Scoreboard state
  msg_c        taken[NH][$];
  int          cursor[NH];
  int unsigned next_entry[NH];
  burst_c      aw_q[$];
  burst_c      w_q[$];
  burst_c      w_open;
  burst_c      resp_q[NH][$];
  int unsigned wr_seen[NH];
  int unsigned resp_total[NH];
  int          idle_cycles;
  int unsigned resp_sums[NH][$];
  longint      resp_times[NH][$];
  int          burst_count;
  longint      req_present;
  longint      wdat_present;
  int unsigned req_present_rd[NH];
  int unsigned beat_present_rd[NH];
  bit          req_valid_prev;
  bit          wdat_valid_prev;
  logic [2*NH-1:0] busy_hist[$];

  // Statistics
  int          stat_stale;
  int          stat_aborted_written;
  int          stat_aborted_discarded;
  int          stat_held_max;
  longint      stall_cycles;
  bit          stall_now;
  bit          room_low_seen[NH];
  bit          work_gap[NH];
  int          stat_room_windows;
  bit          stall_was[NH];

  // Mid-traffic reset
  bit          reset_done;
  int          reset_left;

  // Event counters
  int          evt_ring_drop[NH];
  int          evt_summary_drop[NH];
  int          evt_frame_done[NH];
  int          pops_outstanding[NH];
  int          beats_taken[NH];

  function automatic int ring_size(int head);
    int lg;
    lg = ring_log2[head];
    if (lg < 6) lg = 6;
    if (lg > 16) lg = 16;
    return 1 << lg;
  endfunction

  function automatic int pct(int value);
    return ($urandom_range(99, 0) < value) ? 1 : 0;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $display("output tb: ERROR cycle %0d: %s", cycle, text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  // Build a point record with the field layout of the specification
  function automatic logic [127:0] point_record(int head, int number, bit zero_data);
    logic [127:0] rec;
    rec = '0;
    rec[1:0]  = 2'd1;
    rec[3:2]  = 2'(head);
    rec[23:8] = 16'(number);
    if (!zero_data) begin
      rec[7:4]    = 4'($urandom);
      rec[33:24]  = 10'($urandom);
      rec[42:34]  = 9'($urandom);
      rec[54:43]  = 12'($urandom);
      rec[64:55]  = 10'($urandom);
      rec[96:65]  = 32'($urandom) | 32'h1;
      rec[104:97] = 8'($urandom);
    end
    return rec;
  endfunction

  function automatic logic [127:0] marker_record(int head, int number);
    logic [127:0] rec;
    rec = '0;
    rec[1:0]  = 2'd2;
    rec[3:2]  = 2'(head);
    rec[23:8] = 16'(number);
    return rec;
  endfunction

  // Expected summary of a frame from what the ring received
  function automatic logic [127:0] summary_record(frame_c frame, int excess);
    logic [127:0] rec;
    int dropped;
    rec = '0;
    dropped = excess + frame.drops;
    if (dropped > 8191) dropped = 8191;
    rec[1:0]   = 2'd2;
    rec[3:2]   = 2'(frame.head);
    rec[23:8]  = 16'(frame.number);
    rec[36:24] = 13'(frame.written);
    rec[49:37] = 13'(dropped);
    rec[50]    = frame.sat;
    rec[51]    = (excess != 0);
    rec[52]    = (frame.drops != 0);
    rec[53]    = frame.late;
    rec[67:54] = frame.wide;
    return rec;
  endfunction

  // Frame lists
  task automatic make_frames();
    int number;
    for (int h = 0; h < NH; h++) begin
      number = $urandom_range(1000, 0);
      for (int f = 0; f < frames_per_head; f++) begin
        frame_c frame;
        frame = new();
        frame.head   = h;
        frame.number = (number + f) & 16'hffff;
        frame.points = $urandom_range(points_max, 0);
        frame.excess = pct(excess_pct) ? $urandom_range(40, 1) : 0;
        frame.sat    = 1'(pct(30));
        frame.late   = 1'(pct(20));
        frame.wide   = 14'($urandom);
        if (ring_full_test && h < 2) begin
          if (f == 0) begin
            frame.points = 70;
            frame.excess = 8190;
          end else if (f == 1) begin
            frame.points = 5;
            frame.excess = 0;
          end else begin
            frame.points = 20;
          end
        end
        for (int p = 0; p < frame.points; p++) begin
          frame.point_rec.push_back(point_record(h, frame.number, 1'b0));
        end
        frames[h].push_back(frame);
      end
    end
  endtask

  // Knobs per test
  task automatic set_test();
    frames_per_head = 12;
    points_max      = 40;
    excess_pct      = 20;
    pop_pct         = 70;
    req_ready_pct   = 100;
    wdat_ready_pct  = 100;
    lat_min         = 2;
    lat_max         = 6;
    err_pct         = 0;
    aborts_wanted   = 0;
    epoch_only_pct  = 0;
    stall_test      = 0;
    stall_on        = 0;
    stall_off       = 1;
    reset_test      = 0;
    lag_pct         = 3;
    ring_full_test  = 0;
    for (int h = 0; h < NH; h++) begin
      host_mode[h] = HOST_PROMPT;
      ring_log2[h] = 6 + h;
    end
    case (test_name)
      "basic": begin
      end
      "backpressure": begin
        req_ready_pct  = 40;
        wdat_ready_pct = 50;
        lat_min        = 1;
        lat_max        = 80;
        frames_per_head = 20;
        lag_pct         = 1;
        for (int h = 0; h < NH; h++) host_mode[h] = HOST_LAG;
        ring_log2[1] = 8;
      end
      "ring_full": begin
        frames_per_head = 4;
        ring_full_test  = 1;
        host_mode[0]    = HOST_HOLD;
        host_mode[1]    = HOST_HOLD;
        ring_log2[0]    = 6;
        ring_log2[1]    = 3;
      end
      "ring_full_slow": begin
        frames_per_head = 4;
        ring_full_test  = 1;
        host_mode[0]    = HOST_HOLD;
        host_mode[1]    = HOST_HOLD;
        ring_log2[0]    = 6;
        ring_log2[1]    = 3;
        lat_min         = 150;
        lat_max         = 200;
      end
      "abort": begin
        frames_per_head = 24;
        aborts_wanted   = 12;
        req_ready_pct   = 60;
        wdat_ready_pct  = 60;
        lat_min         = 1;
        lat_max         = 40;
        stall_on        = 300;
        stall_off       = 700;
        for (int h = 0; h < NH; h++) ring_log2[h] = 12;
      end
      "reset": begin
        reset_test     = 1;
        req_ready_pct  = 60;
        wdat_ready_pct = 70;
        lat_max        = 30;
      end
      "stale_epoch": begin
        frames_per_head = 24;
        aborts_wanted   = 12;
        epoch_only_pct  = 100;
        req_ready_pct   = 60;
        wdat_ready_pct  = 60;
        lat_min         = 1;
        lat_max         = 40;
        for (int h = 0; h < NH; h++) ring_log2[h] = 12;
      end
      "errors": begin
        err_pct       = 15;
        req_ready_pct = 70;
        lat_max       = 30;
      end
      "stall": begin
        stall_test      = 1;
        stall_on        = 2000;
        stall_off       = 1000;
        pop_pct         = 100;
        points_max      = 80;
        frames_per_head = 10;
        for (int h = 0; h < NH; h++) ring_log2[h] = 12;
      end
      default: begin
        $display("output tb: ERROR unknown test %s", test_name);
        $finish;
      end
    endcase
  endtask

  // Ring configuration
  task automatic set_rings();
    for (int h = 0; h < NH; h++) begin
      ctrl_ring[h].base      = {8'($urandom_range(200, 0)), 20'($urandom), 7'($urandom), 5'd0};
      ctrl_ring[h].size_log2 = 5'(ring_log2[h]);
      ctrl_ring[h].rd_ptr    = '0;
      rd_ptr[h]              = 0;
    end
  endtask

  // Clock and reset
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "basic";
    if (!$value$plusargs("trace_head=%d", trace_head)) trace_head = -1;
    set_test();
    make_frames();
    set_rings();
    $display("output tb: test %s, %0d frames per head, rings of %0d %0d %0d %0d entries", test_name,
             frames_per_head, ring_size(0), ring_size(1), ring_size(2), ring_size(3));
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  // Drive inputs at the falling edge so that every posedge samples settled values
  initial begin
    sched_slot_epoch          = '0;
    sched_slot_sat            = '0;
    sched_slot_late           = '0;
    ingest_slot_wide          = '0;
    sched_head_purge          = '0;
    sched_detect_pop_valid    = 1'b0;
    sched_detect_pop_head     = '0;
    angle_output_valid        = 1'b0;
    angle_output_msg          = '0;
    output_fabric_req_ready   = 1'b0;
    output_fabric_wdat_ready  = 1'b0;
    fabric_output_bresp_valid = 1'b0;
    fabric_output_bresp       = '0;
    ctrl_output_ecc           = '0;
    for (int h = 0; h < NH; h++) begin
      for (int s = 0; s < NS; s++) begin
        epoch[h][s] = $urandom_range(15, 0);
        sched_slot_epoch[h][s] = 4'(epoch[h][s]);
      end
    end
    last_pop = -10;
  end

  // Sample at the rising edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;
      sample();
    end
  end

  always @(negedge clk) begin
    if (reset_left > 0) begin
      check_in_reset();
      reset_left--;
      if (reset_left == 0) begin
        reset_model();
        rst_n = 1'b1;
        $display("output tb: cycle %0d reset released", cycle);
      end
    end else if (rst_n && !done) begin
      drive();
    end
  end

  // Sample every port in the cycle that ends at this edge
  task automatic sample();
    logic [2*NH-1:0] busy_now;

    // Keep the busy history for the hold checks
    for (int h = 0; h < NH; h++) begin
      for (int s = 0; s < NS; s++) busy_now[h*NS+s] = output_sched_busy[h][s];
    end
    busy_hist.push_back(busy_now);

    // Take a message from the angle model
    if (angle_output_valid && angle_output_ready) take_message();

    // Fabric request and write data
    sample_fabric();

    // Write response delivered in this cycle
    if (fabric_output_bresp_valid) begin
      burst_c b;
      int h;
      h = int'(fabric_output_bresp.head);
      b = resp_q[h].pop_front();
      b.bresp_cycle = cycle;
      if (trace_head == h) begin
        $display("output tb: trace cycle %0d response to burst %0d, %0d entries from %0d, err %0d", cycle, b.id,
                 b.entries, b.first_entry, fabric_output_bresp.err);
      end
      resp_total[h] += b.entries;
      resp_sums[h].push_back(resp_total[h]);
      resp_times[h].push_back(cycle);
      respond(b);
    end

    // Write pointers and events
    for (int h = 0; h < NH; h++) sample_wr_ptr(h);
    sample_events();

    // Summary reports
    if (output_sched_summary_valid) take_report();

    // Scheduler slot release and drains
    release_slots();
    check_room();
  endtask

  task automatic take_message();
    msg_c m;
    m = angle_q.pop_front();
    void'(angle_due.pop_front());
    m.accept_cycle    = cycle;
    m.rd_at_accept    = rd_ptr[m.frame.head];
    m.stale_at_accept = (m.epoch != epoch[m.frame.head][m.frame.slot]);
    if (trace_head == m.frame.head) begin
      $display("output tb: trace cycle %0d took %s of frame %0d, read pointer %0d", cycle,
               m.frame_end ? "marker" : "record", m.frame.number, m.rd_at_accept);
    end
    check(angle_output_msg.tag.head == 2'(m.frame.head), "message head");
    taken[m.frame.head].push_back(m);
    angle_items[m.frame.head][m.frame.slot]--;
    last_accept[m.frame.head][m.frame.slot] = cycle;
    pops_outstanding[m.frame.head]--;
    if (m.frame_end && !m.stale_at_accept) m.frame.marker_taken = 1'b1;
  endtask

  task automatic sample_fabric();
    // Presentation times of a request and of a burst's first beat
    if (trace_head >= 0 && output_fabric_req_valid && !req_valid_prev) begin
      $display("output tb: trace cycle %0d request of head %0d at %h len %0d", cycle, output_fabric_req.tag.head,
               output_fabric_req.addr, output_fabric_req.len);
    end
    if (output_fabric_req_valid && !req_valid_prev) begin
      req_present = cycle;
      for (int h = 0; h < NH; h++) req_present_rd[h] = rd_ptr[h];
    end
    if (output_fabric_wdat_valid && !wdat_valid_prev) begin
      for (int h = 0; h < NH; h++) beat_present_rd[h] = rd_ptr[h];
      if (w_open == null) begin
        wdat_present = cycle;
      end
    end
    req_valid_prev  = output_fabric_req_valid && !output_fabric_req_ready;
    wdat_valid_prev = output_fabric_wdat_valid && !output_fabric_wdat_ready;

    if (output_fabric_req_valid && output_fabric_req_ready) begin
      burst_c b;
      b = new();
      b.id            = burst_count++;
      b.req           = output_fabric_req;
      b.head          = int'(output_fabric_req.tag.head);
      b.present_cycle = req_present;
      b.rd_at_present = req_present_rd[b.head];
      aw_q.push_back(b);
    end

    if (output_fabric_wdat_valid && output_fabric_wdat_ready) begin
      if (w_open == null) begin
        w_open = new();
        w_open.present_cycle = wdat_present;
        w_open.rd_at_present = 0;
      end
      w_open.data.push_back(output_fabric_wdat.data);
      w_open.rd_beats.push_back(beat_present_rd);
      w_open.strb.push_back(output_fabric_wdat.strb);
      if (output_fabric_wdat.last) begin
        w_q.push_back(w_open);
        w_open = null;
      end else begin
        check(w_open.data.size() < BURST_BEATS_MAX, "burst of more than 16 beats without WLAST");
      end
    end

    // Pair bursts with their beats in request order
    while (aw_q.size() > 0 && w_q.size() > 0) begin
      burst_c a;
      burst_c w;
      a = aw_q.pop_front();
      w = w_q.pop_front();
      a.data     = w.data;
      a.strb     = w.strb;
      a.rd_beats = w.rd_beats;
      if (w.present_cycle < a.present_cycle) a.present_cycle = w.present_cycle;
      score_burst(a);
    end
  endtask

  // Check one complete ring burst against the expected record stream
  task automatic score_burst(burst_c b);
    int h;
    int size;
    int unsigned first;
    int unsigned slot_entry;
    longint expected_addr;
    int half_first;
    int count;
    bit ended;
    string text;

    h    = b.head;
    size = ring_size(h);
    first = next_entry[h];
    slot_entry = first % size;
    expected_addr = longint'(ctrl_ring[h].base) + longint'((slot_entry >> 1) * 32);
    check(b.data.size() == int'(b.req.len) + 1,
          $sformatf("head %0d burst of len %0d carried %0d beats", h, b.req.len, b.data.size()));
    check(longint'(b.req.addr) == expected_addr,
          $sformatf("head %0d burst at %h, expected %h for entry %0d", h, b.req.addr, expected_addr, first));
    check((int'(b.req.addr[11:0]) + 32 * (int'(b.req.len) + 1)) <= 4096,
          $sformatf("head %0d burst at %h crosses a 4 KB boundary", h, b.req.addr));

    // Entries from the strobes: a contiguous run from the entry after the last one written
    half_first = first & 1;
    count = 0;
    ended = 1'b0;
    for (int beat = 0; beat < b.data.size(); beat++) begin
      for (int half = 0; half < 2; half++) begin
        logic [15:0] strobe;
        strobe = b.strb[beat][half*16 +: 16];
        if (beat == 0 && half < half_first) begin
          check(strobe == '0, $sformatf("head %0d burst strobes below its first entry", h));
        end else if (strobe == 16'hffff && !ended) begin
          count++;
        end else begin
          check(strobe == '0, $sformatf("head %0d burst strobes %h not a whole record or a gap", h, strobe));
          ended = 1'b1;
        end
      end
    end
    check(count > 0, $sformatf("head %0d burst with no record", h));
    check(!ended || (count + half_first) > 2 * (b.data.size() - 1),
          $sformatf("head %0d burst ends early with %0d records in %0d beats", h, count, b.data.size()));
    check(slot_entry + count <= size, $sformatf("head %0d burst runs past the end of the ring", h));
    b.entries     = count;
    b.first_entry = first;
    if (trace_head == h) begin
      $display("output tb: trace cycle %0d burst %0d presented %0d, entries %0d from %0d, read pointer then %0d now %0d",
               cycle, b.id, b.present_cycle, count, first, b.rd_at_present, rd_ptr[h]);
    end

    // Match each entry with the taken messages
    for (int k = 0; k < count; k++) begin
      int beat;
      int half;
      logic [127:0] entry;
      msg_c m;
      int unsigned rd_seen;
      beat  = (half_first + k) / 2;
      half  = (half_first + k) % 2;
      entry = b.data[beat][half*128 +: 128];

      // The entry was allocated before its beat or the request was first offered
      rd_seen = b.rd_beats[beat][h];
      if ($signed(b.rd_at_present - rd_seen) < 0) rd_seen = b.rd_at_present;
      m = match_entry(h, entry, b, rd_seen);
      if (trace_head == h && m != null) begin
        $display("output tb: trace entry %0d %s of frame %0d taken in cycle %0d", first + k,
                 m.frame_end ? "summary" : "record", m.frame.number, m.accept_cycle);
      end
      if (m != null) begin
        b.msgs.push_back(m);
        if (m.frame_end) begin
          check(k == count - 1, $sformatf("head %0d burst continues after a summary", h));
        end
        if (!m.frame.aborted) begin
          check(b.req.tag.slot == 1'(m.frame.slot) && int'(b.req.tag.epoch) == m.frame.epoch,
                $sformatf("head %0d burst tag slot %0d epoch %0d, record of slot %0d epoch %0d",
                          h, b.req.tag.slot, b.req.tag.epoch, m.frame.slot, m.frame.epoch));
        end
      end
      next_entry[h]++;
    end

    // Write response later, in order per head
    b.err = 1'b0;
    if (err_pct > 0 && pct(err_pct)) b.err = 1'b1;
    b.due = cycle + $urandom_range(lat_max, lat_min);
    if (resp_q[h].size() > 0 && resp_q[h][$].due >= b.due) b.due = resp_q[h][$].due + 1;
    resp_q[h].push_back(b);
  endtask

  function automatic bit entry_matches(logic [127:0] entry, msg_c m);
    if (m.frame_end) begin
      return entry[1:0] == 2'd2 && entry[3:2] == 2'(m.frame.head) && entry[23:8] == 16'(m.frame.number);
    end
    return entry == m.record;
  endfunction

  function automatic bit drop_allowed(int h, msg_c m);
    int need;
    need = m.frame_end ? 1 : 2;
    return $signed(m.rd_at_accept - (next_entry[h] - ring_size(h) + need)) < 0;
  endfunction

  // Skip a message that was not written, or fail when it had to be
  function automatic void skip_message(int h, msg_c m, string why);
    if (m.stale_at_accept) begin
      stat_stale++;
      return;
    end
    if (m.frame.aborted) begin
      m.frame.skipped_any = 1'b1;
      stat_aborted_discarded++;
      return;
    end
    if (drop_allowed(h, m)) begin
      if (m.frame_end) begin
        m.frame.summary_dropped = 1'b1;
      end else begin
        m.frame.drops++;
      end
      return;
    end
    fail($sformatf("head %0d frame %0d %s %0d lost (%s): ring had room (read pointer %0d, entry %0d)",
                   h, m.frame.number, m.frame_end ? "summary" : "record",
                   m.frame_end ? 0 : (m.frame.written + m.frame.drops), why, m.rd_at_accept, next_entry[h]));
  endfunction

  function automatic msg_c match_entry(int h, logic [127:0] entry, burst_c b, int unsigned rd_seen);
    while (cursor[h] < taken[h].size()) begin
      msg_c m;
      m = taken[h][cursor[h]];
      cursor[h]++;
      if (entry_matches(entry, m) && !m.stale_at_accept) begin
        int need;
        need = m.frame_end ? 1 : 2;
        check(!(m.frame.aborted && m.frame.skipped_any),
              $sformatf("head %0d aborted frame %0d written after one of its records was discarded",
                        h, m.frame.number));
        check(!m.frame.aborted || m.accept_cycle < m.frame.abort_cycle,
              $sformatf("head %0d stale message of frame %0d written", h, m.frame.number));
        check($signed(rd_seen - (next_entry[h] - ring_size(h) + need)) >= 0,
              $sformatf("head %0d entry %0d written without room (read pointer %0d)", h, next_entry[h], rd_seen));
        if (m.frame_end) begin
          logic [127:0] expected;
          expected = summary_record(m.frame, m.excess);
          check(entry == expected,
                $sformatf("head %0d frame %0d summary %h, expected %h", h, m.frame.number, entry, expected));
          m.frame.summary_written = 1'b1;
        end else begin
          m.frame.written++;
        end
        if (m.frame.aborted) stat_aborted_written++;
        return m;
      end
      if (entry_matches(entry, m) && m.stale_at_accept) begin
        fail($sformatf("head %0d message of a stale epoch written (frame %0d)", h, m.frame.number));
        return m;
      end
      skip_message(h, m, $sformatf("entry %h written instead", entry));
    end
    fail($sformatf("head %0d unexpected ring entry %h", h, entry));
    return null;
  endfunction

  // A write response: busy must have covered every record since it was taken
  task automatic respond(burst_c b);
    b.err = fabric_output_bresp.err;
    foreach (b.msgs[i]) begin
      msg_c m;
      m = b.msgs[i];
      for (int t = int'(m.accept_cycle) + 1; t <= int'(cycle); t++) begin
        logic [2*NH-1:0] busy_then;
        busy_then = busy_hist[t-1];
        if (!busy_then[m.frame.head*NS+m.frame.slot]) begin
          fail($sformatf("head %0d slot %0d busy low in cycle %0d while a record taken in cycle %0d waits for its response",
                         m.frame.head, m.frame.slot, t, m.accept_cycle));
          break;
        end
      end
      if (m.frame_end) begin
        m.frame.summary_bresp_cycle = cycle;
        m.frame.summary_err = b.err;
      end
    end
  endtask

  // The write pointer moves only to the end of a responded burst
  task automatic sample_wr_ptr(int h);
    int unsigned value;
    bit ok;
    value = output_ctrl_wr_ptr[h];
    if (value != wr_seen[h]) begin
      ok = 1'b0;
      while (resp_sums[h].size() > 0) begin
        int unsigned sum;
        sum = resp_sums[h].pop_front();
        void'(resp_times[h].pop_front());
        if (sum == value) begin
          ok = 1'b1;
          break;
        end
      end
      check(ok, $sformatf("head %0d write pointer moved to %0d, not to the end of a responded burst", h, value));
      wr_seen[h] = value;
    end
    checks++;
    if (resp_times[h].size() > 0 && cycle - resp_times[h][0] > 4) begin
      fail($sformatf("head %0d write pointer %0d not advanced 4 cycles after a write response", h, value));
      void'(resp_times[h].pop_front());
      void'(resp_sums[h].pop_front());
    end
  endtask

  task automatic sample_events();
    for (int h = 0; h < NH; h++) begin
      sfr_head_evt_t evt;
      evt = output_ctrl_evt[h];
      if (evt.ring_drop) evt_ring_drop[h]++;
      if (evt.summary_drop) evt_summary_drop[h]++;
      if (evt.frame_done) evt_frame_done[h]++;
      evt.ring_drop    = 1'b0;
      evt.summary_drop = 1'b0;
      evt.frame_done   = 1'b0;
      if (evt != '0) fail($sformatf("head %0d event outside point output's own: %h", h, evt));
    end
    for (int g = 0; g < 2; g++) begin
      if (output_ctrl_ecc[g].corrected || output_ctrl_ecc[g].uncorrected) begin
        fail($sformatf("ECC report from group %0d without injection", g));
      end
    end
  endtask

  // Match a summary report with the oldest unreported marker of its head
  task automatic take_report();
    int h;
    bit found;
    h = int'(output_sched_summary.head);
    found = 1'b0;
    for (int i = 0; i < taken[h].size(); i++) begin
      msg_c m;
      m = taken[h][i];
      if (m.frame_end && !m.stale_at_accept && !m.frame.summary_reported) begin
        if (int'(output_sched_summary.slot) == m.frame.slot && int'(output_sched_summary.epoch) == m.epoch) begin
          m.frame.summary_reported = 1'b1;
          found = 1'b1;
          if (m.frame.summary_written) begin
            check(m.frame.summary_bresp_cycle != 0 && m.frame.summary_bresp_cycle <= cycle,
                  $sformatf("head %0d frame %0d summary reported before its write response", h, m.frame.number));
          end
          break;
        end
        if (!m.frame.aborted) begin
          fail($sformatf("head %0d summary report of slot %0d out of order", h, output_sched_summary.slot));
          break;
        end
      end
    end
    // A report of a stale epoch is ignored by the scheduler, so it is allowed
    if (!found && int'(output_sched_summary.epoch) == epoch[h][int'(output_sched_summary.slot)]) begin
      fail($sformatf("head %0d summary report without a marker", h));
    end
  endtask

  // Free a slot once its marker is taken, or it is aborted, and point output no longer holds it.
  // The busy bit sampled here reflects the edge before, so it counts only after the last take.
  task automatic release_slots();
    for (int h = 0; h < NH; h++) begin
      for (int s = 0; s < NS; s++) begin
        frame_c frame;
        frame = slot_frame[h][s];
        if (frame == null) continue;
        if ((frame.marker_taken || frame.aborted) && angle_items[h][s] == 0 && !output_sched_busy[h][s]
            && last_accept[h][s] < cycle) begin
          frame.released = 1'b1;
          slot_frame[h][s] = null;
        end
      end
    end
  endtask

  // Storage is finite: while the fabric is stalled, a head with work left must lose its room
  task automatic check_room();
    bit stalled;
    if (!stall_test) return;
    stalled = !output_fabric_req_ready && !output_fabric_wdat_ready && stall_now;
    for (int h = 0; h < NH; h++) begin
      int held;
      held = pops_outstanding[h] + taken[h].size() - cursor[h];
      if (held > stat_held_max) stat_held_max = held;
      if (stalled && !output_sched_room[h]) room_low_seen[h] = 1'b1;
      if (stalled && !head_has_work(h)) work_gap[h] = 1'b1;
      if (!stalled && stall_was[h]) begin
        if (!work_gap[h]) stat_room_windows++;
        check(room_low_seen[h] || work_gap[h],
              $sformatf("head %0d kept its room through a fabric stall, holding %0d messages", h, held));
      end
      if (!stalled) begin
        room_low_seen[h] = 1'b0;
        work_gap[h]      = 1'b0;
      end
      stall_was[h] = stalled;
    end
  endtask

  function automatic bit head_has_work(int h);
    frame_c frame;
    if (next_frame[h] == 0) return 1'b0;
    frame = frames[h][next_frame[h] - 1];
    return frame.started && !frame.marker_popped && !frame.aborted;
  endfunction

  // Drive the next cycle
  task automatic drive();
    sched_detect_pop_valid    = 1'b0;
    fabric_output_bresp_valid = 1'b0;
    if (reset_test && !reset_done && cycle == 1500) begin
      apply_reset();
      return;
    end
    drive_host();
    drive_aborts();
    drive_frames();
    drive_pops();
    drive_angle();
    drive_fabric();
    drive_responses();
    if (cycle > WATCHDOG) begin
      fail("watchdog: the run did not finish");
      finish_run();
    end
    idle_cycles = all_done() ? idle_cycles + 1 : 0;
    if (idle_cycles > 10) finish_run();
  endtask

  task automatic drive_host();
    for (int h = 0; h < NH; h++) begin
      int unsigned wr;
      wr = output_ctrl_wr_ptr[h];
      case (host_mode[h])
        HOST_PROMPT: if (pct(50)) rd_ptr[h] = wr;
        HOST_LAG: begin
          if (pct(lag_pct)) rd_ptr[h] = rd_ptr[h] + $urandom_range(wr - rd_ptr[h], 0);
          if (trace_head == h && rd_ptr[h] != ctrl_ring[h].rd_ptr) begin
            $display("output tb: trace cycle %0d read pointer %0d, write pointer %0d", cycle, rd_ptr[h], wr);
          end
        end
        default: begin
          if (next_frame[h] >= 2 && frames[h][1].released) host_mode[h] = HOST_PROMPT;
        end
      endcase
      ctrl_ring[h].rd_ptr = rd_ptr[h];
    end
  endtask

  // Abort a head: advance the epochs of its slots in use, raise its purge up to three cycles
  // later and hold it until the head drains
  task automatic drive_aborts();
    for (int h = 0; h < NH; h++) begin
      if (purge[h] && cycle >= purge_since[h]) sched_head_purge[h] = 1'b1;
      if (purge[h] && cycle - purge_since[h] > 2 && slot_frame[h][0] == null && slot_frame[h][1] == null) begin
        purge[h] = 1'b0;
        sched_head_purge[h] = 1'b0;
      end
    end
    if (aborts_done < aborts_wanted && pct(1) && cycle > 200) begin
      int h;
      bit epoch_only;
      h = $urandom_range(NH - 1, 0);
      epoch_only = 1'(pct(epoch_only_pct));
      if (!purge[h] && (slot_frame[h][0] != null || slot_frame[h][1] != null)) begin
        int first;
        first = $urandom_range(NS - 1, 0);
        for (int k = 0; k < NS; k++) begin
          int s;
          s = (first + k) % NS;
          if (slot_frame[h][s] != null && !slot_frame[h][s].aborted) begin
            frame_c frame;
            frame = slot_frame[h][s];
            frame.aborted     = 1'b1;
            frame.abort_cycle = cycle + 1;
            epoch[h][s] = (epoch[h][s] + 1) % 16;
            sched_slot_epoch[h][s] = 4'(epoch[h][s]);
            if (epoch_only) break;
          end
        end
        aborts_done++;

        // A stale epoch alone, as a frame drop gives, leaves the purge low
        if (epoch_only) begin
          $display("output tb: cycle %0d stale epoch in head %0d without a purge", cycle, h);
        end else begin
          purge[h] = 1'b1;
          purge_since[h] = cycle + $urandom_range(3, 0);
          sched_head_purge[h] = (purge_since[h] == cycle);
          $display("output tb: cycle %0d abort of head %0d", cycle, h);
        end
      end
    end
  endtask

  // Start frames in free slots, lower slot first, one frame popping at a time per head
  task automatic drive_frames();
    for (int h = 0; h < NH; h++) begin
      frame_c current;
      if (purge[h] || next_frame[h] >= frames[h].size()) continue;
      current = (next_frame[h] > 0) ? frames[h][next_frame[h] - 1] : null;
      if (current != null && current.started && !current.marker_popped && !current.aborted) continue;
      if (ring_full_test && h < 2 && next_frame[h] == 2
          && (host_mode[h] != HOST_PROMPT || rd_ptr[h] != output_ctrl_wr_ptr[h])) continue;
      for (int s = 0; s < NS; s++) begin
        if (slot_frame[h][s] == null) begin
          frame_c frame;
          frame = frames[h][next_frame[h]];
          frame.slot    = s;
          frame.epoch   = epoch[h][s];
          frame.started = 1'b1;
          slot_frame[h][s] = frame;
          sched_slot_sat[h][s]   = frame.sat;
          sched_slot_late[h][s]  = frame.late;
          ingest_slot_wide[h][s] = frame.wide;
          next_frame[h]++;
          break;
        end
      end
    end
  endtask

  task automatic drive_pops();
    int start;
    if (cycle - last_pop < 2 || !pct(pop_pct)) return;
    start = $urandom_range(NH - 1, 0);
    for (int k = 0; k < NH; k++) begin
      int h;
      frame_c frame;
      h = (start + k) % NH;
      if (purge[h] || !output_sched_room[h] || next_frame[h] == 0) continue;
      frame = frames[h][next_frame[h] - 1];
      if (!frame.started || frame.marker_popped || frame.aborted) continue;
      pop_item(h, frame);
      return;
    end
  endtask

  task automatic pop_item(int h, frame_c frame);
    msg_c m;
    m = new();
    m.frame = frame;
    m.epoch = frame.epoch;
    if (frame.popped < frame.points) begin
      m.frame_end = 1'b0;
      m.record    = frame.point_rec[frame.popped];
      frame.popped++;
    end else begin
      m.frame_end = 1'b1;
      m.excess    = frame.excess;
      m.record    = marker_record(h, frame.number);
      frame.marker_popped = 1'b1;
    end
    sched_detect_pop_valid = 1'b1;
    sched_detect_pop_head  = 2'(h);
    last_pop = cycle;
    angle_q.push_back(m);
    angle_due.push_back(cycle + $urandom_range(6, 2));
    angle_items[h][frame.slot]++;
    pops_outstanding[h]++;
  endtask

  // Angle engine output: pop order, held until taken, zero data once stale
  task automatic drive_angle();
    if (angle_q.size() > 0 && angle_due[0] <= cycle) begin
      msg_c m;
      m = angle_q[0];
      if (!m.presented && !m.frame_end && m.epoch != epoch[m.frame.head][m.frame.slot]) begin
        m.record = point_record(m.frame.head, m.frame.number, 1'b1);
      end
      m.presented = 1'b1;
      angle_output_valid            = 1'b1;
      angle_output_msg.tag.head     = 2'(m.frame.head);
      angle_output_msg.tag.slot     = 1'(m.frame.slot);
      angle_output_msg.tag.epoch    = 4'(m.epoch);
      angle_output_msg.frame_end    = m.frame_end;
      angle_output_msg.excess       = 13'(m.excess);
      angle_output_msg.record       = m.record;
    end else begin
      angle_output_valid = 1'b0;
      angle_output_msg   = '0;
    end
  endtask

  task automatic drive_fabric();
    bit stalled;
    stalled = stall_on > 0 && (cycle % (stall_on + stall_off)) >= stall_off;
    if (stalled) stall_cycles++;
    stall_now = stalled;
    output_fabric_req_ready  = !stalled && pct(req_ready_pct);
    output_fabric_wdat_ready = !stalled && pct(wdat_ready_pct);
  endtask

  task automatic drive_responses();
    int start;
    start = $urandom_range(NH - 1, 0);
    for (int k = 0; k < NH; k++) begin
      int h;
      h = (start + k) % NH;
      if (resp_q[h].size() > 0 && resp_q[h][0].due <= cycle) begin
        fabric_output_bresp_valid = 1'b1;
        fabric_output_bresp.head  = 2'(h);
        fabric_output_bresp.err   = resp_q[h][0].err;
        return;
      end
    end
  endtask

  // Core reset in mid-traffic: every queued message, burst and response is lost with it
  task automatic apply_reset();
    int messages;
    messages = 0;
    for (int h = 0; h < NH; h++) messages += taken[h].size();
    $display("output tb: cycle %0d core reset with %0d messages taken", cycle, messages);
    rst_n                     = 1'b0;
    reset_done                = 1'b1;
    reset_left                = 4;
    angle_output_valid        = 1'b0;
    angle_output_msg          = '0;
    sched_head_purge          = '0;
  endtask

  // No port may accept or offer a transfer while in reset
  function automatic void check_in_reset();
    check(!angle_output_ready, "angle_output_ready high in reset");
    check(!output_fabric_req_valid && !output_fabric_wdat_valid, "fabric request or data valid in reset");
    check(!output_sched_summary_valid, "summary report in reset");
    check(output_sched_busy == '0, "busy bits set in reset");
    check(output_ctrl_wr_ptr == '0, "write pointers not cleared in reset");
  endfunction

  task automatic reset_model();
    for (int h = 0; h < NH; h++) begin
      frames[h]           = {};
      next_frame[h]       = 0;
      purge[h]            = 1'b0;
      taken[h]            = {};
      cursor[h]           = 0;
      next_entry[h]       = 0;
      resp_q[h]           = {};
      wr_seen[h]          = 0;
      resp_sums[h]        = {};
      resp_times[h]       = {};
      resp_total[h]       = 0;
      evt_ring_drop[h]    = 0;
      evt_summary_drop[h] = 0;
      evt_frame_done[h]   = 0;
      pops_outstanding[h] = 0;
      rd_ptr[h]           = 0;
      ctrl_ring[h].rd_ptr = '0;
      for (int s = 0; s < NS; s++) begin
        slot_frame[h][s]  = null;
        angle_items[h][s] = 0;
        last_accept[h][s] = 0;
      end
    end
    angle_q         = {};
    angle_due       = {};
    aw_q            = {};
    w_q             = {};
    w_open          = null;
    req_valid_prev  = 1'b0;
    wdat_valid_prev = 1'b0;
    last_pop        = -10;
    make_frames();
  endtask

  function automatic bit all_done();
    if (reset_test && !reset_done) return 1'b0;
    for (int h = 0; h < NH; h++) begin
      if (next_frame[h] < frames[h].size()) return 1'b0;
      if (slot_frame[h][0] != null || slot_frame[h][1] != null) return 1'b0;
      if (resp_q[h].size() > 0 || purge[h]) return 1'b0;
    end
    return angle_q.size() == 0 && aw_q.size() == 0 && w_q.size() == 0 && w_open == null
           && !output_fabric_req_valid && !output_fabric_wdat_valid;
  endfunction

  // Final checks: every message accounted for, pointers and counters
  task automatic finish_run();
    for (int h = 0; h < NH; h++) begin
      int live_drops;
      int live_summary_drops;
      int live_done;
      int slack_drops;
      int slack_done;
      while (cursor[h] < taken[h].size()) begin
        msg_c m;
        m = taken[h][cursor[h]];
        cursor[h]++;
        skip_message(h, m, "never written");
      end
      live_drops = 0;
      live_summary_drops = 0;
      live_done = 0;
      slack_drops = 0;
      slack_done = 0;
      foreach (frames[h][f]) begin
        frame_c frame;
        frame = frames[h][f];
        if (!frame.started) continue;
        if (frame.aborted) begin
          slack_drops += frame.points + 1;
          slack_done++;
          continue;
        end
        check(frame.marker_taken, $sformatf("head %0d frame %0d marker never taken", h, frame.number));
        check(frame.summary_written || frame.summary_dropped,
              $sformatf("head %0d frame %0d has no summary", h, frame.number));
        check(frame.summary_reported, $sformatf("head %0d frame %0d summary never reported", h, frame.number));
        live_drops += frame.drops;
        if (frame.summary_dropped) live_summary_drops++;
        if (frame.summary_written && !frame.summary_err) live_done++;
      end
      check(output_ctrl_wr_ptr[h] == next_entry[h],
            $sformatf("head %0d write pointer %0d, %0d entries written", h, output_ctrl_wr_ptr[h], next_entry[h]));
      check(evt_ring_drop[h] >= live_drops && evt_ring_drop[h] <= live_drops + slack_drops,
            $sformatf("head %0d ring drop events %0d, expected %0d", h, evt_ring_drop[h], live_drops));
      check(evt_summary_drop[h] >= live_summary_drops && evt_summary_drop[h] <= live_summary_drops + slack_done,
            $sformatf("head %0d summary drop events %0d, expected %0d", h, evt_summary_drop[h], live_summary_drops));
      check(evt_frame_done[h] >= live_done && evt_frame_done[h] <= live_done + slack_done,
            $sformatf("head %0d frame done events %0d, expected %0d", h, evt_frame_done[h], live_done));
      check(output_sched_busy[h] == '0, $sformatf("head %0d busy %b at the end", h, output_sched_busy[h]));
      check(output_sched_room[h], $sformatf("head %0d has no room at the end", h));
      $display("output tb: head %0d: %0d entries, %0d records dropped, %0d summaries dropped, %0d frames done",
               h, next_entry[h], evt_ring_drop[h], evt_summary_drop[h], evt_frame_done[h]);
    end
    if (ring_full_test) check_ring_full();
    $display("output tb: %0d stale messages discarded, aborted frames %0d entries written and %0d discarded",
             stat_stale, stat_aborted_written, stat_aborted_discarded);
    $display("output tb: %0d stalled cycles, at most %0d messages held per head, %0d stalls of a head with work",
             stall_cycles, stat_held_max, stat_room_windows);
    $display("output tb: %0d cycles, %0d checks, %0d errors", cycle, checks, errors);
    if (errors == 0) $display("output tb: PASS %s", test_name);
    else $display("output tb: FAIL %s", test_name);
    done = 1'b1;
    $finish;
  endtask

  // The directed ring-full frames of heads 0 and 1: 63 records and the summary fill the
  // 64-entry ring, the next frame drops everything, and the frame after is whole
  task automatic check_ring_full();
    for (int h = 0; h < 2; h++) begin
      check(frames[h][0].written == 63 && frames[h][0].drops == 7 && frames[h][0].summary_written,
            $sformatf("head %0d full frame wrote %0d and dropped %0d records", h, frames[h][0].written,
                      frames[h][0].drops));
      check(frames[h][1].written == 0 && frames[h][1].drops == 5 && frames[h][1].summary_dropped,
            $sformatf("head %0d frame on a full ring wrote %0d records, summary written %0d", h,
                      frames[h][1].written, frames[h][1].summary_written));
      check(frames[h][2].written == 20 && frames[h][2].drops == 0 && frames[h][2].summary_written,
            $sformatf("head %0d frame after the host caught up wrote %0d records", h, frames[h][2].written));
      check(evt_ring_drop[h] == 12 && evt_summary_drop[h] == 1,
            $sformatf("head %0d ring drop events %0d, summary drop events %0d", h, evt_ring_drop[h],
                      evt_summary_drop[h]));
    end
  endtask

endmodule
