// RAM report tap and merge testbench

module sfr_ram_tap_tb_part
  import sfr_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  output logic done,
  output int   passed,
  output int   failed
);

  localparam int WIDTH  = 32;
  localparam int DEPTH  = 64;
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int STRIDE = 16;
  localparam int COPIES = 4;

  // Copies 0 and 1 by address, copy 2 shared, copy 3 owned by head 2
  localparam int RAM_BY_ADDRESS = ECC_RAM_DETECT_LINE;
  localparam int RAM_SHARED     = ECC_RAM_FFT_DELAY;
  localparam int RAM_OWNED      = ECC_RAM_DETECT_QUEUE;

  sfr_ecc_ctl_t                       control;
  logic         [COPIES-1:0]          wr_en;
  logic         [COPIES-1:0][ADDR_W-1:0] wr_addr;
  logic         [COPIES-1:0][WIDTH-1:0]  wr_data;
  logic         [COPIES-1:0]          rd_en;
  logic         [COPIES-1:0][ADDR_W-1:0] rd_addr;
  logic         [COPIES-1:0]          rd_written;
  logic         [COPIES-1:0][WIDTH-1:0]  rd_data;
  sfr_ecc_flip_t [COPIES-1:0]         inject;
  logic         [COPIES-1:0]          corrected;
  logic         [COPIES-1:0]          uncorrected;
  sfr_ecc_evt_t [COPIES-1:0]          tap_event;
  sfr_ecc_evt_t [2:0]                 port_event;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    localparam int RAM_INDEX = (copy < 2) ? RAM_BY_ADDRESS : (copy == 2) ? RAM_SHARED : RAM_OWNED;
    localparam int OWNER     = (copy == 3) ? 2 : -1;
    localparam int HEAD_STEP = (copy < 2) ? STRIDE : 0;

    sfr_ram_1r1w #(
      .WIDTH        (WIDTH),
      .DEPTH        (DEPTH),
      .READ_LATENCY (2)
    ) u_ram (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (wr_en[copy]),
      .wr_addr         (wr_addr[copy]),
      .wr_data         (wr_data[copy]),
      .rd_en           (rd_en[copy]),
      .rd_addr         (rd_addr[copy]),
      .rd_data         (rd_data[copy]),
      .ecc_inject      (inject[copy]),
      .ecc_corrected   (corrected[copy]),
      .ecc_uncorrected (uncorrected[copy])
    );

    sfr_ram_ecc_tap #(
      .DEPTH        (DEPTH),
      .READ_LATENCY (2),
      .RAM_INDEX    (RAM_INDEX),
      .OWNER_HEAD   (OWNER),
      .HEAD_STRIDE  (HEAD_STEP)
    ) u_tap (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_ecc_control    (control),
      .wr_en               (wr_en[copy]),
      .wr_addr             (wr_addr[copy]),
      .rd_en               (rd_en[copy]),
      .rd_addr             (rd_addr[copy]),
      .rd_written          (rd_written[copy]),
      .tap_ram_inject      (inject[copy]),
      .ram_tap_corrected   (corrected[copy]),
      .ram_tap_uncorrected (uncorrected[copy]),
      .tap_ctrl_event      (tap_event[copy])
    );
  end

  // One port per group, as a unit merges them
  sfr_ram_ecc_merge #(
    .NUM_INPUTS (2)
  ) u_merge_by_address (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (tap_event[1:0]),
    .merge_ctrl_event (port_event[0])
  );

  sfr_ram_ecc_merge #(
    .NUM_INPUTS (1)
  ) u_merge_shared (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (tap_event[2]),
    .merge_ctrl_event (port_event[1])
  );

  sfr_ram_ecc_merge #(
    .NUM_INPUTS (1)
  ) u_merge_owned (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (tap_event[3]),
    .merge_ctrl_event (port_event[2])
  );

  // A wide merge must keep the lowest reporting input across its tree
  localparam int WIDE = 20;

  sfr_ecc_evt_t [WIDE-1:0] wide_in;
  sfr_ecc_evt_t            wide_out;

  sfr_ram_ecc_merge #(
    .NUM_INPUTS (WIDE),
    .STAGES     (2)
  ) u_merge_wide (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (wide_in),
    .merge_ctrl_event (wide_out)
  );

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("tap: FAILED %s", what);
    end
  endtask

  // Events seen on each port since the last clear
  sfr_ecc_evt_t seen [3][$];

  always @(posedge clk) begin
    for (int p = 0; p < 3; p++) begin
      if ((port_event[p].corrected != '0) || (port_event[p].uncorrected != '0)) begin
        seen[p].push_back(port_event[p]);
      end
    end
  end

  task automatic clear_seen();
    for (int p = 0; p < 3; p++) begin
      seen[p].delete();
    end
  endtask

  task automatic request(input bit two, input int head, input int ram, input bit read_side = 1'b0);
    @(negedge clk);
    control           = '0;
    control.request   = 1'b1;
    control.flip_one  = !two;
    control.flip_two  = two;
    control.read_side = read_side;
    control.head      = HEAD_W'(head);
    control.ram       = ECC_RAM_W'(ram);
    @(negedge clk);
    control = '0;
  endtask

  task automatic disarm_all();
    @(negedge clk);
    control         = '0;
    control.request = 1'b1;
    @(negedge clk);
    control = '0;
  endtask

  // Write one word in each listed copy in the same cycle (address -1 skips a copy)
  task automatic write_words(input int addr [COPIES]);
    @(negedge clk);
    for (int c = 0; c < COPIES; c++) begin
      wr_en[c]   = (addr[c] >= 0);
      wr_addr[c] = ADDR_W'(addr[c]);
      wr_data[c] = WIDTH'($urandom);
    end
    @(negedge clk);
    wr_en = '0;
  endtask

  // Read one word in each listed copy in the same cycle, then let the reports drain
  task automatic read_words(input int addr [COPIES], input bit written);
    @(negedge clk);
    for (int c = 0; c < COPIES; c++) begin
      rd_en[c]      = (addr[c] >= 0);
      rd_addr[c]    = ADDR_W'(addr[c]);
      rd_written[c] = written;
    end
    @(negedge clk);
    rd_en      = '0;
    rd_written = '0;
    repeat (ECC_MERGE_STAGES + 4) @(negedge clk);
  endtask

  initial begin
    int none [COPIES];

    passed     = 0;
    failed     = 0;
    done       = 1'b0;
    control    = '0;
    wr_en      = '0;
    wr_addr    = '0;
    wr_data    = '0;
    rd_en      = '0;
    rd_addr    = '0;
    rd_written = '0;
    wide_in    = '0;
    none       = '{-1, -1, -1, -1};

    // Fill every word of every copy without an error
    wait (rst_n);
    for (int a = 0; a < DEPTH; a++) begin
      write_words('{a, a, a, a});
    end

    $display("tap: a clean read of every word reports nothing");
    clear_seen();
    for (int a = 0; a < DEPTH; a++) begin
      read_words('{a, a, a, a}, 1'b1);
    end
    check(seen[0].size() == 0 && seen[1].size() == 0 && seen[2].size() == 0, "report without an error");

    $display("tap: by address, one bit for head 2 skips head 0's words and fires once");
    request(1'b0, 2, RAM_BY_ADDRESS);
    write_words('{5, -1, -1, -1});
    write_words('{2 * STRIDE + 3, -1, -1, -1});
    write_words('{2 * STRIDE + 4, -1, -1, -1});
    clear_seen();
    read_words('{5, -1, -1, -1}, 1'b1);
    read_words('{2 * STRIDE + 4, -1, -1, -1}, 1'b1);
    check(seen[0].size() == 0, "report from a word written after the injection");
    read_words('{2 * STRIDE + 3, -1, -1, -1}, 1'b1);
    check(seen[0].size() == 1, $sformatf("%0d reports of one flipped bit", seen[0].size()));
    if (seen[0].size() == 1) begin
      check(seen[0][0].corrected == 1 && seen[0][0].uncorrected == 0, "count of one corrected read");
      check(seen[0][0].head == 2 && !seen[0][0].shared && !seen[0][0].first_uncorrected,
            $sformatf("head %0d of the word at %0d", seen[0][0].head, seen[0][0].addr));
      check(seen[0][0].addr == 2 * STRIDE + 3 && seen[0][0].ram == RAM_BY_ADDRESS, "address and RAM");
      check(seen[0][0].fatal_head == '0 && !seen[0][0].fatal_shared, "fatal bits on a corrected read");
    end

    $display("tap: a read marked as not written is not reported, the next one is");
    request(1'b1, 1, RAM_BY_ADDRESS);
    write_words('{-1, STRIDE + 7, -1, -1});
    clear_seen();
    read_words('{-1, STRIDE + 7, -1, -1}, 1'b0);
    check(seen[0].size() == 0, "report of a read marked unwritten");
    read_words('{-1, STRIDE + 7, -1, -1}, 1'b1);
    check(seen[0].size() == 1 && seen[0][0].uncorrected == 1 && seen[0][0].fatal_head == 4'b0010
          && seen[0][0].first_uncorrected && seen[0][0].addr == STRIDE + 7,
          "two bits in head 1's word of copy 1");

    $display("tap: two copies failing in one cycle are both counted and the lower copy captured");
    request(1'b1, 3, RAM_BY_ADDRESS);
    write_words('{3 * STRIDE + 9, 3 * STRIDE + 2, -1, -1});
    request(1'b0, 0, RAM_BY_ADDRESS);
    write_words('{6, 11, -1, -1});
    clear_seen();
    read_words('{3 * STRIDE + 9, 3 * STRIDE + 2, -1, -1}, 1'b1);
    check(seen[0].size() == 1, $sformatf("%0d merged reports", seen[0].size()));
    if (seen[0].size() == 1) begin
      check(seen[0][0].uncorrected == 2 && seen[0][0].corrected == 0, "both uncorrectable reads counted");
      check(seen[0][0].addr == 3 * STRIDE + 9 && seen[0][0].head == 3, "lower copy captured");
      check(seen[0][0].fatal_head == 4'b1000, "head 3 fatal");
    end
    clear_seen();
    read_words('{11, 6, -1, -1}, 1'b1);
    check(seen[0].size() == 0, "report from words without an injection");
    read_words('{6, 11, -1, -1}, 1'b1);
    check(seen[0].size() == 1 && seen[0][0].corrected == 2 && seen[0][0].addr == 6 && seen[0][0].head == 0,
          "two corrected reads, lower copy captured");

    $display("tap: shared state reports two bits as a shared fatal error");
    request(1'b1, 3, RAM_SHARED);
    write_words('{-1, -1, 40, -1});
    clear_seen();
    read_words('{-1, -1, 40, -1}, 1'b1);
    check(seen[1].size() == 1 && seen[1][0].fatal_shared && seen[1][0].shared && seen[1][0].fatal_head == '0
          && seen[1][0].ram == RAM_SHARED && seen[1][0].addr == 40, "shared uncorrectable report");
    check(seen[0].size() == 0 && seen[2].size() == 0, "a request for one group reaches another");

    $display("tap: a head RAM takes only its own head's request");
    request(1'b1, 1, RAM_OWNED);
    write_words('{-1, -1, -1, 12});
    request(1'b1, 2, RAM_OWNED);
    write_words('{-1, -1, -1, 13});
    clear_seen();
    read_words('{-1, -1, -1, 12}, 1'b1);
    check(seen[2].size() == 0, "head 1's request armed head 2's RAM");
    read_words('{-1, -1, -1, 13}, 1'b1);
    check(seen[2].size() == 1 && seen[2][0].fatal_head == 4'b0100 && seen[2][0].head == 2
          && seen[2][0].addr == 13, "head 2's RAM reports its own fatal error");

    $display("tap: requests for two groups both stay armed, a request with no flip bit disarms both");
    request(1'b0, 0, RAM_SHARED);
    request(1'b0, 2, RAM_OWNED);
    write_words('{-1, -1, 41, 14});
    clear_seen();
    read_words('{-1, -1, 41, 14}, 1'b1);
    check(seen[1].size() == 1 && seen[1][0].addr == 41, "the first request was dropped by the second");
    check(seen[2].size() == 1 && seen[2][0].addr == 14, "the second request did not fire");
    request(1'b0, 0, RAM_SHARED);
    request(1'b0, 2, RAM_OWNED);
    disarm_all();
    write_words('{-1, -1, 43, 15});
    clear_seen();
    read_words('{-1, -1, 43, 15}, 1'b1);
    check(seen[1].size() == 0 && seen[2].size() == 0, "a copy fired after the disarm");

    $display("tap: a read-side flip hits the next reported read of the armed head's word only");
    request(1'b0, 2, RAM_BY_ADDRESS, 1'b1);
    write_words('{2 * STRIDE + 5, -1, -1, -1});
    clear_seen();
    read_words('{2 * STRIDE + 5, -1, -1, -1}, 1'b0);
    read_words('{5, -1, -1, -1}, 1'b1);
    check(seen[0].size() == 0, "report before the armed head's reported read");
    read_words('{2 * STRIDE + 5, -1, -1, -1}, 1'b1);
    check(seen[0].size() == 1 && seen[0][0].corrected == 1 && seen[0][0].head == 2
          && seen[0][0].addr == 2 * STRIDE + 5, "one corrected read of head 2's word");
    clear_seen();
    read_words('{2 * STRIDE + 5, -1, -1, -1}, 1'b1);
    check(seen[0].size() == 0, "a read-side flip stayed in the array or fired twice");

    $display("tap: a two-bit read-side flip in shared state, once");
    request(1'b1, 0, RAM_SHARED, 1'b1);
    write_words('{-1, -1, 42, -1});
    clear_seen();
    read_words('{-1, -1, 42, -1}, 1'b1);
    check(seen[1].size() == 1 && seen[1][0].uncorrected == 1 && seen[1][0].fatal_shared
          && seen[1][0].addr == 42, "shared uncorrectable read-side report");
    clear_seen();
    read_words('{-1, -1, 42, -1}, 1'b1);
    check(seen[1].size() == 0, "the second read of the word reported");

    $display("tap: a two-level merge keeps the lowest input and adds every count");
    @(negedge clk);
    for (int i = 0; i < WIDE; i++) begin
      wide_in[i]      = '0;
      wide_in[i].addr = ECC_ADDR_W'(100 + i);
    end
    wide_in[19].corrected   = 8'd1;
    wide_in[13].uncorrected = 8'd3;
    wide_in[13].fatal_head  = 4'b0001;
    wide_in[9].corrected    = 8'd2;
    wide_in[9].head         = 2'd1;
    @(negedge clk);
    wide_in = '0;
    @(negedge clk);
    check(wide_out.corrected == 3 && wide_out.uncorrected == 3 && wide_out.addr == 109
          && wide_out.head == 1 && wide_out.fatal_head == 4'b0001,
          $sformatf("wide merge: %0d corrected, %0d uncorrected, address %0d", wide_out.corrected,
                    wide_out.uncorrected, wide_out.addr));
    @(negedge clk);
    check(wide_out.corrected == 0 && wide_out.uncorrected == 0, "wide merge holds its report");

    $display("tap: %0d passed, %0d failed", passed, failed);
    done = 1'b1;
  end

endmodule
