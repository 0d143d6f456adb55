// Simple dual-port RAM wrapper

module sfr_ram_1r1w #(
  parameter int WIDTH        = 32,
  parameter int DEPTH        = 256,
  parameter int READ_LATENCY = 2,
  localparam int ADDR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              rst_n,

  input  logic              wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic [WIDTH-1:0]  wr_data,

  input  logic              rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  output logic [WIDTH-1:0]  rd_data,

  // Error correction hooks, wired through when SECDED is added
  input  logic [1:0]        ecc_inject,
  output logic              ecc_corrected,
  output logic              ecc_uncorrected
);

  logic [WIDTH-1:0] mem [DEPTH];
  logic [WIDTH-1:0] rd_data_q [READ_LATENCY];

  // Write port
  always_ff @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  // Read port, first stage is the array's own register
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_data_q[0] <= mem[rd_addr];
    end
  end

  // Output pipeline
  for (genvar stage = 1; stage < READ_LATENCY; stage++) begin : g_out
    always_ff @(posedge clk) begin
      rd_data_q[stage] <= rd_data_q[stage-1];
    end
  end

  assign rd_data         = rd_data_q[READ_LATENCY-1];
  assign ecc_corrected   = 1'b0;
  assign ecc_uncorrected = 1'b0;

  logic unused_ok;
  assign unused_ok = ^{rst_n, ecc_inject};

endmodule
