// Range pipeline checker

module sfr_range_pipe_checker
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS      = NUM_HEADS_MAX,
  parameter int RANGE_FFT_SIZE = RANGE_FFT_MAX,
  parameter int JOB_COUNT_W    = 9
) (
  input logic                                                 clk,
  input logic                                                 rst_n,
  input logic                                                 ingest_pipe_valid,
  // The checker reads only the header fields of the beats
  /* verilator lint_off UNUSEDSIGNAL */
  input sfr_range_in_t                                        ingest_pipe_beat,
  input logic                                                 pipe_cube_valid,
  input sfr_range_out_t                                       pipe_cube_beat,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic                                                 pipe_sched_done_valid,
  input logic [HEAD_W-1:0]                                    pipe_sched_done_head,
  input logic                                                 pipe_sat_valid,
  input sfr_sat_evt_t                                         pipe_sat,
  input logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]                  pipe_sched_busy,
  input logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][JOB_COUNT_W-1:0] jobs_q
);

  localparam int SAT_W = 11;

  logic [SAT_W-1:0] size_mask;

  assign size_mask = SAT_W'((1 << pipe_cube_beat.hdr.range_log2) - 1) | SAT_W'(1 << 10);

  // Input jobs fit the pipe
  a_input_size : assert property (@(posedge clk) disable iff (!rst_n)
    ingest_pipe_valid && ingest_pipe_beat.first
    |-> ingest_pipe_beat.hdr.range_log2 >= 4'd2 && 32'(ingest_pipe_beat.hdr.range_log2) <= $clog2(RANGE_FFT_SIZE));

  // Beat numbering of the output
  a_first_is_beat_zero : assert property (@(posedge clk) disable iff (!rst_n)
    pipe_cube_valid |-> pipe_cube_beat.first == (pipe_cube_beat.beat == '0));

  a_last_is_final_beat : assert property (@(posedge clk) disable iff (!rst_n)
    pipe_cube_valid |-> pipe_cube_beat.last
                        == (32'(pipe_cube_beat.beat) == (1 << (pipe_cube_beat.hdr.range_log2 - 4'd2)) - 1));

  a_beat_steps : assert property (@(posedge clk) disable iff (!rst_n)
    pipe_cube_valid && !pipe_cube_beat.last |-> ##1 pipe_cube_valid
                                               && pipe_cube_beat.beat == $past(pipe_cube_beat.beat) + 1'b1);

  // Job events come with the last beat
  a_done_with_last : assert property (@(posedge clk) disable iff (!rst_n)
    pipe_sched_done_valid == (pipe_cube_valid && pipe_cube_beat.last));

  a_done_head : assert property (@(posedge clk) disable iff (!rst_n)
    pipe_sched_done_valid |-> pipe_sched_done_head == pipe_cube_beat.hdr.tag.head);

  a_sat_with_done : assert property (@(posedge clk) disable iff (!rst_n)
    pipe_sat_valid |-> pipe_sched_done_valid && pipe_sat.stages != '0
                       && pipe_sat.tag == pipe_cube_beat.hdr.tag);

  a_sat_within_size : assert property (@(posedge clk) disable iff (!rst_n)
    pipe_sat_valid |-> (pipe_sat.stages & ~size_mask) == '0);

  // Job counts never wrap and busy follows them
  for (genvar head = 0; head < NUM_HEADS; head++) begin : g_head
    for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
      a_count_no_wrap : assert property (@(posedge clk) disable iff (!rst_n)
        !(jobs_q[head][slot] == '0 && $past(jobs_q[head][slot]) == '1));

      a_count_no_underflow : assert property (@(posedge clk) disable iff (!rst_n)
        !(jobs_q[head][slot] == '1 && $past(jobs_q[head][slot]) == '0));

      a_busy_follows_count : assert property (@(posedge clk) disable iff (!rst_n)
        pipe_sched_busy[head][slot] == (jobs_q[head][slot] != '0));

      a_busy_while_leaving : assert property (@(posedge clk) disable iff (!rst_n)
        pipe_cube_valid && pipe_cube_beat.hdr.tag.head == HEAD_W'(head)
        && pipe_cube_beat.hdr.tag.slot == 1'(slot) |-> pipe_sched_busy[head][slot]);
    end
  end

endmodule

bind sfr_range_pipe sfr_range_pipe_checker #(
  .NUM_HEADS      (NUM_HEADS),
  .RANGE_FFT_SIZE (RANGE_FFT_SIZE),
  .JOB_COUNT_W    (JOB_COUNT_W)
) u_sfr_range_pipe_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .ingest_pipe_valid     (ingest_pipe_valid),
  .ingest_pipe_beat      (ingest_pipe_beat),
  .pipe_cube_valid       (pipe_cube_valid),
  .pipe_cube_beat        (pipe_cube_beat),
  .pipe_sched_done_valid (pipe_sched_done_valid),
  .pipe_sched_done_head  (pipe_sched_done_head),
  .pipe_sat_valid        (pipe_sat_valid),
  .pipe_sat              (pipe_sat),
  .pipe_sched_busy       (pipe_sched_busy),
  .jobs_q                (jobs_q)
);
