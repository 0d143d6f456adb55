// Range pipeline dispatch

module sfr_sched_range
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic     [NUM_HEADS-1:0]              head_enable,
  input  logic     [NUM_HEADS-1:0][7:0]         weight,
  input  logic     [NUM_HEADS-1:0]              tag_valid,
  input  sfr_tag_t [NUM_HEADS-1:0]              tag,
  input  logic     [NUM_HEADS-1:0][15:0]        cost,
  input  logic     [NUM_HEADS-1:0]              ingest_cc_ready,
  input  logic     [1:0]                        ingest_pipe_ready,
  input  logic     [NUM_HEADS-1:0]              ingest_input_done,
  input  logic     [NUM_HEADS-1:0]              cube_room,
  input  logic     [NUM_HEADS-1:0]              head_drained,
  output logic                                  range_valid_q,
  output sfr_range_dispatch_t                   range_dispatch_q,
  output logic     [15:0]                       range_cost_q,
  output logic     [NUM_HEADS-1:0]              head_sent
);

  localparam int INDEX_W = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1;

  logic [NUM_HEADS-1:0]                  lock_q;
  logic                                  pipe_ok;
  logic                                  pipe_sel;
  logic [NUM_HEADS-1:0]                  job_ready;
  logic                                  decide_grant;
  logic [INDEX_W-1:0]                    decide_head;
  logic                                  grant_valid_q;
  logic [HEAD_W-1:0]                     grant_head_q;

  // Pick any ready pipe. Both paths to the cube writer have one fixed latency, so a
  // head's jobs keep their order across pipes as long as its input lock holds.
  assign pipe_ok  = |ingest_pipe_ready;
  assign pipe_sel = !ingest_pipe_ready[0];

  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      job_ready[h] = head_enable[h] && tag_valid[h] && ingest_cc_ready[h] && !lock_q[h]
                  && cube_room[h] && pipe_ok;
    end
  end

  // The range round robin keeps no debt and queues no charge
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [NUM_HEADS-1:0][23:0] range_debt;
  logic [16:0]                       range_charge;
  /* verilator lint_on UNUSEDSIGNAL */

  sfr_sched_dwrr #(
    .NUM_HEADS (NUM_HEADS),
    .COST_W    (16),
    .DEFICIT_W (24),
    .BASE      (256),
    .RESERVED  (1'b0)
  ) u_dwrr (
    .clk           (clk),
    .rst_n         (rst_n),
    .head_member   (head_enable),
    .head_enable   (head_enable),
    .job_ready     (job_ready),
    .job_cost      (cost),
    .weight        (weight),
    .engine_ready  (1'b1),
    .count_ready   (1'b1),
    .settle_valid  (1'b0),
    .settle_head   ('0),
    .settle_delta  ('0),
    .debt_out      (range_debt),
    .decide_grant  (decide_grant),
    .decide_charge (range_charge),
    .decide_head   (decide_head),
    .grant_valid_q (grant_valid_q),
    .grant_head_q  (grant_head_q),
    .grant_cost_q  (range_cost_q)
  );

  // Dispatch register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_dispatch_q <= '0;
    end else if (decide_grant) begin
      range_dispatch_q.tag  <= tag[decide_head];
      range_dispatch_q.pipe <= pipe_sel;
    end
  end

  assign range_valid_q = grant_valid_q;

  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      head_sent[h] = grant_valid_q && (grant_head_q == HEAD_W'(h));
    end
  end

  // Input locks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (head_sent[h]) begin
          lock_q[h] <= 1'b1;
        end else if (ingest_input_done[h] || head_drained[h]) begin
          lock_q[h] <= 1'b0;
        end
      end
    end
  end

endmodule
