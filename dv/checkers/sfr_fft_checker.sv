// FFT core checker

module sfr_fft_checker
  import sfr_pkg::*;
#(
  parameter int MAX_LOG2 = 10,
  parameter int TAG_W    = 1,
  parameter int LATENCY  = 1
) (
  input logic                      clk,
  input logic                      rst_n,
  input logic                      in_valid,
  input logic                      in_first,
  input logic                      in_last,
  input logic [3:0]                in_log2,
  input logic                      out_valid,
  input logic                      out_first,
  input logic                      out_last,
  input logic [TAG_W-1:0]          in_tag,
  input logic [TAG_W-1:0]          out_tag,
  input logic [MAX_LOG2-1:0]       out_sat
);

  localparam int BEAT_W = MAX_LOG2 - 1;

  logic              in_job_q;
  logic [BEAT_W-1:0] beats_left_q;
  logic [3:0]        job_log2_q;

  // Track the input job to check its length
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_job_q     <= 1'b0;
      beats_left_q <= '0;
      job_log2_q   <= '0;
    end else if (in_valid) begin
      if (in_first) begin
        job_log2_q   <= in_log2;
        beats_left_q <= BEAT_W'((1 << (in_log2 - 4'd2)) - 1);
        in_job_q     <= !in_last;
      end else begin
        beats_left_q <= beats_left_q - 1'b1;
        in_job_q     <= !in_last;
      end
    end
  end

  // Input contract
  a_size_range : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_first |-> in_log2 >= 4'd2 && in_log2 <= 4'(MAX_LOG2));

  a_no_gap_in_job : assert property (@(posedge clk) disable iff (!rst_n)
    in_job_q |-> in_valid);

  a_first_only_between_jobs : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid |-> in_first == !in_job_q);

  a_last_on_count : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && !in_first |-> in_last == (beats_left_q == BEAT_W'(1)));

  a_single_beat_job : assert property (@(posedge clk) disable iff (!rst_n)
    in_valid && in_first |-> in_last == (in_log2 == 4'd2));

  // Input history, LATENCY cycles deep
  logic [LATENCY-1:0] valid_history_q;
  logic [LATENCY-1:0] first_history_q;
  logic [LATENCY-1:0] last_history_q;
  logic [TAG_W-1:0]   tag_history_q [LATENCY];
  logic [3:0]         log2_history_q [LATENCY];
  logic [$clog2(LATENCY+1)-1:0] slot_q;
  logic [3:0]         beat_log2;

  assign beat_log2 = in_first ? in_log2 : job_log2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_history_q <= '0;
      first_history_q <= '0;
      last_history_q  <= '0;
      slot_q          <= '0;
    end else begin
      valid_history_q <= {valid_history_q[LATENCY-2:0], in_valid};
      first_history_q <= {first_history_q[LATENCY-2:0], in_valid && in_first};
      last_history_q  <= {last_history_q[LATENCY-2:0], in_valid && in_last};
      slot_q          <= (32'(slot_q) == LATENCY - 1) ? '0 : slot_q + 1'b1;
    end
  end

  // Read the entry written LATENCY cycles ago before overwriting it
  always_ff @(posedge clk) begin
    tag_history_q[slot_q]  <= in_tag;
    log2_history_q[slot_q] <= beat_log2;
  end

  // Every beat and its markers come out exactly LATENCY cycles later
  a_valid_latency : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid == valid_history_q[LATENCY-1]);

  a_first_latency : assert property (@(posedge clk) disable iff (!rst_n)
    out_first == first_history_q[LATENCY-1]);

  a_last_latency : assert property (@(posedge clk) disable iff (!rst_n)
    out_last == last_history_q[LATENCY-1]);

  a_tag_latency : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid |-> out_tag == tag_history_q[slot_q]);

  a_sat_with_last : assert property (@(posedge clk) disable iff (!rst_n)
    !(out_valid && out_last) |-> out_sat == '0);

  a_sat_within_size : assert property (@(posedge clk) disable iff (!rst_n)
    out_valid && out_last |-> (out_sat >> log2_history_q[slot_q]) == '0);

  // Saturation in the last stage of a job
  logic last_stage_sat;
  assign last_stage_sat = out_valid && out_last
      && (((out_sat >> (log2_history_q[slot_q] - 4'd1)) & MAX_LOG2'(1)) != '0);

  c_last_stage_sat : cover property (@(posedge clk) disable iff (!rst_n)
    last_stage_sat);

endmodule

bind sfr_fft sfr_fft_checker #(
  .MAX_LOG2 (MAX_LOG2),
  .TAG_W    (TAG_W),
  .LATENCY  (LATENCY)
) u_sfr_fft_checker (
  .clk       (clk),
  .rst_n     (rst_n),
  .in_valid  (in_valid),
  .in_first  (in_first),
  .in_last   (in_last),
  .in_log2   (in_log2),
  .out_valid (out_valid),
  .out_first (out_first),
  .out_last  (out_last),
  .in_tag    (in_tag),
  .out_tag   (out_tag),
  .out_sat   (out_sat)
);
