// Two-entry output register

module sfr_fabric_skid #(
  parameter type T = logic [7:0]
) (
  input  logic clk,
  input  logic rst_n,

  input  logic in_valid,
  output logic in_ready,
  input  T     in_data,

  output logic out_valid,
  input  logic out_ready,
  output T     out_data
);

  logic out_valid_q;
  logic skid_valid_q;
  T     out_data_q;
  T     skid_data_q;
  logic out_free;
  logic in_take;

  assign in_ready  = !skid_valid_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign out_free  = !out_valid_q || out_ready;
  assign in_take   = in_valid && !skid_valid_q;

  // Valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q <= skid_valid_q || in_valid;
      end
      if (skid_valid_q && out_free) begin
        skid_valid_q <= 1'b0;
      end else if (in_take && !out_free) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // Payload
  always_ff @(posedge clk) begin
    if (out_free) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (in_take && !out_free) begin
      skid_data_q <= in_data;
    end
  end

endmodule
