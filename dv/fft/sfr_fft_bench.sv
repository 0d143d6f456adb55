// FFT and range testbench top

module sfr_fft_bench;

  localparam int BENCHES = 4;

  logic  clk;
  string build_dir;
  bit    done [BENCHES];
  int    passed [BENCHES];
  int    failed [BENCHES];

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial begin
    if (!$value$plusargs("build=%s", build_dir)) begin
      build_dir = "build/fft";
    end
  end

  // Core at the range, Doppler and elevation sizes
  sfr_fft_tb #(
    .MAX_LOG2 (10)
  ) u_core_range (
    .clk       (clk),
    .build_dir (build_dir),
    .done      (done[0]),
    .passed    (passed[0]),
    .failed    (failed[0])
  );

  sfr_fft_tb #(
    .MAX_LOG2 (9)
  ) u_core_doppler (
    .clk       (clk),
    .build_dir (build_dir),
    .done      (done[1]),
    .passed    (passed[1]),
    .failed    (failed[1])
  );

  sfr_fft_tb #(
    .MAX_LOG2 (4)
  ) u_core_elevation (
    .clk       (clk),
    .build_dir (build_dir),
    .done      (done[2]),
    .passed    (passed[2]),
    .failed    (failed[2])
  );

  // Both range pipelines
  sfr_range_tb u_range (
    .clk       (clk),
    .build_dir (build_dir),
    .done      (done[3]),
    .passed    (passed[3]),
    .failed    (failed[3])
  );

  // Wait for every bench, then report the total
  initial begin
    int total_passed;
    int total_failed;
    wait (done[0] && done[1] && done[2] && done[3]);
    total_passed = 0;
    total_failed = 0;
    for (int bench = 0; bench < BENCHES; bench++) begin
      total_passed += passed[bench];
      total_failed += failed[bench];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    $finish;
  end

endmodule
