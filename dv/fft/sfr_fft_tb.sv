// FFT core testbench

module sfr_fft_tb
  import sfr_pkg::*;
#(
  parameter int MAX_LOG2 = 10
) (
  input  logic  clk,
  input  string build_dir,
  output bit    done,
  output int    passed,
  output int    failed
);

  localparam int TAG_W    = 16;
  localparam int TIMEOUT  = 200000;

  logic                      rst_n;
  logic                      in_valid;
  logic                      in_first;
  logic                      in_last;
  logic [3:0]                in_log2;
  logic [MAX_LOG2-1:0]       in_scale;
  logic [TAG_W-1:0]          in_tag;
  sfr_cplx_fft_t [LANES-1:0] in_data;
  logic                      out_valid;
  logic                      out_first;
  logic                      out_last;
  logic [TAG_W-1:0]          out_tag;
  sfr_cplx_fft_t [LANES-1:0] out_data;
  logic [MAX_LOG2-1:0]       out_sat;

  sfr_ecc_evt_t [MAX_LOG2-3:0] fft_ecc;
  sfr_ecc_ctl_t                fft_ecc_control;

  sfr_fft #(
    .MAX_LOG2 (MAX_LOG2),
    .TAG_W    (TAG_W)
  ) dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_first     (in_first),
    .in_last      (in_last),
    .in_log2      (in_log2),
    .in_scale     (in_scale),
    .in_tag       (in_tag),
    .in_data      (in_data),
    .out_valid    (out_valid),
    .out_first    (out_first),
    .out_last     (out_last),
    .out_tag      (out_tag),
    .out_data     (out_data),
    .out_sat      (out_sat),
    .ctrl_fft_ecc (fft_ecc_control),
    .fft_ctrl_ecc (fft_ecc)
  );

  // Count the corrected reads of each delay line, the single injection must give one per RAM
  int           ecc_count [MAX_LOG2-2];
  logic         unused_ecc;

  assign unused_ecc = ^fft_ecc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < MAX_LOG2 - 2; stage++) begin
        ecc_count[stage] <= 0;
      end
    end else begin
      for (int stage = 0; stage < MAX_LOG2 - 2; stage++) begin
        a_no_uncorrected: assert (fft_ecc[stage].uncorrected == '0)
          else $error("the delay line of FFT stage %0d reports an uncorrectable read", stage);
        ecc_count[stage] <= ecc_count[stage] + int'(fft_ecc[stage].corrected);
      end
    end
  end

  int    cycle;
  int    beats_checked;
  int    beat_errors;
  int    job_errors;
  int    stim_fd;
  int    expect_fd;
  int    dump_fd;
  int    input_cycles [$];

  // Drive one cycle of stimulus per line
  task automatic drive_line(output bit end_of_file);
    int                  fields;
    logic                valid;
    logic                first;
    logic                last;
    logic [3:0]          log2;
    logic [MAX_LOG2-1:0] scale;
    logic [TAG_W-1:0]    tag;
    logic [19:0]         value [2*LANES];
    fields = $fscanf(stim_fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h\n", valid, first, last,
                     log2, scale, tag, value[0], value[1], value[2], value[3], value[4], value[5],
                     value[6], value[7]);
    end_of_file = (fields != 14);
    if (end_of_file) begin
      valid = 1'b0;
    end
    in_valid <= valid;
    in_first <= first;
    in_last  <= last;
    in_log2  <= log2;
    in_scale <= scale;
    in_tag   <= tag;
    for (int lane = 0; lane < LANES; lane++) begin
      in_data[lane].re <= value[2*lane];
      in_data[lane].im <= value[2*lane+1];
    end
    if (!end_of_file && valid) begin
      input_cycles.push_back(cycle + 1);
    end
  endtask

  // Compare one output beat with the next expected line
  task automatic check_beat();
    int                  fields;
    logic                first;
    logic                last;
    logic [TAG_W-1:0]    tag;
    logic [MAX_LOG2-1:0] sat;
    logic [19:0]         value [2*LANES];
    int                  sent;
    bit                  bad;
    fields = $fscanf(expect_fd, "%h %h %h %h %h %h %h %h %h %h %h %h\n", first, last, tag, sat,
                     value[0], value[1], value[2], value[3], value[4], value[5], value[6], value[7]);
    bad = 1'b0;
    if (fields != 12) begin
      $display("FAIL cycle %0d: output beat with no expected line", cycle);
      failed++;
      return;
    end
    if (input_cycles.size() == 0) begin
      $display("FAIL cycle %0d: output beat with no input beat", cycle);
      bad = 1'b1;
    end else begin
      sent = input_cycles.pop_front();
      if (cycle - sent != dut.LATENCY) begin
        $display("FAIL cycle %0d: beat latency %0d, expected %0d", cycle, cycle - sent, dut.LATENCY);
        bad = 1'b1;
      end
    end
    if (out_first !== first || out_last !== last || out_tag !== tag) begin
      $display("FAIL cycle %0d: job %0h markers first %0b last %0b, expected job %0h %0b %0b", cycle,
               out_tag, out_first, out_last, tag, first, last);
      bad = 1'b1;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      if (out_data[lane].re !== value[2*lane] || out_data[lane].im !== value[2*lane+1]) begin
        if (beat_errors < 10) begin
          $display("FAIL cycle %0d: job %0h lane %0d got %h %h, expected %h %h", cycle, tag, lane,
                   out_data[lane].re, out_data[lane].im, value[2*lane], value[2*lane+1]);
        end
        bad = 1'b1;
      end
    end
    if (last && out_sat !== sat) begin
      $display("FAIL cycle %0d: job %0h saturation %b, expected %b", cycle, tag, out_sat, sat);
      bad = 1'b1;
    end
    $fwrite(dump_fd, "%h", out_tag);
    for (int lane = 0; lane < LANES; lane++) begin
      $fwrite(dump_fd, " %h %h", out_data[lane].re, out_data[lane].im);
    end
    $fwrite(dump_fd, "\n");
    beats_checked++;
    if (bad) begin
      beat_errors++;
      job_errors++;
    end
    if (last) begin
      if (job_errors == 0) begin
        passed++;
      end else begin
        failed++;
        $display("job %0d failed with %0d bad beats", tag, job_errors);
      end
      if (tag % 10 == 0) begin
        $display("fft tb: MAX_LOG2 %0d job %0d done at cycle %0d, %0d passed, %0d failed", MAX_LOG2,
                 tag, cycle, passed, failed);
      end
      job_errors = 0;
    end
  endtask

  // Output monitor
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      check_beat();
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  initial begin
    bit stim_done;
    int settle;
    done          = 1'b0;
    cycle         = 0;
    passed        = 0;
    failed        = 0;
    beat_errors   = 0;
    job_errors    = 0;
    beats_checked = 0;
    stim_fd   = $fopen($sformatf("%s/core%0d_stim.txt", build_dir, MAX_LOG2), "r");
    expect_fd = $fopen($sformatf("%s/core%0d_expect.txt", build_dir, MAX_LOG2), "r");
    dump_fd   = $fopen($sformatf("%s/core%0d_dump.txt", build_dir, MAX_LOG2), "w");
    if (stim_fd == 0 || expect_fd == 0 || dump_fd == 0) begin
      $display("FAIL: cannot open the MAX_LOG2 %0d vector files in %s", MAX_LOG2, build_dir);
      failed = 1;
      done   = 1'b1;
    end else begin
    $display("fft tb: MAX_LOG2 %0d, latency %0d cycles", MAX_LOG2, dut.LATENCY);
    in_valid        = 1'b0;
    fft_ecc_control = '0;
    rst_n           = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    // Flip one bit in the next word of every delay line, each is corrected on its way out
    fft_ecc_control.request  <= 1'b1;
    fft_ecc_control.flip_one <= 1'b1;
    fft_ecc_control.ram      <= ECC_RAM_W'(ECC_RAM_FFT_DELAY);
    @(posedge clk);
    fft_ecc_control <= '0;
    stim_done = 1'b0;
    while (!stim_done) begin
      drive_line(stim_done);
      @(posedge clk);
    end
    settle = 0;
    while (input_cycles.size() != 0 && settle < TIMEOUT) begin
      @(posedge clk);
      settle++;
    end
    repeat (4) @(posedge clk);
    if (input_cycles.size() != 0) begin
      $display("FAIL: %0d input beats never came out", input_cycles.size());
      failed++;
    end
    begin
      logic [7:0] probe;
      if ($fscanf(expect_fd, "%h", probe) == 1) begin
        $display("FAIL: expected beats left over, next %h", probe);
        failed++;
      end
    end

    // A delay line of eight entries or more is a RAM, stage k delays 2^k - 1 beats
    for (int stage = 0; stage < MAX_LOG2 - 2; stage++) begin
      int expected;
      expected = ((2 ** stage) - 1 >= 8) ? 1 : 0;
      if (ecc_count[stage] == expected) begin
        passed++;
      end else begin
        $display("FAIL: delay line of stage %0d reported %0d corrected reads, expected %0d", stage,
                 ecc_count[stage], expected);
        failed++;
      end
    end

    $fclose(dump_fd);
    $display("fft tb: MAX_LOG2 %0d, %0d beats checked, %0d passed, %0d failed", MAX_LOG2,
             beats_checked, passed, failed);
    done = 1'b1;
    end
  end

endmodule
