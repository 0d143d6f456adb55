// Angle engine testbench

module sfr_angle_tb;
  import sfr_pkg::*;

  localparam int NUM_HEADS     = 4;
  localparam int TIMEOUT       = 400000;
  localparam int WARMUP        = 8;
  localparam int MEASURED      = 64;
  localparam int TARGET_CYCLES = 200;
  localparam int ABORT_HEAD    = 3;
  localparam int ABORT_SLOT    = 1;

  typedef struct {
    logic [HEAD_W-1:0]      head;
    logic                   slot;
    logic [EPOCH_W-1:0]     epoch;
    logic                   frame_end;
    logic                   stale;
    logic [POINT_CNT_W-1:0] excess;
    logic [127:0]           record;
    logic [10:0]            mask;
  } expect_t;

  typedef struct {
    logic [AXI_ADDR_W-1:0]  addr;
    int                     beats;
    logic [HEAD_W-1:0]      head;
    longint                 due;
  } burst_t;

  logic                                                 clk;
  logic                                                 rst_n;
  logic                                                 ctrl_tbl_wr_valid;
  sfr_tbl_wr_t                                          ctrl_tbl_wr;
  sfr_cfg_t     [NUM_HEADS-1:0][NUM_SLOTS-1:0]          sched_snap;
  logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch;
  logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0][FRAME_W-1:0] sched_slot_frame;
  logic         [NUM_HEADS-1:0]                         sched_head_purge;
  logic                                                 detect_angle_valid;
  sfr_cell_t                                            detect_angle_cell;
  logic                                                 angle_sched_ready;
  logic                                                 angle_sched_frame_done_valid;
  sfr_tag_t                                             angle_sched_frame_done;
  logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0]          angle_sched_busy;
  logic                                                 angle_sched_hold_valid;
  sfr_angle_hold_t                                      angle_sched_hold;
  logic                                                 angle_sat_valid;
  sfr_sat_evt_t                                         angle_sat;
  logic                                                 angle_output_valid;
  logic                                                 angle_output_ready;
  sfr_rec_msg_t                                         angle_output_msg;
  logic                                                 angle_fabric_req_valid;
  logic                                                 angle_fabric_req_ready;
  sfr_mem_req_t                                         angle_fabric_req;
  logic                                                 fabric_angle_rdat_valid;
  sfr_mem_rdat_t                                        fabric_angle_rdat;

  sfr_ecc_evt_t [2:0] angle_ecc;
  sfr_ecc_evt_t       angle_fft_ecc;

  sfr_angle #(
    .NUM_HEADS (NUM_HEADS)
  ) u_dut (
    .clk                          (clk),
    .rst_n                        (rst_n),
    .ctrl_tbl_wr_valid            (ctrl_tbl_wr_valid),
    .ctrl_tbl_wr                  (ctrl_tbl_wr),
    .sched_snap                   (sched_snap),
    .sched_slot_epoch             (sched_slot_epoch),
    .sched_slot_frame             (sched_slot_frame),
    .sched_head_purge             (sched_head_purge),
    .detect_angle_valid           (detect_angle_valid),
    .detect_angle_cell            (detect_angle_cell),
    .angle_sched_ready            (angle_sched_ready),
    .angle_sched_frame_done_valid (angle_sched_frame_done_valid),
    .angle_sched_frame_done       (angle_sched_frame_done),
    .angle_sched_busy             (angle_sched_busy),
    .angle_sched_hold_valid       (angle_sched_hold_valid),
    .angle_sched_hold             (angle_sched_hold),
    .angle_sat_valid              (angle_sat_valid),
    .angle_sat                    (angle_sat),
    .angle_output_valid           (angle_output_valid),
    .angle_output_ready           (angle_output_ready),
    .angle_output_msg             (angle_output_msg),
    .angle_fabric_req_valid       (angle_fabric_req_valid),
    .angle_fabric_req_ready       (angle_fabric_req_ready),
    .angle_fabric_req             (angle_fabric_req),
    .fabric_angle_rdat_valid      (fabric_angle_rdat_valid),
    .fabric_angle_rdat            (fabric_angle_rdat),
    .ctrl_angle_ecc               ('0),
    .angle_ctrl_ecc               (angle_ecc),
    .angle_ctrl_fft_ecc           (angle_fft_ecc)
  );

  // No RAM reports an error, none was injected
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_no_ecc_report: assert (angle_ecc == '0 && angle_fft_ecc == '0)
        else $error("angle engine reports a RAM error without an injection");
    end
  end

  initial begin
    clk               = 1'b0;
    rst_n             = 1'b1;
    ctrl_tbl_wr_valid = 1'b0;
    ctrl_tbl_wr       = '0;
    sched_snap        = '0;
    sched_slot_epoch  = '0;
    sched_slot_frame  = '0;
    sched_head_purge  = '0;
    tables_written    = 1'b0;
    #0.5 rst_n = 1'b0;
    forever #1 clk = !clk;
  end

  string      case_dir;
  bit         backpressure;
  bit         throughput;
  int         reset_at;
  int         abort_at;
  bit         reset_done;
  longint     cycle;
  int         errors;
  logic [31:0] memory [longint];
  sfr_cell_t  items [$];
  expect_t    expected [$];
  expect_t    sat_expected [$];
  burst_t     bursts [$];
  longint     out_time [$];
  int         item_index;
  int         out_index;
  int         markers_done;
  int         sat_seen;
  logic       popped_q;
  logic       pending_q;
  sfr_cell_t  pending_cell;
  burst_t     burst_now;
  int         burst_beat;
  logic       burst_active;
  sfr_tag_t   marker_tag;
  logic       tables_written;

  // Report a mismatch, keeping the log short
  function automatic void fail(input string message);
    errors++;
    if (errors <= 20) begin
      $display("angle tb: ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Load the case files
  task automatic load_case();
    int file;
    int head, slot, range_log2, chirp_log2, num_rx, num_tx, band_log2, az_log2, el_log2;
    int az_scale, el_scale, epoch, frame, spare, table_id, entry, frame_end, stale, excess;
    int range_bin, dprime, shift;
    logic [39:0] base;
    logic [63:0] address;
    logic [31:0] word, power, noise;
    logic [127:0] record;
    logic [10:0] mask;
    sfr_cell_t cell_item;
    expect_t expect_entry;

    file = $fopen({case_dir, "/heads.txt"}, "r");
    if (file == 0) $fatal(1, "angle tb: cannot open %s/heads.txt", case_dir);
    while ($fscanf(file, "%d %d %d %d %d %d %d %d %d %d %d %d %h %d %d\n", head, slot, range_log2,
                   chirp_log2, num_rx, num_tx, band_log2, az_log2, el_log2, az_scale, el_scale,
                   epoch, base, frame, spare) == 15) begin
      sched_snap[head][slot].range_log2      = 4'(range_log2);
      sched_snap[head][slot].chirp_log2      = 4'(chirp_log2);
      sched_snap[head][slot].num_rx          = 5'(num_rx);
      sched_snap[head][slot].num_tx          = 4'(num_tx);
      sched_snap[head][slot].band_log2       = 3'(band_log2);
      sched_snap[head][slot].az_log2         = 3'(az_log2);
      sched_snap[head][slot].el_log2         = 3'(el_log2);
      sched_snap[head][slot].az_scale        = 6'(az_scale);
      sched_snap[head][slot].el_scale        = 4'(el_scale);
      sched_snap[head][slot].cube_base[slot] = base;
      sched_snap[head][slot].bank_calib      = 1'(spare);
      sched_snap[head][slot].bank_geometry   = 1'(spare);
      sched_slot_epoch[head][slot]           = 4'(epoch);
      sched_slot_frame[head][slot]           = 16'(frame);
    end
    $fclose(file);

    file = $fopen({case_dir, "/memory.txt"}, "r");
    if (file == 0) $fatal(1, "angle tb: cannot open memory.txt");
    while ($fscanf(file, "%h %h\n", address, word) == 2) begin
      memory[longint'(address)] = word;
    end
    $fclose(file);

    file = $fopen({case_dir, "/items.txt"}, "r");
    if (file == 0) $fatal(1, "angle tb: cannot open items.txt");
    while ($fscanf(file, "%d %d %d %d %d %d %d %h %h %d\n", head, slot, epoch, frame_end, range_bin,
                   dprime, shift, power, noise, excess) == 10) begin
      cell_item           = '0;
      cell_item.tag.head  = HEAD_W'(head);
      cell_item.tag.slot  = 1'(slot);
      cell_item.tag.epoch = EPOCH_W'(epoch);
      cell_item.frame_end = 1'(frame_end);
      cell_item.range_bin = RANGE_BIN_W'(range_bin);
      cell_item.dprime    = DPRIME_W'(dprime);
      cell_item.shift     = BAND_W'(shift);
      cell_item.power     = power;
      cell_item.noise     = noise;
      cell_item.excess    = POINT_CNT_W'(excess);
      items.push_back(cell_item);
    end
    $fclose(file);

    file = $fopen({case_dir, "/expected.txt"}, "r");
    if (file == 0) $fatal(1, "angle tb: cannot open expected.txt");
    while ($fscanf(file, "%d %d %d %d %d %d %h %h\n", head, slot, epoch, frame_end, stale, excess,
                   record, mask) == 8) begin
      expect_entry.head      = HEAD_W'(head);
      expect_entry.slot      = 1'(slot);
      expect_entry.epoch     = EPOCH_W'(epoch);
      expect_entry.frame_end = 1'(frame_end);
      expect_entry.stale     = 1'(stale);
      expect_entry.excess    = POINT_CNT_W'(excess);
      expect_entry.record    = record;
      expect_entry.mask      = mask;
      if ((abort_at != 0) && (head == ABORT_HEAD) && (slot == ABORT_SLOT)) begin
        // Content of the aborted slot depends on when the abort lands
        expect_entry.stale = 1'b1;
        expect_entry.mask  = '0;
      end
      expected.push_back(expect_entry);
      if (expect_entry.mask != '0) begin
        sat_expected.push_back(expect_entry);
      end
    end
    $fclose(file);
    $display("angle tb: case %s, %0d items, %0d memory words, %0d saturating cells", case_dir,
             items.size(), memory.size(), sat_expected.size());
  endtask

  // Write both tables of every head, bank 0
  task automatic write_tables();
    int file;
    int head, table_id, entry;
    logic [31:0] word;
    int count;
    file = $fopen({case_dir, "/tables.txt"}, "r");
    if (file == 0) $fatal(1, "angle tb: cannot open tables.txt");
    count = 0;
    while ($fscanf(file, "%d %d %d %h\n", head, table_id, entry, word) == 4) begin
      @(posedge clk);
      ctrl_tbl_wr_valid    <= 1'b1;
      ctrl_tbl_wr.head     <= HEAD_W'(head);
      ctrl_tbl_wr.table_id <= sfr_table_e'(table_id);
      ctrl_tbl_wr.bank     <= 1'b0;
      ctrl_tbl_wr.addr     <= TBL_ADDR_W'(entry);
      ctrl_tbl_wr.data     <= word;
      count++;
    end
    @(posedge clk);
    ctrl_tbl_wr_valid <= 1'b0;
    $fclose(file);
    $display("angle tb: %0d table entries written", count);
  endtask

  // Read one gathered word, unknown addresses return a fixed pattern
  function automatic logic [31:0] read_word(input longint address);
    if (memory.exists(address)) begin
      return memory[address];
    end
    return 32'h5a5a_0000 ^ 32'(address);
  endfunction

  initial begin
    int plusarg;
    if (!$value$plusargs("case=%s", case_dir)) $fatal(1, "angle tb: +case=<dir> is required");
    if (!$value$plusargs("backpressure=%d", plusarg)) plusarg = 0;
    backpressure = plusarg != 0;
    if (!$value$plusargs("throughput=%d", plusarg)) plusarg = 0;
    throughput = plusarg != 0;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("abort_at=%d", abort_at)) abort_at = 0;
    reset_done = 1'b0;
    load_case();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    write_tables();
    tables_written = 1'b1;
  end

  // Scheduler and detection: pop only on ready, never in two cycles running, the cell_item one cycle later
  logic tables_done;
  assign tables_done = tables_written;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      detect_angle_valid <= 1'b0;
      detect_angle_cell  <= '0;
    end
    detect_angle_valid <= rst_n && pending_q;
    detect_angle_cell  <= pending_cell;
    pending_q          <= 1'b0;
    popped_q           <= 1'b0;
    if (tables_done && angle_sched_ready && !popped_q && (item_index < items.size())
        && (!backpressure || ($urandom_range(0, 3) != 0))) begin
      pending_q    <= 1'b1;
      pending_cell <= items[item_index];
      popped_q     <= 1'b1;
      item_index   <= item_index + 1;
    end
    if (!rst_n) begin
      pending_q  <= 1'b0;
      item_index <= 0;
    end
  end

  initial begin
    cycle     = 0;
    pending_q = 1'b0;
    popped_q  = 1'b0;
  end

  // Memory: requests accepted with optional backpressure, data after a random latency, one beat per cycle
  always @(posedge clk) begin
    angle_fabric_req_ready <= !backpressure || ($urandom_range(0, 2) != 0);
    if (rst_n && angle_fabric_req_valid && angle_fabric_req_ready) begin
      burst_t burst;
      burst.addr  = angle_fabric_req.addr;
      burst.beats = int'(angle_fabric_req.len) + 1;
      burst.head  = angle_fabric_req.tag.head;
      burst.due   = cycle + longint'($urandom_range(30, 90));
      if (angle_fabric_req.addr[4:0] != '0) fail("gather address not beat aligned");
      if ((angle_fabric_req.addr[11:0] + 12'(32 * burst.beats - 1)) < angle_fabric_req.addr[11:0]) begin
        fail("gather burst crosses a 4 KB boundary");
      end
      bursts.push_back(burst);
    end
    fabric_angle_rdat_valid <= 1'b0;
    if (!rst_n) begin
      bursts.delete();
      burst_active = 1'b0;
    end
    if (rst_n && !burst_active && (bursts.size() != 0) && (bursts[0].due <= cycle)) begin
      burst_now     = bursts.pop_front();
      burst_beat    = 0;
      burst_active  = 1'b1;
    end
    if (burst_active) begin
      logic [AXI_DATA_W-1:0] data;
      for (int word_index = 0; word_index < 8; word_index++) begin
        data[32*word_index +: 32] = read_word(longint'(burst_now.addr) + 32 * burst_beat + 4 * word_index);
      end
      fabric_angle_rdat_valid <= 1'b1;
      fabric_angle_rdat.data  <= data;
      fabric_angle_rdat.last  <= (burst_beat == burst_now.beats - 1);
      fabric_angle_rdat.err   <= 1'b0;
      fabric_angle_rdat.head  <= burst_now.head;
      burst_beat++;
      if (burst_beat == burst_now.beats) begin
        burst_active = 1'b0;
      end
    end
  end

  initial begin
    burst_active = 1'b0;
  end

  // Output: compare every message in order with the model
  always @(posedge clk) begin
    angle_output_ready <= !backpressure || ($urandom_range(0, 3) != 0);
    if (rst_n && angle_output_valid && angle_output_ready) begin
      if (out_index >= expected.size()) begin
        fail("message beyond the expected list");
      end else begin
        expect_t entry;
        entry = expected[out_index];
        if ((angle_output_msg.tag.head != entry.head) || (angle_output_msg.tag.slot != entry.slot)
            || (angle_output_msg.tag.epoch != entry.epoch)) begin
          fail($sformatf("message %0d tag %0d/%0d/%0d, expected %0d/%0d/%0d", out_index,
                         angle_output_msg.tag.head, angle_output_msg.tag.slot, angle_output_msg.tag.epoch,
                         entry.head, entry.slot, entry.epoch));
        end
        if (angle_output_msg.frame_end != entry.frame_end) begin
          fail($sformatf("message %0d frame_end %0d", out_index, angle_output_msg.frame_end));
        end
        if (entry.frame_end && (angle_output_msg.excess != entry.excess)) begin
          fail($sformatf("marker %0d excess %0d, expected %0d", out_index, angle_output_msg.excess, entry.excess));
        end
        if (!entry.stale && (angle_output_msg.record != entry.record)) begin
          fail($sformatf("message %0d record %032h, expected %032h", out_index, angle_output_msg.record,
                         entry.record));
        end
      end
      if (angle_output_msg.frame_end) begin
        marker_tag <= angle_output_msg.tag;
      end
      out_time.push_back(cycle);
      out_index <= out_index + 1;
    end
    if (!rst_n) begin
      out_index <= 0;
      out_time.delete();
    end
  end

  // Saturation reports in order of the saturating cells
  always @(posedge clk) begin
    if (rst_n && angle_sat_valid && !((abort_at != 0) && (angle_sat.tag.head == HEAD_W'(ABORT_HEAD))
                                      && (angle_sat.tag.slot == 1'(ABORT_SLOT)))) begin
      if (sat_seen >= sat_expected.size()) begin
        fail($sformatf("unexpected saturation report %03h", angle_sat.stages));
      end else if ((angle_sat.stages != sat_expected[sat_seen].mask)
                   || (angle_sat.tag.head != sat_expected[sat_seen].head)) begin
        fail($sformatf("saturation report %03h head %0d, expected %03h head %0d", angle_sat.stages,
                       angle_sat.tag.head, sat_expected[sat_seen].mask, sat_expected[sat_seen].head));
      end
      sat_seen <= sat_seen + 1;
    end
    if (rst_n && angle_sched_frame_done_valid) begin
      markers_done <= markers_done + 1;
      if (angle_sched_frame_done != marker_tag) begin
        fail("frame-done tag differs from the marker just taken");
      end
    end
    if (!rst_n) begin
      sat_seen     <= 0;
      markers_done <= 0;
    end
  end

  initial begin
    out_index    = 0;
    sat_seen     = 0;
    markers_done = 0;
    errors       = 0;
    item_index   = 0;
  end

  // Core reset in mid-traffic, then the whole case again from the first cycle after it
  always @(posedge clk) begin
    if ((reset_at != 0) && !reset_done && rst_n && (out_index == reset_at)) begin
      reset_done = 1'b1;
      $display("angle tb: core reset after %0d messages, with %0d items popped", out_index, item_index);
      rst_n <= 1'b0;
      repeat (4) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

  // Abort one slot in mid-traffic by advancing its epoch
  always @(posedge clk) begin
    if ((abort_at != 0) && (cycle == longint'(abort_at))) begin
      $display("angle tb: epoch of head %0d slot %0d advanced with %0d items popped", ABORT_HEAD, ABORT_SLOT,
               item_index);
      sched_slot_epoch[ABORT_HEAD][ABORT_SLOT] <= sched_slot_epoch[ABORT_HEAD][ABORT_SLOT] + 1'b1;
    end
  end

  // One hold report per item, in the order the items were delivered
  sfr_cell_t delivered [$];
  int        holds_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      delivered.delete();
    end
    if (rst_n && detect_angle_valid) begin
      delivered.push_back(detect_angle_cell);
    end
    if (rst_n && angle_sched_hold_valid) begin
      if (delivered.size() == 0) begin
        fail("hold report without an item");
      end else begin
        sfr_cell_t item;
        item = delivered.pop_front();
        if ((angle_sched_hold.head != item.tag.head) || (angle_sched_hold.slot != item.tag.slot)
            || (angle_sched_hold.cycles == '0) || (item.frame_end && angle_sched_hold.data)) begin
          fail($sformatf("hold report %p for item of head %0d slot %0d", angle_sched_hold,
                         item.tag.head, item.tag.slot));
        end
      end
      holds_seen++;
    end
  end

  // Finish, measure and report
  initial begin
    int markers;
    real per_cell;
    wait (rst_n);
    while ((out_index < expected.size()) && (cycle < longint'(TIMEOUT))) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    if (out_index != expected.size()) begin
      fail($sformatf("time-out with %0d of %0d messages", out_index, expected.size()));
    end
    if (sat_seen != sat_expected.size()) begin
      fail($sformatf("%0d saturation reports, expected %0d", sat_seen, sat_expected.size()));
    end
    markers = 0;
    foreach (expected[index]) begin
      if (expected[index].frame_end && !((abort_at != 0) && (expected[index].head == HEAD_W'(ABORT_HEAD))
                                         && (expected[index].slot == 1'(ABORT_SLOT)))) begin
        markers++;
      end
    end
    if (markers_done != markers) begin
      fail($sformatf("%0d frame-done pulses, expected %0d", markers_done, markers));
    end
    if (angle_sched_busy != '0) begin
      fail($sformatf("busy vector %b still set when idle", angle_sched_busy));
    end
    if ((holds_seen == 0) || (delivered.size() != 0)) begin
      fail($sformatf("%0d hold reports, %0d items never reported", holds_seen, delivered.size()));
    end
    $display("angle tb: %0d messages checked against the reference model's records", out_index);
    if (throughput != 0) begin
      if (out_time.size() < WARMUP + MEASURED + 1) begin
        fail("too few records to measure throughput");
      end else begin
        per_cell = real'(out_time[WARMUP + MEASURED] - out_time[WARMUP]) / real'(MEASURED);
        $display("angle engine: %0.1f cycles per cell sustained at N_az = 64, 8 rows (target %0d)",
                 per_cell, TARGET_CYCLES);
        if (per_cell > real'(TARGET_CYCLES)) begin
          fail("throughput target missed");
        end
      end
    end
    if (errors == 0) begin
      $display("angle tb: PASS");
    end else begin
      $display("angle tb: FAIL with %0d errors", errors);
    end
    $finish;
  end

endmodule
