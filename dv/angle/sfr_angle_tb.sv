// Angle engine testbench

module sfr_angle_tb;
  import sfr_pkg::*;

  localparam int NUM_HEADS     = 4;
  localparam int TIMEOUT       = 400000;
  localparam int WARMUP        = 8;
  localparam int MEASURED      = 64;
  localparam int TARGET_CYCLES = 200;
  localparam int SWEEP_ABORTS  = 14;
  localparam int SWEEP_STEPS   = 7;
  localparam int SWEEP_WAIT    = 2000;

  // How a message's record is checked
  typedef enum {
    CHECK_EXACT,
    CHECK_ZERO,
    CHECK_EITHER,
    CHECK_SWEEP,
    CHECK_NONE
  } check_e;

  // How the sweep delivered an item of the aborted slot
  typedef enum {
    SWEEP_NONE,
    SWEEP_ABORTED,
    SWEEP_WHOLE,
    SWEEP_STALE
  } sweep_e;

  typedef struct {
    logic [HEAD_W-1:0]      head;
    logic                   slot;
    logic [EPOCH_W-1:0]     epoch;
    logic                   frame_end;
    check_e                 check;
    logic [POINT_CNT_W-1:0] excess;
    logic [127:0]           record;
    logic [10:0]            mask;
    logic [127:0]           zero_record;
    int                     beats;
    logic [10:0]            model_mask;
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
  int         abort_head;
  int         abort_slot;
  bit         abort_sweep;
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
    logic [127:0] record, zero_record;
    logic [10:0] mask, model_mask;
    int beats;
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
    while ($fscanf(file, "%d %d %d %d %d %d %h %h %h %d %h\n", head, slot, epoch, frame_end, stale, excess,
                   record, mask, zero_record, beats, model_mask) == 11) begin
      expect_entry.head        = HEAD_W'(head);
      expect_entry.slot        = 1'(slot);
      expect_entry.epoch       = EPOCH_W'(epoch);
      expect_entry.frame_end   = 1'(frame_end);
      expect_entry.excess      = POINT_CNT_W'(excess);
      expect_entry.record      = record;
      expect_entry.mask        = mask;
      expect_entry.zero_record = zero_record;
      expect_entry.beats       = beats;
      expect_entry.model_mask  = model_mask;
      expect_entry.check       = ((stale != 0) && (frame_end == 0)) ? CHECK_ZERO : CHECK_EXACT;
      if (((abort_at != 0) || abort_sweep) && (head == abort_head) && (slot == abort_slot)
          && (frame_end == 0)) begin
        // The content of the aborted slot depends on when the abort lands. A single abort lets
        // a point item carry its data or none, and makes the items that the case stamped stale
        // current, so those are left unchecked. The sweep decides each item as it runs.
        expect_entry.check = abort_sweep ? CHECK_SWEEP : ((stale != 0) ? CHECK_NONE : CHECK_EITHER);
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
    if (!$value$plusargs("abort_head=%d", abort_head)) abort_head = 3;
    if (!$value$plusargs("abort_slot=%d", abort_slot)) abort_slot = 1;
    if (!$value$plusargs("abort_sweep=%d", plusarg)) plusarg = 0;
    abort_sweep = plusarg != 0;
    reset_done = 1'b0;
    load_case();
    abort_origin = sched_slot_epoch[abort_head][abort_slot];
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    write_tables();
    tables_written = 1'b1;
  end

  // Abort sweep: the aborted slot's epoch advances once after each of its point items is popped,
  // alternately at the acceptance of the item's first burst and after a delay that steps with
  // each such item. An item of the delay kind is popped into an empty engine, so that the delay
  // is counted from a fixed point of the gather's walk.
  int                 sweep_items;
  int                 aborts_fired;
  int                 sweep_cut_after;
  int                 sweep_no_burst;
  int                 sweep_whole;
  bit                 abort_pending;
  bit                 abort_on_burst;
  longint             abort_due;
  longint             abort_deadline;
  logic [EPOCH_W-1:0] abort_epoch;
  logic [EPOCH_W-1:0] abort_origin;
  sweep_e             sweep_kind [int];
  int                 beats_seen [int];
  logic [10:0]        sweep_sats [int][$];

  initial begin
    sweep_items     = 0;
    aborts_fired    = 0;
    sweep_cut_after = 0;
    sweep_no_burst  = 0;
    sweep_whole     = 0;
    abort_pending   = 1'b0;
    abort_on_burst  = 1'b0;
    abort_due       = 0;
    abort_deadline  = 0;
    abort_epoch     = '0;
  end

  function automatic bit in_abort_slot(input sfr_cell_t item_cell);
    return (item_cell.tag.head == HEAD_W'(abort_head)) && (item_cell.tag.slot == 1'(abort_slot));
  endfunction

  // The next live item of the swept slot is aborted after a delay
  function automatic bit swept_by_delay(input sfr_cell_t item_cell);
    return in_abort_slot(item_cell) && !item_cell.frame_end && (item_cell.tag.epoch == abort_origin)
           && (sweep_items < SWEEP_ABORTS) && ((sweep_items % 2) == 1);
  endfunction

  // Stamp an item of the aborted slot as it is popped and arm the next abort
  task automatic sweep_deliver(inout sfr_cell_t popped_cell, input int index);
    int delay;
    if (!in_abort_slot(popped_cell) || popped_cell.frame_end) begin
      return;
    end
    if (popped_cell.tag.epoch != abort_origin) begin
      // Epochs have 4 bits and the sweep stops after 14 aborts, so the epoch before its origin
      // is never current and the item stays stale
      popped_cell.tag.epoch = abort_origin - 1'b1;
      sweep_kind[index] = SWEEP_STALE;
    end else begin
      popped_cell.tag.epoch = sched_slot_epoch[abort_head][abort_slot];
      if (sweep_items < SWEEP_ABORTS) begin
        sweep_kind[index] = SWEEP_ABORTED;
        abort_pending     = 1'b1;
        abort_epoch       = popped_cell.tag.epoch;
        abort_on_burst    = (sweep_items % 2) == 0;
        delay             = 2 * (1 + (sweep_items / 2) % SWEEP_STEPS);
        abort_due         = cycle + longint'(delay);
        abort_deadline    = cycle + longint'(SWEEP_WAIT);
        sweep_items++;
      end else begin
        sweep_kind[index] = SWEEP_WHOLE;
      end
    end
    expected[index].epoch = popped_cell.tag.epoch;
  endtask

  // Check a message of the swept slot: the model's record and saturation report when every
  // beat of the item was requested, otherwise the record without data and no report
  task automatic check_swept(input int index, input expect_t entry, input logic [127:0] record);
    sweep_e      kind;
    int          beats;
    int          epoch;
    bit          whole;
    logic [10:0] mask;
    epoch = int'(entry.epoch);
    kind  = sweep_kind.exists(index) ? sweep_kind[index] : SWEEP_NONE;
    beats = beats_seen.exists(epoch) ? beats_seen[epoch] : 0;
    whole = (kind == SWEEP_WHOLE) || ((kind == SWEEP_ABORTED) && (beats == entry.beats));
    if (kind == SWEEP_NONE) begin
      fail($sformatf("message %0d of the swept slot was never popped", index));
    end
    if ((kind == SWEEP_ABORTED) && (beats > entry.beats)) begin
      fail($sformatf("message %0d: %0d beats requested, the cell has %0d", index, beats, entry.beats));
    end
    if (kind == SWEEP_ABORTED) begin
      if (beats == 0) begin
        sweep_no_burst++;
      end else if (!whole) begin
        sweep_cut_after++;
      end else begin
        sweep_whole++;
      end
    end
    if (whole && (record != entry.record)) begin
      fail($sformatf("swept message %0d with all %0d beats, record %032h, expected %032h", index, beats,
                     record, entry.record));
    end
    if (!whole && (record != entry.zero_record)) begin
      fail($sformatf("swept message %0d with %0d of %0d beats, record %032h, expected %032h", index, beats,
                     entry.beats, record, entry.zero_record));
    end
    if (whole && (entry.model_mask != '0)) begin
      if (!sweep_sats.exists(epoch) || (sweep_sats[epoch].size() == 0)) begin
        fail($sformatf("swept message %0d has no saturation report", index));
      end else begin
        mask = sweep_sats[epoch].pop_front();
        if (mask != entry.model_mask) begin
          fail($sformatf("swept message %0d saturation %03h, expected %03h", index, mask, entry.model_mask));
        end
      end
    end else if ((kind == SWEEP_ABORTED) && sweep_sats.exists(epoch) && (sweep_sats[epoch].size() != 0)) begin
      fail($sformatf("saturation report from swept message %0d with %0d of %0d beats", index, beats,
                     entry.beats));
    end
  endtask

  // Scheduler and detection: pop only on ready, never in two cycles running, the cell_item one cycle later
  logic tables_done;
  assign tables_done = tables_written;

  always @(posedge clk) begin
    bit hold;
    bit fire;
    cycle <= cycle + 1;
    if (!rst_n) begin
      detect_angle_valid <= 1'b0;
      detect_angle_cell  <= '0;
    end

    // Abort one slot in mid-traffic by advancing its epoch
    if ((abort_at != 0) && (cycle == longint'(abort_at))) begin
      $display("angle tb: epoch of head %0d slot %0d advanced with %0d items popped", abort_head, abort_slot,
               item_index);
      sched_slot_epoch[abort_head][abort_slot] <= sched_slot_epoch[abort_head][abort_slot] + 1'b1;
    end

    // Advance the swept slot's epoch on its trigger, and hold its items until then
    hold = abort_pending;
    if (abort_sweep && rst_n && abort_pending) begin
      fire = cycle >= abort_deadline;
      if (abort_on_burst) begin
        fire = fire || (angle_fabric_req_valid && angle_fabric_req_ready
                        && (angle_fabric_req.tag.head == HEAD_W'(abort_head))
                        && (angle_fabric_req.tag.slot == 1'(abort_slot))
                        && (angle_fabric_req.tag.epoch == abort_epoch));
      end else begin
        fire = fire || (cycle >= abort_due);
      end
      if (fire) begin
        sched_slot_epoch[abort_head][abort_slot] <= abort_epoch + 1'b1;
        abort_pending = 1'b0;
        aborts_fired++;
      end
    end

    // Count the requested beats of every epoch of the swept slot
    if (abort_sweep && rst_n && angle_fabric_req_valid && angle_fabric_req_ready
        && (angle_fabric_req.tag.head == HEAD_W'(abort_head)) && (angle_fabric_req.tag.slot == 1'(abort_slot))) begin
      if (!beats_seen.exists(int'(angle_fabric_req.tag.epoch))) begin
        beats_seen[int'(angle_fabric_req.tag.epoch)] = 0;
      end
      beats_seen[int'(angle_fabric_req.tag.epoch)] += int'(angle_fabric_req.len) + 1;
    end

    detect_angle_valid <= rst_n && pending_q;
    detect_angle_cell  <= pending_cell;
    pending_q          <= 1'b0;
    popped_q           <= 1'b0;
    if (tables_done && angle_sched_ready && !popped_q && (item_index < items.size())
        && !(hold && in_abort_slot(items[item_index]))
        && !(abort_sweep && swept_by_delay(items[item_index]) && (out_index != item_index))
        && (!backpressure || ($urandom_range(0, 3) != 0))) begin
      sfr_cell_t popped_cell;
      popped_cell = items[item_index];
      if (abort_sweep) begin
        sweep_deliver(popped_cell, item_index);
      end
      pending_q    <= 1'b1;
      pending_cell <= popped_cell;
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
        case (entry.check)
          CHECK_EXACT: begin
            if (angle_output_msg.record != entry.record) begin
              fail($sformatf("message %0d record %032h, expected %032h", out_index, angle_output_msg.record,
                             entry.record));
            end
          end
          CHECK_ZERO: begin
            if (angle_output_msg.record != entry.zero_record) begin
              fail($sformatf("stale message %0d record %032h, expected %032h", out_index,
                             angle_output_msg.record, entry.zero_record));
            end
          end
          CHECK_EITHER: begin
            if ((angle_output_msg.record != entry.record) && (angle_output_msg.record != entry.zero_record)) begin
              fail($sformatf("aborted message %0d record %032h, expected %032h or %032h", out_index,
                             angle_output_msg.record, entry.record, entry.zero_record));
            end
          end
          CHECK_SWEEP: begin
            check_swept(out_index, entry, angle_output_msg.record);
          end
          default: begin
          end
        endcase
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
    if (rst_n && angle_sat_valid && abort_sweep && (angle_sat.tag.head == HEAD_W'(abort_head))
        && (angle_sat.tag.slot == 1'(abort_slot))) begin
      sweep_sats[int'(angle_sat.tag.epoch)].push_back(angle_sat.stages);
    end
    if (rst_n && angle_sat_valid && !(((abort_at != 0) || abort_sweep) && (angle_sat.tag.head == HEAD_W'(abort_head))
                                      && (angle_sat.tag.slot == 1'(abort_slot)))) begin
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
      if (expected[index].frame_end && !(((abort_at != 0) || abort_sweep)
                                         && (expected[index].head == HEAD_W'(abort_head))
                                         && (expected[index].slot == 1'(abort_slot)))) begin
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
    if (abort_sweep) begin
      foreach (sweep_sats[epoch]) begin
        if (sweep_sats[epoch].size() != 0) begin
          fail($sformatf("%0d saturation reports of epoch %0d match no message with data", sweep_sats[epoch].size(),
                         epoch));
        end
      end
      $display("angle tb: %0d aborts swept, %0d items cut after some of their bursts, %0d with no burst, %0d whole",
               aborts_fired, sweep_cut_after, sweep_no_burst, sweep_whole);
      if ((sweep_cut_after == 0) || (sweep_no_burst == 0)) begin
        fail("the sweep missed an abort between bursts or before the first burst");
      end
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
