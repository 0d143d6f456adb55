// RAM wrapper testbench

module sfr_ram_tb_lane
  import sfr_pkg::*;
#(
  parameter int WIDTH = 32,
  parameter int DEPTH = 64,
  parameter int SEED  = 1
) (
  input  logic clk,
  input  logic rst_n,
  output logic done,
  output int   passed,
  output int   failed
);

  localparam int ADDR_W    = $clog2(DEPTH);
  localparam int NUM_CODES = (WIDTH + 63) / 64;
  localparam int CODE_K    = (WIDTH + NUM_CODES - 1) / NUM_CODES;
  localparam int MAX_W     = 1024;

  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0]  wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0]  rd_data;
  sfr_ecc_flip_t     ecc_inject;
  logic              ecc_corrected;
  logic              ecc_uncorrected;

  sfr_ram_1r1w #(
    .WIDTH        (WIDTH),
    .DEPTH        (DEPTH),
    .READ_LATENCY (2)
  ) dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (wr_en),
    .wr_addr         (wr_addr),
    .wr_data         (wr_data),
    .rd_en           (rd_en),
    .rd_addr         (rd_addr),
    .rd_data         (rd_data),
    .ecc_inject      (ecc_inject),
    .ecc_corrected   (ecc_corrected),
    .ecc_uncorrected (ecc_uncorrected)
  );

  // Reference code, written from the specification: positions 1..n, check bit
  // i at position 2^i, data from position 3 upwards skipping powers of two,
  // overall parity over every bit
  int check_r;
  int code_c;
  int stored_w;

  function automatic int hamming_r(input int k);
    int r = 1;
    while ((1 << r) < k + r + 1) r++;
    return r;
  endfunction

  function automatic int code_len(input int c);
    int remaining = WIDTH - c * CODE_K;
    return (remaining < CODE_K) ? remaining : CODE_K;
  endfunction

  // Build the stored word for a data word, by positions
  function automatic logic [MAX_W-1:0] reference_word(input logic [WIDTH-1:0] data);
    logic [MAX_W-1:0] word;
    word = '0;
    word[WIDTH-1:0] = data;
    for (int c = 0; c < NUM_CODES; c++) begin
      int syndrome = 0;
      int parity = 0;
      int position = 3;
      for (int j = 0; j < code_len(c); j++) begin
        while ((position & (position - 1)) == 0) position++;
        if (data[c * CODE_K + j]) begin
          syndrome ^= position;
          parity ^= 1;
        end
        position++;
      end
      for (int i = 0; i < check_r; i++) begin
        word[WIDTH + c * code_c + i] = syndrome[i];
        parity ^= syndrome[i];
      end
      word[WIDTH + c * code_c + check_r] = parity[0];
    end
    return word;
  endfunction

  // Return a random data word
  function automatic logic [WIDTH-1:0] random_word();
    logic [MAX_W-1:0] word;
    for (int w = 0; w < MAX_W; w += 32) word[w +: 32] = $urandom();
    return word[WIDTH-1:0];
  endfunction

  // Code word that holds a stored bit
  function automatic int code_of(input int bit_index);
    if (bit_index < WIDTH) return bit_index / CODE_K;
    return (bit_index - WIDTH) / code_c;
  endfunction

  logic [WIDTH-1:0] expect_data [DEPTH];
  logic [1:0]       expect_flags [DEPTH];

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("ram %0d: FAILED %s", WIDTH, what);
    end
  endtask

  // Injection modes: 0 none, 1 one bit, 2 two check bits, 3 the two highest data bits of the first code word
  function automatic sfr_ecc_flip_t flip_of(input int mode, input bit read_side);
    sfr_ecc_flip_t flip;
    flip           = '0;
    flip.data_pair = (mode == 3);
    if (read_side) begin
      flip.read_one = (mode == 1);
      flip.read_two = (mode >= 2);
    end else begin
      flip.write_one = (mode == 1);
      flip.write_two = (mode >= 2);
    end
    return flip;
  endfunction

  task automatic write_word(input int addr, input logic [WIDTH-1:0] data, input int mode);
    @(negedge clk);
    wr_en      = 1'b1;
    wr_addr    = ADDR_W'(addr);
    wr_data    = data;
    ecc_inject = flip_of(mode, 1'b0);
    @(negedge clk);
    wr_en      = 1'b0;
    ecc_inject = '0;
  endtask

  // Read every address back to back and check data and flags two cycles later. With read_flips,
  // each clean word takes a random read-side flip that must not stay in the array.
  task automatic read_all(input bit read_flips = 1'b0);
    logic [WIDTH-1:0] want_data [DEPTH];
    logic [1:0]       want_flags [DEPTH];
    int               mode;
    for (int a = 0; a < DEPTH; a++) begin
      want_data[a]  = expect_data[a];
      want_flags[a] = expect_flags[a];
    end
    for (int a = 0; a < DEPTH + 2; a++) begin
      @(negedge clk);
      rd_en      = (a < DEPTH);
      rd_addr    = ADDR_W'(a % DEPTH);
      ecc_inject = '0;
      if (read_flips && a < DEPTH && expect_flags[a] == 2'b00) begin
        mode       = $urandom_range(0, 3);
        ecc_inject = flip_of(mode, 1'b1);
        if (mode == 1) want_flags[a] = 2'b01;
        if (mode >= 2) want_flags[a] = 2'b10;
        if (mode == 3 && CODE_K > 1) want_data[a][CODE_K-1-:2] = ~want_data[a][CODE_K-1-:2];
      end
      if (a >= 2) begin
        check(rd_data === want_data[a-2], $sformatf("data at %0d: %h, expected %h", a - 2, rd_data,
                                                     want_data[a-2]));
        check({ecc_uncorrected, ecc_corrected} === want_flags[a-2],
              $sformatf("flags at %0d: %b%b, expected %b", a - 2, ecc_uncorrected, ecc_corrected,
                        want_flags[a-2]));
      end
    end
    @(negedge clk);
    rd_en      = 1'b0;
    ecc_inject = '0;

    // Idle cycles raise no flag even though the array register holds its word
    repeat (3) begin
      @(negedge clk);
      check(!ecc_corrected && !ecc_uncorrected, "flag without a read");
    end
  endtask

  // Flip stored bits through the back door
  task automatic flip(input int addr, input int bit_index);
    dut.u_array.mem[addr][bit_index] = !dut.u_array.mem[addr][bit_index];
  endtask

  initial begin
    logic [WIDTH-1:0] data;
    logic [MAX_W-1:0] reference;
    int               mode;
    int               first;
    int               second;
    int               seed_state;

    check_r  = hamming_r(CODE_K);
    code_c   = check_r + 1;
    stored_w = WIDTH + NUM_CODES * code_c;
    passed   = 0;
    failed   = 0;
    done     = 1'b0;
    wr_en    = 1'b0;
    rd_en    = 1'b0;
    wr_addr  = '0;
    rd_addr  = '0;
    wr_data  = '0;
    ecc_inject = '0;
    seed_state = $urandom(SEED * 7919 + WIDTH);
    check($bits(dut.u_array.mem[0]) == stored_w, $sformatf("stored width %0d, expected %0d",
                                                          $bits(dut.u_array.mem[0]), stored_w));
    wait (rst_n);
    repeat (2) @(negedge clk);

    // Random words with injected single and double errors
    $display("ram %0d: %0d code words of %0d bits, %0d check bits each", WIDTH, NUM_CODES, CODE_K, code_c);
    for (int pass_index = 0; pass_index < 4; pass_index++) begin
      for (int a = 0; a < DEPTH; a++) begin
        data = random_word();
        mode = $urandom_range(0, 5);
        if (pass_index == 0) mode = 0;
        mode = (mode < 3) ? 0 : mode - 2;
        write_word(a, data, mode);
        reference = reference_word(data);
        if (mode == 1) reference[0] = !reference[0];
        if (mode == 2 || (mode == 3 && CODE_K < 2)) begin
          reference[WIDTH]     = !reference[WIDTH];
          reference[WIDTH + 1] = !reference[WIDTH + 1];
        end else if (mode == 3) begin
          reference[CODE_K-1-:2] = ~reference[CODE_K-1-:2];
        end
        check(MAX_W'(dut.u_array.mem[a]) === reference,
              $sformatf("stored word at %0d: %h, expected %h", a, dut.u_array.mem[a], reference));
        expect_data[a]  = data;
        if (mode == 3 && CODE_K > 1) expect_data[a][CODE_K-1-:2] = ~data[CODE_K-1-:2];
        expect_flags[a] = (mode == 1) ? 2'b01 : (mode >= 2) ? 2'b10 : 2'b00;
      end
      read_all(pass_index >= 2);
    end

    // Read-side flips leave the array as written
    $display("ram %0d: read-side flips leave no trace in the array", WIDTH);
    read_all();

    // Every single stored bit, data and check, is corrected
    for (int b = 0; b < stored_w; b++) begin
      int a = b % DEPTH;
      data = random_word();
      write_word(a, data, 0);
      flip(a, b);
      expect_data[a]  = data;
      expect_flags[a] = 2'b01;
      if (a == DEPTH - 1 || b == stored_w - 1) begin
        read_all();
        for (int x = 0; x < DEPTH; x++) expect_flags[x] = 2'b00;
        for (int x = 0; x < DEPTH; x++) begin
          @(negedge clk);
          wr_en   = 1'b1;
          wr_addr = ADDR_W'(x);
          wr_data = expect_data[x];
        end
        @(negedge clk);
        wr_en = 1'b0;
      end
    end

    // Random pairs: in one code word uncorrectable, in two code words corrected
    for (int a = 0; a < DEPTH; a++) begin
      data = random_word();
      write_word(a, data, 0);
      first  = $urandom_range(0, stored_w - 1);
      second = $urandom_range(0, stored_w - 2);
      if (second >= first) second++;
      flip(a, first);
      flip(a, second);
      if (code_of(first) == code_of(second)) begin
        expect_data[a] = data;
        if (first < WIDTH) expect_data[a][first] = !expect_data[a][first];
        if (second < WIDTH) expect_data[a][second] = !expect_data[a][second];
        expect_flags[a] = 2'b10;
      end else begin
        expect_data[a]  = data;
        expect_flags[a] = 2'b01;
      end
    end
    read_all();

    $display("ram %0d: %0d passed, %0d failed", WIDTH, passed, failed);
    done = 1'b1;
  end

endmodule

module sfr_ram_tb;

  localparam int LANES = 7;

  logic clk;
  logic rst_n;
  logic [LANES-1:0] done;
  int   passed [LANES];
  int   failed [LANES];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
  end

  sfr_ram_tb_lane #(.WIDTH (8),   .DEPTH (16), .SEED (1)) u_w8   (.clk, .rst_n, .done (done[0]), .passed (passed[0]), .failed (failed[0]));
  sfr_ram_tb_lane #(.WIDTH (32),  .DEPTH (32), .SEED (2)) u_w32  (.clk, .rst_n, .done (done[1]), .passed (passed[1]), .failed (failed[1]));
  sfr_ram_tb_lane #(.WIDTH (64),  .DEPTH (32), .SEED (3)) u_w64  (.clk, .rst_n, .done (done[2]), .passed (passed[2]), .failed (failed[2]));
  sfr_ram_tb_lane #(.WIDTH (107), .DEPTH (32), .SEED (4)) u_w107 (.clk, .rst_n, .done (done[3]), .passed (passed[3]), .failed (failed[3]));
  sfr_ram_tb_lane #(.WIDTH (128), .DEPTH (64), .SEED (5)) u_w128 (.clk, .rst_n, .done (done[4]), .passed (passed[4]), .failed (failed[4]));
  sfr_ram_tb_lane #(.WIDTH (289), .DEPTH (32), .SEED (6)) u_w289 (.clk, .rst_n, .done (done[5]), .passed (passed[5]), .failed (failed[5]));
  sfr_ram_tap_tb_part u_tap (.clk, .rst_n, .done (done[6]), .passed (passed[6]), .failed (failed[6]));

  // Sum the lanes and stop
  initial begin
    int total_passed;
    int total_failed;
    fork
      wait (&done);
      begin
        repeat (2_000_000) @(posedge clk);
        $display("FAILED: cycle watchdog");
        $finish;
      end
    join_any
    total_passed = 0;
    total_failed = 0;
    for (int l = 0; l < LANES; l++) begin
      total_passed += passed[l];
      total_failed += failed[l];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    $finish;
  end

endmodule
