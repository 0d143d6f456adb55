// Turn trace of the reserved round robins

module sfr_sched_turn_trace_checker
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS = NUM_HEADS_MAX,
  parameter int  DEFICIT_W = 24,
  parameter bit  RESERVED  = 1'b1,
  localparam int TURN_W    = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1,
  localparam int ROOM_W    = DEFICIT_W + 1
) (
  input logic                     clk,
  input logic                     rst_n,
  input logic                     grant,
  input logic                     advance,
  input logic [TURN_W-1:0]        turn_q,
  input logic [TURN_W-1:0]        turn_next,
  input logic                     turn_enable,
  input logic                     turn_over,
  input logic                     turn_counted,
  input logic signed [ROOM_W-1:0] timer_q,
  input logic signed [ROOM_W-1:0] budget_q
);

  int                    trace;
  longint unsigned       cycle;
  longint unsigned       start_cycle;
  longint unsigned       first_counted;
  longint unsigned       first_grant;
  longint unsigned       counted;
  longint                load;
  bit                    fresh;
  bit                    no_budget;
  bit                    counted_found;
  bit                    grant_found;

  // Open the trace only when a file is named, one per round robin. The cycle count starts at
  // time zero like the testbench's, so the lines line up with its other traces.
  initial begin
    string path;
    cycle = 0;
    fresh = 1'b1;
    no_budget = 1'b0;
    counted_found = 1'b0;
    grant_found = 1'b0;
    counted = 0;
    trace = 0;
    if (RESERVED && $value$plusargs("turn_trace=%s", path)) begin
      trace = $fopen($sformatf("%s.%m", path), "w");
    end
  end

  // Log every dispatch with the timer and budget it found, and one line per turn: head, start
  // and end cycle, timer load, counted cycles, first counted cycle, first dispatch cycle,
  // whether it was a member's turn, whether its debt left it no budget, and the head of the
  // next turn
  always @(posedge clk) begin
    if (trace != 0 && rst_n) begin
      if (fresh) begin
        start_cycle   = cycle;
        load          = longint'(timer_q);
        no_budget     = (budget_q <= 0);
        counted       = 0;
        counted_found = 1'b0;
        grant_found   = 1'b0;
        fresh         = 1'b0;
      end
      if (turn_counted && !counted_found) begin
        first_counted = cycle;
        counted_found = 1'b1;
      end
      if (turn_counted) counted++;
      if (grant) begin
        $fdisplay(trace, "grant %0d %0d %0d %0d", turn_q, cycle, timer_q, budget_q);
        if (!grant_found) first_grant = cycle;
        grant_found = 1'b1;
      end
      if (turn_over) begin
        $fdisplay(trace, "turn %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", turn_q, start_cycle,
                  cycle, load, counted, counted_found ? longint'(first_counted) : -1,
                  grant_found ? longint'(first_grant) : -1, turn_enable, no_budget,
                  advance ? turn_next : turn_q);
        fresh = 1'b1;
      end
    end
    cycle <= cycle + 1;
  end

  final begin
    if (trace != 0) $fclose(trace);
  end

endmodule

bind sfr_sched_dwrr sfr_sched_turn_trace_checker #(
  .NUM_HEADS (NUM_HEADS),
  .DEFICIT_W (DEFICIT_W),
  .RESERVED  (RESERVED)
) u_sfr_sched_turn_trace_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .grant        (grant),
  .advance      (advance),
  .turn_q       (turn_q),
  .turn_next    (turn_next),
  .turn_enable  (turn_enable),
  .turn_over    (turn_over),
  .turn_counted (turn_counted),
  .timer_q      (timer_q),
  .budget_q     (budget_q)
);
