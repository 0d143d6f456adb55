// RAM macro simulation model

// Behaviour of the macro that syn/ram_map.v puts in place of a RAM array and
// its read register: one write port, one read port whose register loads on
// ce_in, both on the rising clock edge. A read of the address being written
// returns the old word, as the array in the RTL does. The array and the read
// register start at X and nothing resets them.
module sfr_gate_ram (clk, we_in, waddr_in, wd_in, ce_in, raddr_in, rd_out);
  parameter DEPTH = 64;
  parameter WIDTH = 32;
  parameter ABITS = 6;

  input              clk;
  input              we_in;
  input  [ABITS-1:0] waddr_in;
  input  [WIDTH-1:0] wd_in;
  input              ce_in;
  input  [ABITS-1:0] raddr_in;
  output [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem [0:DEPTH-1];
  reg [WIDTH-1:0] rd_q;
  integer         word;

  assign rd_out = rd_q;

  // Read register, taken before the write of the same edge
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      rd_q <= mem[raddr_in];
    end else if (ce_in !== 1'b0) begin
      rd_q <= {WIDTH{1'bx}};
    end
  end

  // Write port. An unknown enable or address spoils every word it may reach,
  // so an X on the controls is never hidden by the model.
  always @(posedge clk) begin
    if (we_in !== 1'b0) begin
      if (we_in === 1'b1 && ^waddr_in !== 1'bx) begin
        mem[waddr_in] <= wd_in;
      end else if (^waddr_in !== 1'bx) begin
        mem[waddr_in] <= {WIDTH{1'bx}};
      end else begin
        for (word = 0; word < DEPTH; word = word + 1) begin
          mem[word] <= {WIDTH{1'bx}};
        end
      end
    end
  end
endmodule
