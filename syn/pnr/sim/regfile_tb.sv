// Macro-mapped RAM array testbench

module regfile_tb #(
  parameter int WIDTH  = 64,
  parameter int DEPTH  = 128,
  parameter int CYCLES = 20000,
  parameter int SEED   = 1
);

  localparam int ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic              clk;
  logic              wr_en;
  logic [ADDR_W-1:0] wr_addr;
  logic [WIDTH-1:0]  wr_data;
  logic              rd_en;
  logic [ADDR_W-1:0] rd_addr;
  logic [WIDTH-1:0]  ref_rd_data;
  logic [WIDTH-1:0]  dut_rd_data;

  int compared;
  int mismatched;
  int collisions;
  int held;
  int seed;
  logic read_done;

  sfr_ram_array #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH)
  ) u_reference (
    .clk     (clk),
    .wr_en   (wr_en),
    .wr_addr (wr_addr),
    .wr_data (wr_data),
    .rd_en   (rd_en),
    .rd_addr (rd_addr),
    .rd_data (ref_rd_data)
  );

  sfr_ram_mapped u_mapped (
    .clk     (clk),
    .wr_en   (wr_en),
    .wr_addr (wr_addr),
    .wr_data (wr_data),
    .rd_en   (rd_en),
    .rd_addr (rd_addr),
    .rd_data (dut_rd_data)
  );

  // Return a random address below DEPTH
  function automatic logic [ADDR_W-1:0] random_address();
    return ADDR_W'($urandom(seed) % DEPTH);
  endfunction

  // Return a random data word
  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom(seed));
    end
    return word;
  endfunction

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    seed      = SEED;
    wr_en     = 1'b0;
    rd_en     = 1'b0;
    wr_addr   = '0;
    rd_addr   = '0;
    wr_data   = '0;
    read_done = 1'b0;
    $display("regfile_tb: %0d x %0d bits, %0d cycles", DEPTH, WIDTH, CYCLES);

    // Fill every word once
    for (int row = 0; row < DEPTH; row++) begin
      @(negedge clk);
      wr_en   = 1'b1;
      wr_addr = ADDR_W'(row);
      wr_data = random_word();
    end

    // Drive random traffic with frequent reads of the word being written
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      wr_en   = ($urandom(seed) % 4) != 0;
      wr_addr = random_address();
      wr_data = random_word();
      rd_en   = ($urandom(seed) % 4) != 0;
      rd_addr = (($urandom(seed) % 4) == 0) ? wr_addr : random_address();
      if (wr_en && rd_en && rd_addr == wr_addr) begin
        collisions++;
      end
      if (!rd_en && read_done) begin
        held++;
      end
    end
    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    repeat (2) @(negedge clk);

    if (compared == 0 || collisions == 0 || held == 0) begin
      $display("regfile_tb: FAIL, nothing to compare (%0d reads, %0d collisions, %0d holds)",
               compared, collisions, held);
    end else if (mismatched != 0) begin
      $display("regfile_tb: FAIL, %0d of %0d cycles differ", mismatched, compared);
    end else begin
      $display("regfile_tb: passed, %0d cycles equal, %0d reads of a word being written, %0d holds",
               compared, collisions, held);
    end
    $finish;
  end

  // Compare the read data of both arrays after every edge once a read has been made
  always @(posedge clk) begin
    if (rd_en) begin
      read_done <= 1'b1;
    end
  end

  always @(negedge clk) begin
    if (read_done) begin
      compared++;
      if (dut_rd_data !== ref_rd_data) begin
        mismatched++;
        if (mismatched <= 5) begin
          $display("regfile_tb: at %0t read data %h, expected %h", $time, dut_rd_data,
                   ref_rd_data);
        end
      end
    end
  end

endmodule
