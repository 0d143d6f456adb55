// ASAP7 flip-flop models for Verilator

// Under Verilator the platform's flip-flop primitives update their outputs
// before the nonblocking assignments of the same clock edge sample them, so a
// RAM model or an RTL unit that reads a netlist flop on that edge sees the new
// value. These models use nonblocking assignments and keep the platform's cell
// names and pins. The reset check in Icarus keeps the platform's models.
`timescale 1ns / 10ps

module DFFHQNx1_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input      D;
  input      CLK;

  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input      D;
  input      CLK;

  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input      D;
  input      CLK;

  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (Q, D, CLK);
  output reg Q;
  input      D;
  input      CLK;

  always @(posedge CLK) Q <= D;
endmodule

module DFFLQNx1_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input      D;
  input      CLK;

  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input      D;
  input      CLK;

  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (QN, D, CLK);
  output reg QN;
  input      D;
  input      CLK;

  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (Q, D, CLK);
  output reg Q;
  input      D;
  input      CLK;

  always @(negedge CLK) Q <= D;
endmodule

// SETN wins over RESETN, as in the platform's table. Synthesis ties one of
// the two high, so the release of one while the other is low is not modelled.
module DFFASRHQNx1_ASAP7_75t_R (QN, D, RESETN, SETN, CLK);
  output reg QN;
  input      D;
  input      RESETN;
  input      SETN;
  input      CLK;

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end
endmodule
