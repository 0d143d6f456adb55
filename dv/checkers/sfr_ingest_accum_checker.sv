// Ingest interference detection checker

module sfr_ingest_accum_checker
  import sfr_pkg::*;
  import sfr_ingest_pkg::*;
(
  input logic                   clk,
  input logic                   rst_n,
  input logic                   take_beat,
  input logic [7:0]             take_index,
  input logic                   push_valid,
  input logic                   hull_any,
  input logic [SAMPLE_IDX_W-1:0] hull_first,
  input logic [SAMPLE_IDX_W-1:0] hull_last,
  input logic [GUARD_W-1:0]     carry_out,
  input logic                   carry_write,
  input logic [GUARD_W-1:0]     guard
);

  logic [2:0] since_level_q;

  // Cycles since the level of the channel-chirp was read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_level_q <= '1;
    end else if (take_beat && (take_index == 8'd1)) begin
      since_level_q <= '0;
    end else if (since_level_q != '1) begin
      since_level_q <= since_level_q + 1'b1;
    end
  end

  // The threshold is ready when the held beats are compared
  a_threshold_ready : assert property (@(posedge clk) disable iff (!rst_n)
    take_beat && (take_index == 8'd5) |-> (since_level_q >= 3'd3));

  // A pushed span is ordered and its carry never exceeds the guard
  a_span_ordered : assert property (@(posedge clk) disable iff (!rst_n)
    push_valid && hull_any |-> (hull_first <= hull_last));

  a_carry_within_guard : assert property (@(posedge clk) disable iff (!rst_n)
    carry_write |-> (carry_out <= guard));

  // A zeroed span runs on into the next channel-chirp
  c_carry_into_next_chirp : cover property (@(posedge clk) disable iff (!rst_n)
    carry_write && (carry_out != '0));

endmodule

bind sfr_ingest_accum sfr_ingest_accum_checker u_sfr_ingest_accum_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .take_beat   (take_beat),
  .take_index  (take_index),
  .push_valid  (push_valid_q),
  .hull_any    (hull_any_q),
  .hull_first  (hull_first_q),
  .hull_last   (hull_last_q),
  .carry_out   (post2_carry_out_q),
  .carry_write (post2_carry_q),
  .guard       (frame_intf_q.guard)
);
