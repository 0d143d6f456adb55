// Doppler write-back checker

module sfr_doppler_writer_checker
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
(
  input logic                                  clk,
  input logic                                  rst_n,
  input logic [CTX_W-1:0]                      ctx_q,
  input logic                                  req_fire,
  input logic [BEATS_W-1:0]                    remaining,
  input logic [4:0]                            burst_beats,
  input logic                                  abandon,
  input logic                                  writer_fence_push_valid,
  input logic                                  write_done_valid,
  input logic [CTX_NUM-1:0]                    write_idle,
  input logic [CTX_NUM-1:0]                    ctx_valid,
  input logic [CTX_NUM-1:0]                    ctx_write_done
);

  // Every live tile queues exactly one fence, with its last burst
  logic queued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= 1'b0;
    end else if (write_done_valid) begin
      queued_q <= 1'b0;
    end else if (writer_fence_push_valid) begin
      queued_q <= 1'b1;
    end
  end

  a_one_push : assert property (@(posedge clk) disable iff (!rst_n)
    writer_fence_push_valid |-> !queued_q && req_fire && remaining == BEATS_W'(burst_beats));

  a_pushed_before_done : assert property (@(posedge clk) disable iff (!rst_n)
    write_done_valid && !abandon |-> queued_q);

  // A tile whose bursts are all issued is left behind while its beats drain
  c_beats_after_done : cover property (@(posedge clk) disable iff (!rst_n)
    ctx_valid[ctx_q - 1'b1] && ctx_write_done[ctx_q - 1'b1] && !write_idle[ctx_q - 1'b1]);

endmodule

bind sfr_doppler_writer sfr_doppler_writer_checker u_sfr_doppler_writer_checker (
  .clk                     (clk),
  .rst_n                   (rst_n),
  .ctx_q                   (ctx_q),
  .req_fire                (req_fire),
  .remaining               (remaining),
  .burst_beats             (burst_beats),
  .abandon                 (abandon),
  .writer_fence_push_valid (writer_fence_push_valid),
  .write_done_valid        (write_done_valid),
  .write_idle              (write_idle),
  .ctx_valid               (ctx_valid),
  .ctx_write_done          (ctx_write_done)
);
