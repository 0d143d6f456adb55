// Range pipeline testbench

module sfr_range_tb
  import sfr_pkg::*;
(
  input  logic  clk,
  input  string build_dir,
  output bit    done,
  output int    passed,
  output int    failed
);

  localparam int NUM_HEADS      = 4;
  localparam int RANGE_FFT_SIZE = 1024;
  localparam int PIPES          = 2;
  localparam int TIMEOUT        = 20000;
  localparam int RESET_AFTER    = 150;
  localparam int QUIET_CYCLES   = 600;
  localparam int TONE_BEATS     = 256;

  logic                                   rst_n;
  logic           [1:0]                   ingest_range_valid;
  sfr_range_in_t  [1:0]                   ingest_range_beat;
  logic           [1:0]                   range_cube_valid;
  sfr_range_out_t [1:0]                   range_cube_beat;
  logic           [1:0]                   range_sched_done_valid;
  logic           [1:0][HEAD_W-1:0]       range_sched_done_head;
  logic           [1:0]                   range_sat_valid;
  sfr_sat_evt_t   [1:0]                   range_sat;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]    range_sched_busy;

  sfr_ecc_evt_t                           range_ecc;

  sfr_range #(
    .NUM_HEADS      (NUM_HEADS),
    .RANGE_FFT_SIZE (RANGE_FFT_SIZE)
  ) dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .ingest_range_valid     (ingest_range_valid),
    .ingest_range_beat      (ingest_range_beat),
    .range_cube_valid       (range_cube_valid),
    .range_cube_beat        (range_cube_beat),
    .range_sched_done_valid (range_sched_done_valid),
    .range_sched_done_head  (range_sched_done_head),
    .range_sat_valid        (range_sat_valid),
    .range_sat              (range_sat),
    .range_sched_busy       (range_sched_busy),
    .ctrl_range_ecc         ('0),
    .range_ctrl_ecc         (range_ecc)
  );

  // No delay line reports an error, none was injected
  always_ff @(posedge clk) begin
    if (rst_n) begin
      a_no_ecc_report: assert (range_ecc == '0)
        else $error("range FFT reports a RAM error without an injection");
    end
  end

  int    cycle;
  int    job_errors [PIPES];
  int    stim_fd [PIPES];
  int    expect_fd [PIPES];
  int    dump_fd [PIPES];
  bit    stim_done [PIPES];
  int    input_cycles [PIPES][$];
  int    pipe_latency;
  int    jobs_in_flight [NUM_HEADS][NUM_SLOTS];
  int    busy_errors;
  bit    quiet;
  int    quiet_errors;

  // Drive one cycle of one pipe's stimulus
  task automatic drive_line(input int pipe);
    int            fields;
    logic [3:0]    value [10];
    logic [8:0]    chirp;
    logic [9:0]    scale;
    logic [15:0]   word [3*LANES];
    sfr_range_in_t beat;
    if (stim_done[pipe]) begin
      ingest_range_valid[pipe] <= 1'b0;
      return;
    end
    fields = $fscanf(stim_fd[pipe], "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
                     value[0], value[1], value[2], value[3], value[4], value[5], chirp, value[7],
                     value[8], scale, word[0], word[1], word[2], word[3], word[4], word[5],
                     word[6], word[7], word[8], word[9], word[10], word[11]);
    if (fields != 22) begin
      stim_done[pipe] = 1'b1;
      ingest_range_valid[pipe] <= 1'b0;
      return;
    end
    beat.first          = value[1][0];
    beat.last           = value[2][0];
    beat.hdr.tag.head   = value[3][HEAD_W-1:0];
    beat.hdr.tag.slot   = value[4][0];
    beat.hdr.tag.epoch  = value[5];
    beat.hdr.chirp      = chirp;
    beat.hdr.rx         = value[7];
    beat.hdr.range_log2 = value[8];
    beat.hdr.scale      = scale;
    for (int lane = 0; lane < LANES; lane++) begin
      beat.window[lane]    = word[lane];
      beat.sample[lane].re = word[LANES+2*lane];
      beat.sample[lane].im = word[LANES+2*lane+1];
    end
    ingest_range_valid[pipe] <= value[0][0];
    ingest_range_beat[pipe]  <= beat;
    if (value[0][0]) begin
      input_cycles[pipe].push_back(cycle + 1);
    end
  endtask

  // Restart pipe 0 stimulus and expected values from the tone job
  task automatic reopen_stimulus();
    $fclose(stim_fd[0]);
    $fclose(expect_fd[0]);
    stim_fd[0]    = $fopen($sformatf("%s/range_stim_0.txt", build_dir), "r");
    expect_fd[0]  = $fopen($sformatf("%s/range_expect_0.txt", build_dir), "r");
    stim_done[0]  = 1'b0;
    job_errors[0] = 0;
  endtask

  // Compare one output beat and its job events with the expected line
  task automatic check_beat(input int pipe);
    int             fields;
    logic [3:0]     value [8];
    logic [7:0]     beat_index;
    logic [8:0]     chirp;
    logic [10:0]    mask;
    logic [15:0]    word [2*LANES];
    sfr_range_out_t beat;
    bit             bad;
    int             sent;
    beat = range_cube_beat[pipe];
    fields = $fscanf(expect_fd[pipe], "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n",
                     value[0], value[1], beat_index, value[3], value[4], value[5], chirp, value[7],
                     value[2], mask, word[0], word[1], word[2], word[3], word[4], word[5], word[6],
                     word[7]);
    bad = 1'b0;
    if (fields != 18) begin
      $display("FAIL cycle %0d pipe %0d: output beat with no expected line", cycle, pipe);
      failed++;
      return;
    end
    sent = input_cycles[pipe].pop_front();
    if (pipe_latency < 0) begin
      pipe_latency = cycle - sent;
      $display("range tb: pipe latency %0d cycles", pipe_latency);
    end
    if (cycle - sent != pipe_latency) begin
      $display("FAIL cycle %0d pipe %0d: latency %0d, earlier %0d", cycle, pipe, cycle - sent, pipe_latency);
      bad = 1'b1;
    end
    if (beat.first !== value[0][0] || beat.last !== value[1][0] || beat.beat !== beat_index
        || beat.hdr.tag.head !== value[3][HEAD_W-1:0] || beat.hdr.tag.slot !== value[4][0]
        || beat.hdr.tag.epoch !== value[5] || beat.hdr.chirp !== chirp || beat.hdr.rx !== value[7]
        || beat.hdr.range_log2 !== value[2]) begin
      $display("FAIL cycle %0d pipe %0d: header or markers differ at beat %0d", cycle, pipe, beat_index);
      bad = 1'b1;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (beat.sample[lane].re !== word[2*lane] || beat.sample[lane].im !== word[2*lane+1]) begin
        $display("FAIL cycle %0d pipe %0d beat %0d lane %0d: got %h %h, expected %h %h", cycle, pipe,
                 beat_index, lane, beat.sample[lane].re, beat.sample[lane].im, word[2*lane],
                 word[2*lane+1]);
        bad = 1'b1;
      end
    end

    // Done and saturation events come with the last beat only
    if (range_sched_done_valid[pipe] !== value[1][0]) begin
      $display("FAIL cycle %0d pipe %0d: done pulse %b on a beat with last %b", cycle, pipe,
               range_sched_done_valid[pipe], value[1][0]);
      bad = 1'b1;
    end
    if (value[1][0] && range_sched_done_head[pipe] !== value[3][HEAD_W-1:0]) begin
      $display("FAIL cycle %0d pipe %0d: done head %0d", cycle, pipe, range_sched_done_head[pipe]);
      bad = 1'b1;
    end
    if (range_sat_valid[pipe] !== (value[1][0] && mask != '0)) begin
      $display("FAIL cycle %0d pipe %0d: saturation pulse %b, expected mask %h", cycle, pipe,
               range_sat_valid[pipe], mask);
      bad = 1'b1;
    end
    if (range_sat_valid[pipe] && (range_sat[pipe].stages !== mask || range_sat[pipe].tag !== beat.hdr.tag)) begin
      $display("FAIL cycle %0d pipe %0d: saturation mask %h, expected %h", cycle, pipe,
               range_sat[pipe].stages, mask);
      bad = 1'b1;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      $fwrite(dump_fd[pipe], "%h %h ", beat.sample[lane].re, beat.sample[lane].im);
    end
    $fwrite(dump_fd[pipe], "\n");
    if (bad) begin
      job_errors[pipe]++;
    end
    if (value[1][0]) begin
      if (job_errors[pipe] == 0) begin
        passed++;
      end else begin
        failed++;
      end
      $display("range tb: pipe %0d job of head %0d size %0d done at cycle %0d, %0s", pipe,
               beat.hdr.tag.head, 1 << beat.hdr.range_log2, cycle,
               (job_errors[pipe] == 0) ? "ok" : "FAILED");
      job_errors[pipe] = 0;
    end
  endtask

  // Outputs, events and busy bits against an independent job count
  always @(posedge clk) begin
    if (!rst_n) begin
      jobs_in_flight = '{default: 0};
    end else if (quiet) begin
      if (range_cube_valid != '0 || range_sched_done_valid != '0 || range_sat_valid != '0
          || range_sched_busy != '0) begin
        if (quiet_errors < 5) begin
          $display("FAIL cycle %0d: output, event or busy bit after reset with no input", cycle);
        end
        quiet_errors++;
      end
    end else begin
      for (int pipe = 0; pipe < PIPES; pipe++) begin
        if (range_cube_valid[pipe]) begin
          check_beat(pipe);
        end else if (range_sched_done_valid[pipe] || range_sat_valid[pipe]) begin
          $display("FAIL cycle %0d pipe %0d: event without an output beat", cycle, pipe);
          failed++;
        end
      end
      for (int head = 0; head < NUM_HEADS; head++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (range_sched_busy[head][slot] !== (jobs_in_flight[head][slot] != 0)) begin
            if (busy_errors < 5) begin
              $display("FAIL cycle %0d: busy[%0d][%0d] %b with %0d jobs in flight", cycle, head, slot,
                       range_sched_busy[head][slot], jobs_in_flight[head][slot]);
            end
            busy_errors++;
          end
        end
      end
      for (int pipe = 0; pipe < PIPES; pipe++) begin
        if (ingest_range_valid[pipe] && ingest_range_beat[pipe].first) begin
          jobs_in_flight[ingest_range_beat[pipe].hdr.tag.head][ingest_range_beat[pipe].hdr.tag.slot]++;
        end
        if (range_cube_valid[pipe] && range_cube_beat[pipe].last) begin
          jobs_in_flight[range_cube_beat[pipe].hdr.tag.head][range_cube_beat[pipe].hdr.tag.slot]--;
        end
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    int settle;
    bit opened;
    done         = 1'b0;
    opened       = 1'b1;
    cycle        = 0;
    passed       = 0;
    failed       = 0;
    busy_errors  = 0;
    quiet        = 1'b0;
    quiet_errors = 0;
    pipe_latency = -1;
    jobs_in_flight = '{default: 0};
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      job_errors[pipe] = 0;
      stim_done[pipe]  = 1'b0;
      stim_fd[pipe]    = $fopen($sformatf("%s/range_stim_%0d.txt", build_dir, pipe), "r");
      expect_fd[pipe]  = $fopen($sformatf("%s/range_expect_%0d.txt", build_dir, pipe), "r");
      dump_fd[pipe]    = $fopen($sformatf("%s/range_dump_%0d.txt", build_dir, pipe), "w");
      if (stim_fd[pipe] == 0 || expect_fd[pipe] == 0 || dump_fd[pipe] == 0) begin
        opened = 1'b0;
      end
    end
    if (!opened) begin
      $display("FAIL: cannot open the range vector files in %s", build_dir);
      failed = 1;
      done   = 1'b1;
    end else begin
    ingest_range_valid = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);
    while (!(stim_done[0] && stim_done[1])) begin
      drive_line(0);
      drive_line(1);
      @(posedge clk);
    end
    settle = 0;
    while ((input_cycles[0].size() != 0 || input_cycles[1].size() != 0) && settle < TIMEOUT) begin
      @(posedge clk);
      settle++;
    end
    repeat (4) @(posedge clk);
    if (input_cycles[0].size() != 0 || input_cycles[1].size() != 0) begin
      $display("FAIL: input beats never came out");
      failed++;
    end

    // Reset pipe traffic in the middle of the tone job
    $display("range tb: reset in mid-job at cycle %0d", cycle);
    reopen_stimulus();
    for (int line = 0; line < RESET_AFTER; line++) begin
      drive_line(0);
      @(posedge clk);
    end
    rst_n <= 1'b0;
    ingest_range_valid <= '0;
    repeat (3) @(posedge clk);
    input_cycles[0].delete();
    rst_n <= 1'b1;

    // Nothing may come out of the pipe until new input arrives
    quiet = 1'b1;
    repeat (QUIET_CYCLES) @(posedge clk);
    quiet = 1'b0;
    if (quiet_errors != 0) begin
      $display("FAIL: %0d cycles with output after reset", quiet_errors);
      failed++;
    end else begin
      passed++;
    end

    // Run the tone job again from the first cycle after the quiet period
    $display("range tb: tone job again after reset at cycle %0d", cycle);
    reopen_stimulus();
    while (!stim_done[0]) begin
      drive_line(0);
      @(posedge clk);
      if (input_cycles[0].size() == TONE_BEATS) begin
        stim_done[0] = 1'b1;
      end
    end
    ingest_range_valid <= '0;
    settle = 0;
    while (input_cycles[0].size() != 0 && settle < TIMEOUT) begin
      @(posedge clk);
      settle++;
    end
    repeat (4) @(posedge clk);
    if (input_cycles[0].size() != 0) begin
      $display("FAIL: tone job after reset never came out");
      failed++;
    end

    if (busy_errors != 0) begin
      $display("FAIL: %0d cycles with a wrong busy bit", busy_errors);
      failed++;
    end else begin
      passed++;
    end
    $fclose(dump_fd[0]);
    $fclose(dump_fd[1]);
    $display("range tb: %0d passed, %0d failed", passed, failed);
    done = 1'b1;
    end
  end

endmodule
