// Detection testbench

module sfr_detect_tb;
  import sfr_pkg::*;

  localparam int NUM_HEADS     = 4;
  localparam int MAX_FRAMES    = 256;
  localparam int ENGINE_QUEUE  = 4;
  localparam int ENGINE_DELAY  = 16;
  localparam int RESET_CYCLES  = 8;

  typedef struct {
    int head;
    int slot;
    int rows;
    int dprime;
    int tile_rows;
    int first;
  } frame_t;

  typedef struct {
    int frame;
    int tile;
    logic [EPOCH_W-1:0] epoch;
    longint due;
  } job_t;

  logic                                                 clk;
  logic                                                 rst_n;
  sfr_cfg_t     [NUM_HEADS-1:0][NUM_SLOTS-1:0]          sched_snap;
  logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch;
  logic         [NUM_HEADS-1:0]                         sched_head_purge;
  logic                                                 sched_doppler_valid;
  sfr_doppler_job_t                                     sched_doppler_job;
  logic                                                 doppler_detect_valid;
  logic                                                 doppler_detect_ready;
  sfr_nci_t                                             doppler_detect_nci;
  logic         [NUM_HEADS-1:0]                         detect_sched_line_room;
  logic         [NUM_HEADS-1:0]                         detect_sched_cell_valid;
  sfr_cell_t    [NUM_HEADS-1:0]                         detect_sched_cell;
  logic                                                 sched_detect_pop_valid;
  logic         [HEAD_W-1:0]                            sched_detect_pop_head;
  logic                                                 detect_angle_valid;
  sfr_cell_t                                            detect_angle_cell;
  logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0]          detect_sched_busy;
  sfr_head_evt_t [NUM_HEADS-1:0]                        detect_ctrl_evt;

  sfr_ecc_evt_t [2:0] detect_ecc;

  sfr_detect #(
    .NUM_HEADS  (NUM_HEADS),
    .POINTS_NUM (POINTS_MAX)
  ) u_dut (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .sched_snap              (sched_snap),
    .sched_slot_epoch        (sched_slot_epoch),
    .sched_head_purge        (sched_head_purge),
    .sched_doppler_valid     (sched_doppler_valid),
    .sched_doppler_job       (sched_doppler_job),
    .doppler_detect_valid    (doppler_detect_valid),
    .doppler_detect_ready    (doppler_detect_ready),
    .doppler_detect_nci      (doppler_detect_nci),
    .detect_sched_line_room  (detect_sched_line_room),
    .detect_sched_cell_valid (detect_sched_cell_valid),
    .detect_sched_cell       (detect_sched_cell),
    .sched_detect_pop_valid  (sched_detect_pop_valid),
    .sched_detect_pop_head   (sched_detect_pop_head),
    .detect_angle_valid      (detect_angle_valid),
    .detect_angle_cell       (detect_angle_cell),
    .detect_sched_busy       (detect_sched_busy),
    .detect_ctrl_evt         (detect_ctrl_evt),
    .ctrl_detect_ecc         ('0),
    .detect_ctrl_ecc         (detect_ecc)
  );

  // No RAM reports an error, none was injected
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_no_ecc_report: assert (detect_ecc == '0)
        else $error("detection reports a RAM error without an injection");
    end
  end

  string        case_dir;
  string        out_path;
  int           out_file;
  int           pop_pct;
  int           gap_pct;
  int           max_cycles;
  int           rate_pct;
  longint       cycle;
  int           errors;
  int           frame_count;
  frame_t       frames [MAX_FRAMES];
  sfr_cfg_t     frame_cfg [MAX_FRAMES];
  logic [35:0]  cells [];
  int           head_frames [NUM_HEADS][$];
  job_t         tile_queue [NUM_HEADS][$];
  job_t         engine_queue [$];
  int           ends_seen [NUM_HEADS];
  int           excess_events [NUM_HEADS];
  int           purge_count;
  int           purge_after [MAX_FRAMES];
  int           stale_after [MAX_FRAMES];
  int           stale_request [NUM_HEADS];
  int           engine_frame;
  int           frame_sent [MAX_FRAMES];
  int           purge_request [NUM_HEADS];
  int           engine_head;
  int           dispatches;
  int           cells_sent;
  int           items_popped;
  sfr_head_evt_t excess_only;
  longint       ready_from;
  bit           trace;

  // Report a mismatch, keeping the log short
  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) $display("detect tb: ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // Load the frames and their NCI cells
  task automatic load_case();
    int file;
    int code;
    int heads;
    int total;
    int epoch0, epoch1;
    int head, slot, range_log2, chirp_log2, num_rx, band_log2, dims, range_os, doppler_os;
    int range_guard, range_train, doppler_guard, doppler_train, range_alpha, doppler_alpha;
    int range_rank, doppler_rank, point_limit, tile_rows;
    int used;
    logic [31:0] power;
    logic [3:0] shift;
    string key;
    sfr_cfg_t cfg;

    file = $fopen({case_dir, "/stimulus.txt"}, "r");
    if (file == 0) $fatal(1, "detect tb: cannot open %s/stimulus.txt", case_dir);
    code = $fscanf(file, "%s %d %s %d %s %d", key, heads, key, frame_count, key, purge_count);
    if (code != 6 || heads != NUM_HEADS || frame_count > MAX_FRAMES) begin
      $fatal(1, "detect tb: malformed stimulus header");
    end
    for (int h = 0; h < NUM_HEADS; h++) begin
      code = $fscanf(file, "%s %d %d", key, epoch0, epoch1);
      if (code != 3 || key != "epochs") $fatal(1, "detect tb: malformed epochs of head %0d", h);
      sched_slot_epoch[h][0] = EPOCH_W'(epoch0);
      sched_slot_epoch[h][1] = EPOCH_W'(epoch1);
    end
    for (int f = 0; f < MAX_FRAMES; f++) begin
      purge_after[f] = -1;
      stale_after[f] = -1;
    end
    for (int p = 0; p < purge_count; p++) begin
      int frame, after;
      code = $fscanf(file, "%s %d %d", key, frame, after);
      if (code != 3 || (key != "purge" && key != "stale")) begin
        $fatal(1, "detect tb: malformed cut line %0d", p);
      end
      if (key == "purge") purge_after[frame] = after;
      else stale_after[frame] = after;
    end

    // size the cell store from a first pass over the frame lines
    cells = new[1 << 21];
    used = 0;
    for (int f = 0; f < frame_count; f++) begin
      code = $fscanf(file, "%s %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d", key,
                     head, slot, range_log2, chirp_log2, num_rx, band_log2, dims, range_os,
                     doppler_os, range_guard, range_train, doppler_guard, doppler_train,
                     range_alpha, doppler_alpha, range_rank, doppler_rank, point_limit,
                     tile_rows);
      if (code != 20 || key != "frame") $fatal(1, "detect tb: malformed frame line %0d", f);
      cfg                    = '0;
      cfg.range_log2         = 4'(range_log2);
      cfg.chirp_log2         = 4'(chirp_log2);
      cfg.num_rx             = 5'(num_rx);
      cfg.num_tx             = 4'd1;
      cfg.band_log2          = 3'(band_log2);
      cfg.range_scale        = '1;
      cfg.doppler_scale      = '1;
      cfg.cfar_dims          = sfr_cfar_dims_e'(dims);
      cfg.range_os           = 1'(range_os);
      cfg.doppler_os         = 1'(doppler_os);
      cfg.range_guard        = 3'(range_guard);
      cfg.range_train_log2   = 3'(range_train);
      cfg.doppler_guard      = 3'(doppler_guard);
      cfg.doppler_train_log2 = 3'(doppler_train);
      cfg.range_alpha        = 16'(range_alpha);
      cfg.doppler_alpha      = 16'(doppler_alpha);
      cfg.range_rank         = 6'(range_rank);
      cfg.doppler_rank       = 6'(doppler_rank);
      cfg.az_log2            = 3'd4;
      cfg.point_limit        = POINT_CNT_W'(point_limit);
      cfg.deadline           = '1;
      frame_cfg[f]           = cfg;
      frames[f].head         = head;
      frames[f].slot         = slot;
      frames[f].rows         = 1 << range_log2;
      frames[f].dprime       = 1 << (chirp_log2 - band_log2);
      frames[f].tile_rows    = tile_rows;
      frames[f].first        = used;
      if (32'(sfr_tile_log2(cfg, $clog2(TILE_SAMPLES))) != $clog2(tile_rows)) begin
        $fatal(1, "detect tb: frame %0d tile height %0d disagrees with the package", f, tile_rows);
      end
      total = frames[f].rows * frames[f].dprime;
      if (used + total > cells.size()) cells = new[2 * (used + total)] (cells);
      for (int c = 0; c < total; c++) begin
        code = $fscanf(file, "%h %h", power, shift);
        if (code != 2) $fatal(1, "detect tb: frame %0d cell %0d missing", f, c);
        cells[used + c] = {shift, power};
      end
      used += total;
      head_frames[head].push_back(f);
    end
    code = $fscanf(file, "%s", key);
    if (key != "end") $fatal(1, "detect tb: stimulus does not end after %0d frames", frame_count);
    $fclose(file);
    $display("detect tb: %0d frames, %0d cells", frame_count, used);
  endtask

  // Clock, reset and cycle count
  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Hand each head's frames to its slots in turn, a slot again only after its frame ended
  task automatic head_feeder(input int head);
    foreach (head_frames[head][k]) begin
      int need;
      int f;
      f = head_frames[head][k];
      need = (k >= NUM_SLOTS) ? k - 1 : 0;

      // a purged frame runs alone in its head, so the purge cuts nothing else
      if (purge_after[f] >= 0 || (k > 0 && purge_after[head_frames[head][k-1]] >= 0)) need = k;
      while (ends_seen[head] < need || detect_sched_busy[head][frames[f].slot]
             || sched_head_purge[head]) begin
        @(posedge clk);
      end
      sched_snap[head][frames[f].slot] <= frame_cfg[f];
      @(posedge clk);
      for (int t = 0; t < frames[f].rows / frames[f].tile_rows; t++) begin
        job_t job;
        job.frame = f;
        job.tile  = t;
        job.due   = 0;
        tile_queue[head].push_back(job);
      end
    end
  endtask

  // Dispatch tiles round robin over the heads with room, back to back when heads differ. The
  // room flag shows a dispatch two cycles after the dispatch cycle, so the next decision for
  // the same head reads it no earlier than that.
  task automatic dispatcher();
    int delay;
    int next_head;
    longint last [NUM_HEADS];
    next_head = 0;
    for (int h = 0; h < NUM_HEADS; h++) last[h] = -8;
    forever begin
      @(posedge clk);
      sched_doppler_valid <= 1'b0;
      if (engine_queue.size() < ENGINE_QUEUE && ($urandom % 100) >= gap_pct) begin
        for (int i = 0; i < NUM_HEADS; i++) begin
          int h;
          h = (next_head + i) % NUM_HEADS;
          if (tile_queue[h].size() > 0 && detect_sched_line_room[h] && !sched_head_purge[h]
              && cycle - last[h] >= 3) begin
            job_t job;
            job = tile_queue[h].pop_front();
            job.epoch = sched_slot_epoch[h][frames[job.frame].slot];
            delay   = ENGINE_DELAY + int'($urandom % 64);
            job.due = cycle + longint'(delay);
            sched_doppler_valid             <= 1'b1;
            sched_doppler_job.tag.head      <= HEAD_W'(h);
            sched_doppler_job.tag.slot      <= 1'(frames[job.frame].slot);
            sched_doppler_job.tag.epoch     <= job.epoch;
            sched_doppler_job.tile          <= TILE_IDX_W'(job.tile);
            engine_queue.push_back(job);
            dispatches++;
            if (trace) begin
              $display("detect tb: cycle %0d dispatch head %0d frame %0d tile %0d", cycle, h,
                       job.frame, job.tile);
            end
            last[h] = cycle;
            next_head = (h + 1) % NUM_HEADS;
            break;
          end
        end
      end
    end
  endtask

  // Send each dispatched tile's rows, one cell per accepted cycle, in range order
  task automatic engine();
    forever begin
      job_t job;
      frame_t fr;
      @(posedge clk);
      if (engine_queue.size() == 0 || engine_queue[0].due > cycle) continue;
      job = engine_queue.pop_front();
      fr  = frames[job.frame];
      engine_head = fr.head;
      engine_frame = job.frame;
      for (int r = job.tile * fr.tile_rows; r < (job.tile + 1) * fr.tile_rows; r++) begin
        for (int d = 0; d < fr.dprime; d++) begin
          logic [35:0] word;
          while (($urandom % 100) < gap_pct) begin
            doppler_detect_valid <= 1'b0;
            @(posedge clk);
          end
          word = cells[fr.first + r * fr.dprime + d];
          doppler_detect_valid                 <= 1'b1;
          doppler_detect_nci.tag.head          <= HEAD_W'(fr.head);
          doppler_detect_nci.tag.slot          <= 1'(fr.slot);
          doppler_detect_nci.tag.epoch         <= job.epoch;
          doppler_detect_nci.range_bin         <= RANGE_BIN_W'(r);
          doppler_detect_nci.dprime            <= DPRIME_W'(d);
          doppler_detect_nci.shift             <= word[35:32];
          doppler_detect_nci.power             <= word[31:0];
          doppler_detect_nci.row_last          <= (d == fr.dprime - 1);
          doppler_detect_nci.frame_last        <= (d == fr.dprime - 1 && r == fr.rows - 1);
          do @(posedge clk); while (!doppler_detect_ready);
          cells_sent++;
          frame_sent[job.frame]++;
          if (frame_sent[job.frame] == purge_after[job.frame]) purge_request[fr.head] = job.frame;
          if (frame_sent[job.frame] == stale_after[job.frame]) stale_request[fr.head] = job.frame;
        end
      end
      doppler_detect_valid <= 1'b0;
      engine_head = -1;
      engine_frame = -1;
    end
  endtask

  // Pop the heads' queues at random, never two pops closer than two cycles
  task automatic popper();
    longint last;
    longint expect_at;
    int start;
    sfr_cell_t want;
    last = -8;
    expect_at = -1;
    forever begin
      @(posedge clk);
      sched_detect_pop_valid <= 1'b0;

      // the popped item is on detect_angle in the cycle after the pop
      if (cycle == expect_at) begin
        if (!detect_angle_valid) begin
          fail("no item on detect_angle in the cycle after a pop");
        end else if (detect_angle_cell != want) begin
          fail($sformatf("popped item %h differs from the queue head %h", detect_angle_cell, want));
        end else begin
          log_item(detect_angle_cell);
        end
      end else if (detect_angle_valid) begin
        fail("detect_angle_valid without a pop");
      end

      if (cycle - last >= 2 && ($urandom % 100) < pop_pct) begin
        start = int'($urandom % NUM_HEADS);
        for (int i = 0; i < NUM_HEADS; i++) begin
          int h;
          h = (start + i) % NUM_HEADS;
          if (detect_sched_cell_valid[h] && !sched_head_purge[h]) begin
            sched_detect_pop_valid <= 1'b1;
            sched_detect_pop_head  <= HEAD_W'(h);
            want      = detect_sched_cell[h];
            last      = cycle;
            expect_at = cycle + 2;
            break;
          end
        end
      end
    end
  endtask

  // Abort a head as control does: advance the slot's epoch, hold the purge, drop the frame's
  // tiles not yet dispatched, and release the purge once the engine and the unit hold nothing
  task automatic purger(input int head);
    forever begin
      int f;
      @(posedge clk);
      if (purge_request[head] < 0) continue;
      f = purge_request[head];
      purge_request[head] = -1;
      $display("detect tb: cycle %0d purge of head %0d in frame %0d after %0d cells", cycle, head,
               f, frame_sent[f]);
      sched_slot_epoch[head][frames[f].slot] <= sched_slot_epoch[head][frames[f].slot] + 1'b1;
      sched_head_purge[head] <= 1'b1;
      while (tile_queue[head].size() > 0 && tile_queue[head][0].frame == f) begin
        void'(tile_queue[head].pop_front());
      end
      do begin
        @(posedge clk);
      end while (engine_head == head || queued_jobs(head) > 0 || detect_sched_busy[head] != '0);
      sched_head_purge[head] <= 1'b0;
      @(posedge clk);
      ends_seen[head]++;
      $display("detect tb: cycle %0d purge of head %0d done", cycle, head);
    end
  endtask

  // Turn a frame stale without a purge, as a new frame start on its slot does: advance the
  // slot's epoch, drop the frame's tiles not yet dispatched, let the dispatched ones arrive with
  // the old epoch, and count the frame as ended once detection no longer holds its slot
  task automatic staler(input int head);
    forever begin
      int f;
      @(posedge clk);
      if (stale_request[head] < 0) continue;
      f = stale_request[head];
      stale_request[head] = -1;
      $display("detect tb: cycle %0d frame %0d of head %0d turns stale after %0d cells", cycle, f,
               head, frame_sent[f]);
      sched_slot_epoch[head][frames[f].slot] <= sched_slot_epoch[head][frames[f].slot] + 1'b1;
      for (int i = tile_queue[head].size() - 1; i >= 0; i--) begin
        if (tile_queue[head][i].frame == f) tile_queue[head].delete(i);
      end
      do begin
        @(posedge clk);
      end while (engine_frame == f || queued_frame_jobs(f) > 0
                 || detect_sched_busy[head][frames[f].slot]);
      ends_seen[head]++;
      $display("detect tb: cycle %0d stale frame %0d of head %0d dropped", cycle, f, head);
    end
  endtask

  function automatic int queued_frame_jobs(input int frame);
    int count;
    count = 0;
    foreach (engine_queue[i]) if (engine_queue[i].frame == frame) count++;
    return count;
  endfunction

  function automatic int queued_jobs(input int head);
    int count;
    count = 0;
    foreach (engine_queue[i]) if (frames[engine_queue[i].frame].head == head) count++;
    return count;
  endfunction

  function automatic void log_item(input sfr_cell_t item);
    items_popped++;
    $fdisplay(out_file, "%0d %0d %0d %0d %0d %0d %0d %h %h %0d", item.tag.head, item.tag.slot,
              item.tag.epoch, item.frame_end, item.range_bin, item.dprime, item.shift, item.power,
              item.noise, item.excess);
    if (item.frame_end) ends_seen[item.tag.head]++;
  endfunction

  // Count excess events, and hold the port rules that detection states
  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (detect_ctrl_evt[h].point_excess) excess_events[h]++;
        if ((detect_ctrl_evt[h] & ~excess_only) != '0) begin
          fail($sformatf("head %0d event other than point_excess", h));
        end
      end
      if (!doppler_detect_ready && cycle > ready_from) fail("doppler_detect_ready low");
    end
  end

  initial begin
    int done_heads;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "detect tb: +case= missing");
    if (!$value$plusargs("out=%s", out_path)) out_path = {case_dir, "/observed.txt"};
    if (!$value$plusargs("pop_pct=%d", pop_pct)) pop_pct = 60;
    if (!$value$plusargs("gap_pct=%d", gap_pct)) gap_pct = 10;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 4000000;
    if (!$value$plusargs("rate_pct=%d", rate_pct)) rate_pct = 0;
    trace = $test$plusargs("trace");
    cycle                = 0;
    errors               = 0;
    ready_from           = 64'(RESET_CYCLES) + 64'd2;
    engine_head          = -1;
    engine_frame         = -1;
    for (int h = 0; h < NUM_HEADS; h++) begin
      purge_request[h] = -1;
      stale_request[h] = -1;
    end
    excess_only          = '0;
    excess_only.point_excess = 1'b1;
    rst_n                = 1'b0;
    sched_snap           = '0;
    sched_slot_epoch     = '0;
    sched_head_purge     = '0;
    sched_doppler_valid  = 1'b0;
    sched_doppler_job    = '0;
    doppler_detect_valid = 1'b0;
    doppler_detect_nci   = '0;
    sched_detect_pop_valid = 1'b0;
    sched_detect_pop_head  = '0;
    load_case();
    out_file = $fopen(out_path, "w");
    $display("detect tb: pops %0d%%, gaps %0d%%", pop_pct, gap_pct);

    // release reset, then let the heads, the engine and the pops run
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      head_feeder(0);
      head_feeder(1);
      head_feeder(2);
      head_feeder(3);
      dispatcher();
      engine();
      popper();
      purger(0);
      purger(1);
      purger(2);
      purger(3);
      staler(0);
      staler(1);
      staler(2);
      staler(3);
    join_none

    // run until every frame-end marker has been popped, or the watchdog
    do begin
      @(posedge clk);
      done_heads = 0;
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (ends_seen[h] == head_frames[h].size()) done_heads++;
      end
      if (cycle % 100000 == 0) begin
        $display("detect tb: cycle %0d, %0d cells sent, %0d items popped", cycle, cells_sent,
                 items_popped);
      end
    end while (done_heads < NUM_HEADS && cycle < longint'(max_cycles));
    if (cycle >= longint'(max_cycles)) fail("watchdog expired before every frame ended");

    // nothing may stay behind
    repeat (20) @(posedge clk);
    if (detect_sched_busy != '0) fail($sformatf("busy bits %h left after the last frame", detect_sched_busy));
    if (detect_sched_cell_valid != '0) fail("a queue still holds an item after the last frame");
    if (engine_queue.size() != 0) fail("dispatched tiles were not sent");

    // the run's cycles against one cycle per cell sent
    if (rate_pct > 0) begin
      $display("detect tb: %0d cycles for %0d cells, %0d%% allowed", cycle, cells_sent, rate_pct);
      if (cycle * 100 > longint'(cells_sent) * longint'(rate_pct)) begin
        fail($sformatf("%0d cycles exceed %0d%% of the %0d cells", cycle, rate_pct, cells_sent));
      end
    end
    for (int h = 0; h < NUM_HEADS; h++) begin
      $fdisplay(out_file, "excess_events %0d %0d", h, excess_events[h]);
    end
    $fclose(out_file);
    $display("detect tb: %0d cycles, %0d dispatches, %0d cells, %0d items, %0d errors", cycle,
             dispatches, cells_sent, items_popped, errors);
    $display("detect tb: %s", errors == 0 ? "DONE" : "FAIL");
    $finish;
  end

endmodule
