// Ingest interference testbench

module tb_ingest
  import sfr_pkg::*;
  import sfr_ingest_pkg::*;
#(
  parameter int RANGE_FFT_SIZE = RANGE_FFT_MAX
);

  localparam int NH = 2;
  localparam int NS = NUM_SLOTS;

  logic clk;
  logic rst_n;

  // DUT ports
  logic          [NH-1:0][127:0]               s_axis_tdata;
  logic          [NH-1:0][3:0]                 s_axis_tuser;
  logic          [NH-1:0]                      s_axis_tlast;
  logic          [NH-1:0]                      s_axis_tvalid;
  logic          [NH-1:0]                      s_axis_tready;
  sfr_cfg_t      [NH-1:0]                      ctrl_cfg_next;
  logic          [NH-1:0]                      ctrl_head_run;
  logic                                        ctrl_tbl_wr_valid;
  sfr_tbl_wr_t                                 ctrl_tbl_wr;
  sfr_cfg_t      [NH-1:0][NS-1:0]              sched_snap;
  logic          [NH-1:0][NS-1:0][EPOCH_W-1:0] sched_slot_epoch;
  logic          [NH-1:0]                      sched_head_purge;
  logic          [NH-1:0]                      sched_ingest_slot_free;
  logic          [NH-1:0]                      sched_ingest_slot;
  logic          [NH-1:0]                      ingest_sched_frame_start;
  logic          [NH-1:0]                      ingest_sched_frame_accept;
  logic          [NH-1:0]                      ingest_sched_frame_end;
  logic          [NH-1:0]                      ingest_sched_frame_drop;
  logic          [NH-1:0]                      ingest_sched_cc_ready;
  logic          [1:0]                         ingest_sched_pipe_ready;
  logic          [NH-1:0]                      ingest_sched_input_done;
  logic          [NH-1:0][NS-1:0]              ingest_sched_busy;
  logic                                        sched_range_valid;
  sfr_range_dispatch_t                         sched_range_dispatch;
  logic          [1:0]                         ingest_range_valid;
  sfr_range_in_t [1:0]                         ingest_range_beat;
  sfr_head_evt_t [NH-1:0]                      ingest_ctrl_evt;
  logic          [NH-1:0][NS-1:0][INTF_WIDE_W-1:0] ingest_slot_wide;

  // Reports are not checked, because most cases never load the window table and reads of it may
  // report
  sfr_ecc_evt_t [1:0] ingest_ecc;

  sfr_ingest #(
    .NUM_HEADS      (NH),
    .RANGE_FFT_SIZE (RANGE_FFT_SIZE)
  ) u_dut (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .s_axis_tdata              (s_axis_tdata),
    .s_axis_tuser              (s_axis_tuser),
    .s_axis_tlast              (s_axis_tlast),
    .s_axis_tvalid             (s_axis_tvalid),
    .s_axis_tready             (s_axis_tready),
    .ctrl_cfg_next             (ctrl_cfg_next),
    .ctrl_head_run             (ctrl_head_run),
    .ctrl_tbl_wr_valid         (ctrl_tbl_wr_valid),
    .ctrl_tbl_wr               (ctrl_tbl_wr),
    .sched_snap                (sched_snap),
    .sched_slot_epoch          (sched_slot_epoch),
    .sched_head_purge          (sched_head_purge),
    .sched_ingest_slot_free    (sched_ingest_slot_free),
    .sched_ingest_slot         (sched_ingest_slot),
    .ingest_sched_frame_start  (ingest_sched_frame_start),
    .ingest_sched_frame_accept (ingest_sched_frame_accept),
    .ingest_sched_frame_end    (ingest_sched_frame_end),
    .ingest_sched_frame_drop   (ingest_sched_frame_drop),
    .ingest_sched_cc_ready     (ingest_sched_cc_ready),
    .ingest_sched_pipe_ready   (ingest_sched_pipe_ready),
    .ingest_sched_input_done   (ingest_sched_input_done),
    .ingest_sched_busy         (ingest_sched_busy),
    .sched_range_valid         (sched_range_valid),
    .sched_range_dispatch      (sched_range_dispatch),
    .ingest_range_valid        (ingest_range_valid),
    .ingest_range_beat         (ingest_range_beat),
    .ingest_ctrl_evt           (ingest_ctrl_evt),
    .ingest_slot_wide          (ingest_slot_wide),
    .ctrl_ingest_ecc           ('0),
    .ingest_ctrl_ecc           (ingest_ecc)
  );

  // Clock and cycle watchdog
  longint cycle;
  int     cycles_max;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
    end
    if (rst_n && (cycle > longint'(cycles_max))) begin
      $display("watchdog: %0d cycles", cycle);
      $display("0 passed, 1 failed");
      $finish;
    end
  end

  // Settings from the run script
  sfr_cfg_t cfg;
  int       range_log2;
  int       chirp_log2;
  int       num_rx;
  int       dc_enable;
  int       intf_enable;
  int       threshold;
  int       guard;
  int       taper_log2;
  int       wide;
  int       slot_bank [NS];
  string    beat_path;
  string    table_path;
  string    out_path;

  initial begin
    if (!$value$plusargs("range_log2=%d", range_log2)) range_log2 = 6;
    if (!$value$plusargs("chirp_log2=%d", chirp_log2)) chirp_log2 = 5;
    if (!$value$plusargs("num_rx=%d", num_rx)) num_rx = 1;
    if (!$value$plusargs("dc_enable=%d", dc_enable)) dc_enable = 0;
    if (!$value$plusargs("intf_enable=%d", intf_enable)) intf_enable = 0;
    if (!$value$plusargs("threshold=%d", threshold)) threshold = 0;
    if (!$value$plusargs("guard=%d", guard)) guard = 0;
    if (!$value$plusargs("taper_log2=%d", taper_log2)) taper_log2 = 0;
    if (!$value$plusargs("wide=%d", wide)) wide = 0;
    if (!$value$plusargs("cycles=%d", cycles_max)) cycles_max = 200000;
    if (!$value$plusargs("beats=%s", beat_path)) beat_path = "beats.txt";
    if (!$value$plusargs("out=%s", out_path)) out_path = "out.txt";
    if (!$value$plusargs("tables=%s", table_path)) table_path = "";
    if (!$value$plusargs("bank_slot0=%d", slot_bank[0])) slot_bank[0] = 0;
    if (!$value$plusargs("bank_slot1=%d", slot_bank[1])) slot_bank[1] = 0;
    cfg                 = '0;
    cfg.range_log2      = 4'(range_log2);
    cfg.chirp_log2      = 4'(chirp_log2);
    cfg.num_rx          = 5'(num_rx);
    cfg.dc_enable       = 1'(dc_enable);
    cfg.intf_enable     = 1'(intf_enable);
    cfg.intf_threshold  = 16'(threshold);
    cfg.intf_guard      = 8'(guard);
    cfg.intf_taper_log2 = 4'(taper_log2);
    cfg.intf_wide       = 8'(wide);
    cfg.stall_timeout   = 16'hFFFF;
  end

  always_comb begin
    for (int head = 0; head < NH; head++) begin
      ctrl_cfg_next[head] = cfg;
      for (int slot = 0; slot < NS; slot++) begin
        sched_snap[head][slot]                = cfg;
        sched_snap[head][slot].bank_range_win = 1'(slot_bank[slot]);
      end
    end
  end

  assign sched_slot_epoch       = '0;
  assign sched_head_purge       = '0;
  assign sched_ingest_slot_free = '1;

  // Alternate the frame slots as the scheduler would
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sched_ingest_slot <= '0;
    end else begin
      for (int head = 0; head < NH; head++) begin
        if (ingest_sched_frame_accept[head]) begin
          sched_ingest_slot[head] <= !sched_ingest_slot[head];
        end
      end
    end
  end

  // Dispatch one channel-chirp at a time to pipe 0, as the scheduler's input lock does
  logic locked_q;
  logic [1:0] wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_q             <= 1'b0;
      wait_q               <= '0;
      sched_range_valid    <= 1'b0;
      sched_range_dispatch <= '0;
    end else begin
      sched_range_valid <= 1'b0;
      if (wait_q != '0) begin
        wait_q <= wait_q - 1'b1;
      end
      if (locked_q) begin
        if (ingest_sched_input_done[0]) begin
          locked_q <= 1'b0;
          wait_q   <= 2'd2;
        end
      end else if ((wait_q == '0) && !sched_range_valid && ingest_sched_cc_ready[0]
                   && ingest_sched_pipe_ready[0]) begin
        sched_range_valid             <= 1'b1;
        sched_range_dispatch          <= '0;
        sched_range_dispatch.tag.head <= '0;
        sched_range_dispatch.pipe     <= 1'b0;
        locked_q                      <= 1'b1;
      end
    end
  end

  // Range beats and wide-span events
  int           out_fd;
  logic [127:0] sample_bits;
  logic [63:0]  window_bits;
  int beats_out;
  int wide_events;
  int accepts;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beats_out   <= 0;
      wide_events <= 0;
      accepts     <= 0;
    end else if (ingest_range_valid[0]) begin
      sample_bits = ingest_range_beat[0].sample;
      window_bits = ingest_range_beat[0].window;
      $fwrite(out_fd, "o %0d %0d %032h %016h\n", ingest_range_beat[0].hdr.chirp,
              ingest_range_beat[0].hdr.rx, sample_bits, window_bits);
      beats_out <= beats_out + 1;
    end
    if (rst_n && ingest_range_valid[1]) begin
      $display("error: a beat on pipe 1, which is never dispatched");
    end
    if (rst_n && ingest_ctrl_evt[0].intf_wide) begin
      wide_events <= wide_events + 1;
    end
    if (rst_n && ingest_sched_frame_accept[0]) begin
      accepts <= accepts + 1;
    end
    if (rst_n && ingest_sched_frame_drop[0]) begin
      $display("error: frame dropped at cycle %0d, causes %b", cycle, ingest_ctrl_evt[0].drop);
    end
  end

  // Beats from the file: user, last, data and idle cycles before the beat
  logic [3:0]   beat_user [$];
  logic         beat_last [$];
  logic [127:0] beat_data [$];
  int           beat_gap [$];
  int           beat_count;
  logic         stream_on;
  int           current_q;
  int           wait_q_cycles;

  logic         drive_valid;
  logic [3:0]   drive_user;
  logic         drive_last;
  logic [127:0] drive_data;

  // Present each beat after its idle cycles
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_q        <= 0;
      wait_q_cycles    <= 0;
      drive_valid <= 1'b0;
    end else if (stream_on) begin
      int next;
      next = current_q;
      if (drive_valid && s_axis_tready[0]) begin
        next = current_q + 1;
        current_q <= next;
      end
      if (!drive_valid || s_axis_tready[0]) begin
        if (next >= beat_count) begin
          drive_valid <= 1'b0;
        end else if ((next != current_q) && (beat_gap[next] != 0)) begin
          drive_valid <= 1'b0;
          wait_q_cycles    <= beat_gap[next] - 1;
        end else if ((next == current_q) && (wait_q_cycles != 0)) begin
          wait_q_cycles <= wait_q_cycles - 1;
        end else begin
          drive_valid <= 1'b1;
          drive_user  <= beat_user[next];
          drive_last  <= beat_last[next];
          drive_data  <= beat_data[next];
        end
      end
    end
  end

  // Window table writes from the file: phase (0 before the stream, 1 beside it), head, bank,
  // entry and coefficient
  int          table_phase [$];
  int          table_head [$];
  int          table_bank [$];
  int          table_entry [$];
  int          table_data [$];

  task automatic write_tables(input int phase);
    for (int i = 0; i < table_phase.size(); i++) begin
      if (table_phase[i] == phase) begin
        @(posedge clk);
        ctrl_tbl_wr_valid    <= 1'b1;
        ctrl_tbl_wr.head     <= HEAD_W'(table_head[i]);
        ctrl_tbl_wr.table_id <= TBL_RANGE_WIN;
        ctrl_tbl_wr.bank     <= 1'(table_bank[i]);
        ctrl_tbl_wr.addr     <= TBL_ADDR_W'(table_entry[i]);
        ctrl_tbl_wr.data     <= 32'(table_data[i]);
      end
    end
    @(posedge clk);
    ctrl_tbl_wr_valid <= 1'b0;
  endtask

  assign s_axis_tvalid = {1'b0, drive_valid};
  assign s_axis_tuser  = {4'd0, drive_user};
  assign s_axis_tlast  = {1'b0, drive_last};
  assign s_axis_tdata  = {128'd0, drive_data};

  initial begin
    int           beat_fd;
    int           code;
    int           user;
    int           last;
    int           gap;
    logic [127:0] data;

    rst_n             = 1'b0;
    ctrl_head_run     = '0;
    stream_on         = 1'b0;
    ctrl_tbl_wr_valid = 1'b0;
    ctrl_tbl_wr       = '0;
    out_fd = $fopen(out_path, "w");
    beat_fd = $fopen(beat_path, "r");
    if (beat_fd == 0) begin
      $display("error: no beat file %s", beat_path);
      $display("0 passed, 1 failed");
      $finish;
    end
    while (!$feof(beat_fd)) begin
      code = $fscanf(beat_fd, "%h %h %h %d\n", user, last, data, gap);
      if (code != 4) begin
        break;
      end
      beat_user.push_back(4'(user));
      beat_last.push_back(1'(last));
      beat_data.push_back(data);
      beat_gap.push_back(gap);
    end
    $fclose(beat_fd);
    beat_count = beat_user.size();

    // Read the table writes, if the case has any
    if (table_path != "") begin
      int table_fd;
      int phase;
      int head;
      int bank;
      int entry;
      int value;
      table_fd = $fopen(table_path, "r");
      if (table_fd == 0) begin
        $display("error: no table file %s", table_path);
        $display("0 passed, 1 failed");
        $finish;
      end
      while (!$feof(table_fd)) begin
        code = $fscanf(table_fd, "%d %d %d %d %h\n", phase, head, bank, entry, value);
        if (code != 5) begin
          break;
        end
        table_phase.push_back(phase);
        table_head.push_back(head);
        table_bank.push_back(bank);
        table_entry.push_back(entry);
        table_data.push_back(value);
      end
      $fclose(table_fd);
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (20) @(posedge clk);

    // Load the tables that the stream starts with
    $display("tb_ingest: %0d table writes from %s", table_phase.size(), table_path);
    write_tables(0);
    ctrl_head_run[0] <= 1'b1;
    repeat (5) @(posedge clk);

    // Stream, with the remaining table writes beside the first frame
    $display("tb_ingest: streaming %0d beats from %s", beat_count, beat_path);
    stream_on <= 1'b1;
    write_tables(1);
    while (current_q < beat_count) begin
      @(posedge clk);
    end

    // Wait for every beat to come out
    while (beats_out < beat_count) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    $fclose(out_fd);
    $display("result beats %0d wide_events %0d slot_wide %0d %0d accepts %0d", beats_out,
             wide_events, ingest_slot_wide[0][0], ingest_slot_wide[0][1], accepts);
    $display("tb_ingest: done at cycle %0d", cycle);
    $finish;
  end

endmodule
