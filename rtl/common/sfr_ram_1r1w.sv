// Simple dual-port RAM wrapper with SECDED

module sfr_ram_1r1w
  import sfr_pkg::*;
#(
  parameter int  WIDTH        = 32,
  parameter int  DEPTH        = 256,
  parameter int  READ_LATENCY = 2,
  localparam int ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              rst_n,

  input  logic              wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic [WIDTH-1:0]  wr_data,

  input  logic              rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  output logic [WIDTH-1:0]  rd_data,

  input  sfr_ecc_flip_t     ecc_inject,
  output logic              ecc_corrected,
  output logic              ecc_uncorrected
);

  // Code geometry
  localparam int CODE_MAX = 64;
  localparam int NUM_CODES = (WIDTH + CODE_MAX - 1) / CODE_MAX;
  localparam int CODE_K = (WIDTH + NUM_CODES - 1) / NUM_CODES;

  // Return the number of Hamming check bits for a given number of data bits
  function automatic int check_bits(input int data_bits);
    int r;
    r = 1;
    while ((1 << r) < data_bits + r + 1) begin
      r++;
    end
    return r;
  endfunction

  localparam int CHECK_R = check_bits(CODE_K);
  localparam int CODE_C = CHECK_R + 1;
  localparam int POS_W = CHECK_R;
  localparam int STORED_W = WIDTH + NUM_CODES * CODE_C;
  localparam int PAD_W = NUM_CODES * CODE_K;

  typedef logic [CODE_K-1:0][POS_W-1:0] pos_table_t;
  typedef logic [CHECK_R-1:0][CODE_K-1:0] mask_table_t;

  // Return the code position of every data bit, skipping powers of two
  function automatic pos_table_t data_positions();
    pos_table_t table_out;
    int         position;
    position = 3;
    for (int j = 0; j < CODE_K; j++) begin
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      table_out[j] = POS_W'(position);
      position++;
    end
    return table_out;
  endfunction

  // Return the data bits covered by every check bit
  function automatic mask_table_t check_masks();
    mask_table_t table_out;
    pos_table_t  positions;
    positions = data_positions();
    for (int i = 0; i < CHECK_R; i++) begin
      for (int j = 0; j < CODE_K; j++) begin
        table_out[i][j] = positions[j][i];
      end
    end
    return table_out;
  endfunction

  localparam pos_table_t DATA_POS = data_positions();
  localparam mask_table_t CHECK_MASK = check_masks();

  // Return the Hamming check bits of one code word
  function automatic logic [CHECK_R-1:0] hamming(input logic [CODE_K-1:0] data);
    logic [CHECK_R-1:0] check;
    for (int i = 0; i < CHECK_R; i++) begin
      check[i] = ^(data & CHECK_MASK[i]);
    end
    return check;
  endfunction

  // Return the check bits with the overall parity on top
  function automatic logic [CODE_C-1:0] encode(input logic [CODE_K-1:0] data);
    logic [CHECK_R-1:0] check;
    check = hamming(data);
    return {(^data) ^ (^check), check};
  endfunction

  logic [PAD_W-1:0]          wr_padded;
  logic [STORED_W-1:0]       wr_word;
  logic [STORED_W-1:0]       wr_flip;

  logic [STORED_W-1:0]       rd_word_s0;
  logic [STORED_W-1:0]       rd_checked_s0;
  logic                      rd_valid_s0;
  logic                      rd_flip_one_s0;
  logic                      rd_flip_two_s0;
  logic                      rd_flip_pair_s0;
  logic [PAD_W-1:0]          rd_padded_s0;
  logic [PAD_W-1:0]          fix_s0;
  logic [NUM_CODES-1:0]      single_s0;
  logic [NUM_CODES-1:0]      double_s0;
  logic [WIDTH-1:0]          rd_data_q [READ_LATENCY-1];
  logic [READ_LATENCY-2:0]   corrected_q;
  logic [READ_LATENCY-2:0]   uncorrected_q;

  if (READ_LATENCY < 2) begin : g_latency_check
    $error("sfr_ram_1r1w needs READ_LATENCY of at least 2 for the decode stage");
  end

  // Encode the write word
  assign wr_padded = PAD_W'(wr_data);

  always_comb begin
    wr_word = '0;
    wr_word[WIDTH-1:0] = wr_data;
    for (int c = 0; c < NUM_CODES; c++) begin
      wr_word[WIDTH + c*CODE_C +: CODE_C] = encode(wr_padded[c*CODE_K +: CODE_K]);
    end
  end

  // Flip data bit 0 for a single error. A double error flips the first two
  // check bits, so the word is reported but its fields stay intact, or with
  // data_pair set the two highest data bits of the first code word, as a real
  // double error would. Those bits hold data, not strobes, in both write queues.
  function automatic logic [STORED_W-1:0] flip_mask(input logic one, input logic two,
                                                    input logic data_pair);
    logic [STORED_W-1:0] mask;
    mask = '0;
    if (two && data_pair && (CODE_K > 1)) begin
      mask[CODE_K-1] = 1'b1;
      mask[CODE_K-2] = 1'b1;
    end else if (two) begin
      mask[WIDTH]     = 1'b1;
      mask[WIDTH + 1] = 1'b1;
    end else if (one) begin
      mask[0] = 1'b1;
    end
    return mask;
  endfunction

  assign wr_flip = flip_mask(ecc_inject.write_one, ecc_inject.write_two, ecc_inject.data_pair);

  sfr_ram_array #(
    .WIDTH (STORED_W),
    .DEPTH (DEPTH)
  ) u_array (
    .clk     (clk),
    .wr_en   (wr_en),
    .wr_addr (wr_addr),
    .wr_data (wr_word ^ wr_flip),
    .rd_en   (rd_en),
    .rd_addr (rd_addr),
    .rd_data (rd_word_s0)
  );

  // Track requested reads and their flips alongside the array register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s0     <= 1'b0;
      rd_flip_one_s0  <= 1'b0;
      rd_flip_two_s0  <= 1'b0;
      rd_flip_pair_s0 <= 1'b0;
    end else begin
      rd_valid_s0     <= rd_en;
      rd_flip_one_s0  <= rd_en && ecc_inject.read_one;
      rd_flip_two_s0  <= rd_en && ecc_inject.read_two;
      rd_flip_pair_s0 <= ecc_inject.data_pair;
    end
  end

  // Flip the read word in front of the decoder
  assign rd_checked_s0 = rd_word_s0 ^ flip_mask(rd_flip_one_s0, rd_flip_two_s0, rd_flip_pair_s0);

  // Decode every code word
  assign rd_padded_s0 = PAD_W'(rd_checked_s0[WIDTH-1:0]);

  always_comb begin
    logic [CODE_K-1:0]  data;
    logic [CODE_C-1:0]  stored_check;
    logic [CHECK_R-1:0] syndrome;
    logic               parity_odd;
    logic               known;
    fix_s0    = '0;
    single_s0 = '0;
    double_s0 = '0;
    for (int c = 0; c < NUM_CODES; c++) begin
      data         = rd_padded_s0[c*CODE_K +: CODE_K];
      stored_check = rd_checked_s0[WIDTH + c*CODE_C +: CODE_C];
      syndrome     = stored_check[CHECK_R-1:0] ^ hamming(data);
      parity_odd   = (^stored_check) ^ (^data);

      // Syndrome 0 or a power of two is a check bit; otherwise a stored data bit
      known = ((syndrome & (syndrome - 1'b1)) == '0);
      for (int j = 0; j < CODE_K; j++) begin
        if (syndrome == DATA_POS[j] && (c * CODE_K + j) < WIDTH) begin
          known = 1'b1;
          fix_s0[c*CODE_K + j] = parity_odd;
        end
      end

      single_s0[c] = parity_odd && known;
      double_s0[c] = (parity_odd && !known) || (!parity_odd && (syndrome != '0));
    end
  end

  // Register the corrected word and its flags
  always_ff @(posedge clk) begin
    rd_data_q[0] <= rd_checked_s0[WIDTH-1:0] ^ fix_s0[WIDTH-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corrected_q[0]   <= 1'b0;
      uncorrected_q[0] <= 1'b0;
    end else begin
      corrected_q[0]   <= rd_valid_s0 && (|single_s0) && !(|double_s0);
      uncorrected_q[0] <= rd_valid_s0 && (|double_s0);
    end
  end

  // Output pipeline
  for (genvar stage = 1; stage < READ_LATENCY - 1; stage++) begin : g_out
    always_ff @(posedge clk) begin
      rd_data_q[stage] <= rd_data_q[stage-1];
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        corrected_q[stage]   <= 1'b0;
        uncorrected_q[stage] <= 1'b0;
      end else begin
        corrected_q[stage]   <= corrected_q[stage-1];
        uncorrected_q[stage] <= uncorrected_q[stage-1];
      end
    end
  end

  assign rd_data         = rd_data_q[READ_LATENCY-2];
  assign ecc_corrected   = corrected_q[READ_LATENCY-2];
  assign ecc_uncorrected = uncorrected_q[READ_LATENCY-2];

  // Pad bits of a short last code word are never stored
  if (PAD_W > WIDTH) begin : g_pad
    logic unused_pad;
    assign unused_pad = ^fix_s0[PAD_W-1:WIDTH];
  end

endmodule
