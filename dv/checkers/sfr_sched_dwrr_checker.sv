// Reserved round robin assertions

module sfr_sched_dwrr_checker
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS = NUM_HEADS_MAX,
  parameter int  DEFICIT_W = 24,
  parameter bit  RESERVED  = 1'b1,
  parameter bit  SHARED_CHARGE_DISPATCH = 1'b0,
  localparam int TURN_W    = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1,
  localparam int ROOM_W    = DEFICIT_W + 1,
  localparam int COUNT_W   = 32
) (
  input logic                                clk,
  input logic                                rst_n,
  input logic        [NUM_HEADS-1:0]         head_member,
  input logic        [NUM_HEADS-1:0]         head_enable,
  input logic        [NUM_HEADS-1:0]         job_ready,
  input logic                                engine_ready,
  input logic                                decide,
  input logic                                grant,
  input logic                                advance,
  input logic        [TURN_W-1:0]            turn_q,
  input logic        [TURN_W-1:0]            turn_next,
  input logic        [DEFICIT_W-1:0]         turn_cost,
  input logic                                turn_enable,
  input logic                                turn_ready,
  input logic                                turn_over,
  input logic                                turn_counted,
  input logic signed [ROOM_W-1:0]            timer_q,
  input logic signed [ROOM_W-1:0]            budget_q,
  input logic                                worked_q,
  input logic                                skip_q,
  input logic        [NUM_HEADS-1:0][DEFICIT_W-1:0] quantum_s3
);

  if (RESERVED) begin : g_reserved
    logic        [TURN_W-1:0]                   start_head;
    logic        [DEFICIT_W-1:0]                start_quantum;
    logic        [NUM_HEADS-1:0][DEFICIT_W-1:0] quantum_max_q;
    logic        [NUM_HEADS-1:0][COUNT_W-1:0]   wait_q;
    logic        [NUM_HEADS-1:0][COUNT_W-1:0]   wait_bound;
    logic                                       wait_step;
    logic        [NUM_HEADS-1:0]                eligible;
    logic        [NUM_HEADS-1:0]                eligible_q;
    logic        [NUM_HEADS-1:0]                first_q;
    logic        [NUM_HEADS-1:0]                load_ok;
    logic        [NUM_HEADS-1:0]                load_ok_q;
    logic        [NUM_HEADS-1:0]                granted_q;
    logic        [NUM_HEADS-1:0]                pending_turn;
    logic        [NUM_HEADS-1:0][COUNT_W-1:0]   clock_q;
    logic        [COUNT_W-1:0]                  uncounted_q;
    logic        [COUNT_W-1:0]                  uncounted_max_q;
    logic        [COUNT_W-1:0]                  uncounted_max;
    logic                                       first_count;

    assign start_head    = advance ? turn_next : turn_q;
    assign start_quantum = quantum_s3[start_head];
    assign wait_step     = !turn_enable || skip_q || turn_counted;
    assign first_count   = engine_ready && !worked_q;

    // Largest quantum of each head so far (one for a pass while the quanta are still zero after
    // reset), and the counted cycles since each member's last turn ended or since it joined
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quantum_max_q <= '0;
        wait_q        <= '0;
        clock_q       <= '0;
      end else begin
        for (int h = 0; h < NUM_HEADS; h++) begin
          if (quantum_s3[h] > quantum_max_q[h]) begin
            quantum_max_q[h] <= quantum_s3[h];
          end
          if ((turn_over && (turn_q == TURN_W'(h))) || !head_member[h]) begin
            wait_q[h]  <= '0;
            clock_q[h] <= '0;
          end else begin
            if (wait_step) begin
              wait_q[h] <= wait_q[h] + 1'b1;
            end
            clock_q[h] <= clock_q[h] + 1'b1;
          end
        end
      end
    end

    // Cycles of the running turn before its first counted cycle, and the most of any turn so far
    assign uncounted_max = (uncounted_q > uncounted_max_q) ? uncounted_q : uncounted_max_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        uncounted_q     <= '0;
        uncounted_max_q <= '0;
      end else begin
        uncounted_max_q <= uncounted_max;
        if (turn_over) begin
          uncounted_q <= '0;
        end else if (turn_enable && !skip_q && !turn_counted) begin
          uncounted_q <= uncounted_q + 1'b1;
        end
      end
    end

    // Per head in its own turn: loaded with two counted cycles or more, dispatched yet, and in
    // RUN with a job ready in every cycle so far
    always_comb begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        eligible[h] = head_member[h] && head_enable[h] && job_ready[h];
        load_ok[h]  = first_q[h] ? (!skip_q && (timer_q >= 2)) : load_ok_q[h];
        pending_turn[h] = head_member[h] && (turn_q == TURN_W'(h)) && !granted_q[h] && load_ok[h]
                       && eligible_q[h] && eligible[h];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        first_q    <= '0;
        load_ok_q  <= '0;
        granted_q  <= '0;
        eligible_q <= '0;
      end else begin
        for (int h = 0; h < NUM_HEADS; h++) begin
          first_q[h]   <= turn_over && (start_head == TURN_W'(h));
          load_ok_q[h] <= load_ok[h];
          if (turn_over && (start_head == TURN_W'(h))) begin
            granted_q[h]  <= 1'b0;
            eligible_q[h] <= 1'b1;
          end else begin
            granted_q[h]  <= granted_q[h] || (grant && (turn_q == TURN_W'(h)));
            eligible_q[h] <= eligible_q[h] && eligible[h];
          end
        end
      end
    end

    always_comb begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        wait_bound[h] = '0;
        for (int g = 0; g < NUM_HEADS; g++) begin
          if (g != h) begin
            wait_bound[h] = wait_bound[h] + ((quantum_max_q[g] == '0) ? COUNT_W'(1)
                                                                      : COUNT_W'(quantum_max_q[g]));
          end
        end
      end
    end

    // A turn starts with timer and budget equal, positive and at most the quantum, or is skipped.
    // The quanta are zero for the first cycles after reset, and a turn loaded then ends at once.
    a_turn_load: assert property (@(posedge clk) disable iff (!rst_n)
      turn_over |=> skip_q ? ((timer_q == 0) && (budget_q == 0))
                           : ((timer_q == budget_q) && (timer_q <= $signed({1'b0, $past(start_quantum)}))
                              && ((timer_q > 0) || ($past(start_quantum) == 0))));

    // The timer runs down in counted cycles and the turn ends when it reaches zero
    a_timer_step: assert property (@(posedge clk) disable iff (!rst_n)
      turn_enable && !skip_q && !turn_over |=> (timer_q == $past(timer_q) - ROOM_W'($past(turn_counted))));
    a_turn_end: assert property (@(posedge clk) disable iff (!rst_n)
      turn_enable && !skip_q && (timer_q > 0) |-> (turn_over == (turn_counted && (timer_q == 1))));

    // A skipped turn or a head outside the round is passed in one cycle
    a_pass: assert property (@(posedge clk) disable iff (!rst_n)
      !turn_enable |-> turn_over && advance);
    a_skip: assert property (@(posedge clk) disable iff (!rst_n)
      skip_q |-> turn_over && !grant);

    // Every cycle counts once the head has dispatched in its turn
    a_worked: assert property (@(posedge clk) disable iff (!rst_n)
      grant && !turn_over |=> worked_q);
    a_worked_counted: assert property (@(posedge clk) disable iff (!rst_n)
      worked_q |-> turn_counted);

    // Dispatch only with budget left, for a running member, into a ready engine
    a_grant_budget: assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> (budget_q > 0) && engine_ready && decide && turn_ready
                && head_enable[turn_q] && head_member[turn_q]);
    a_budget_falls: assert property (@(posedge clk) disable iff (!rst_n)
      !turn_over |=> (budget_q <= $past(budget_q)));

    // A dispatch is charged its estimate, and at least the two cycles of a dispatch, or both in a
    // shared round where the round robin charges the dispatch cycles
    logic signed [ROOM_W-1:0] charge;
    logic                     shared;

    assign shared = head_member != (NUM_HEADS'(1) << turn_q);

    always_comb begin
      if (SHARED_CHARGE_DISPATCH && shared) begin
        charge = ROOM_W'(turn_cost) + ROOM_W'(2);
      end else if (turn_cost < DEFICIT_W'(2)) begin
        charge = ROOM_W'(2);
      end else begin
        charge = ROOM_W'(turn_cost);
      end
    end

    a_charge: assert property (@(posedge clk) disable iff (!rst_n)
      grant |=> (budget_q == $past(budget_q - charge)));
    a_budget_below: assert property (@(posedge clk) disable iff (!rst_n)
      budget_q <= timer_q);

    // Progress: a member's next turn starts within the other heads' quanta in counted cycles, and
    // within one more of the longest waits for the engine at a turn start per other head in
    // wall-clock cycles
    for (genvar h = 0; h < NUM_HEADS; h++) begin : g_wait
      a_wait_bound: assert property (@(posedge clk) disable iff (!rst_n)
        head_member[h] && (turn_q != TURN_W'(h))
          |-> (wait_q[h] + COUNT_W'(wait_step) <= wait_bound[h]));
      a_wait_clock: assert property (@(posedge clk) disable iff (!rst_n)
        head_member[h] && (turn_q != TURN_W'(h)) && turn_over && (start_head == TURN_W'(h))
          |-> (clock_q[h] + 1 <= wait_bound[h] + COUNT_W'(NUM_HEADS - 1) * uncounted_max));

      // Progress: a member in RUN with a job ready, in a turn loaded with two cycles or more,
      // dispatches in the turn's first counted cycle
      a_first_dispatch: assert property (@(posedge clk) disable iff (!rst_n)
        pending_turn[h] && first_count |-> grant);
      a_dispatch_bound: assert property (@(posedge clk) disable iff (!rst_n)
        pending_turn[h] |-> (wait_q[h] + COUNT_W'(wait_step) <= wait_bound[h] + 1));
      a_dispatch_clock: assert property (@(posedge clk) disable iff (!rst_n)
        pending_turn[h] && grant
          |-> (clock_q[h] + 1 <= wait_bound[h] + COUNT_W'(NUM_HEADS) * uncounted_max + 1));
    end
  end

endmodule

bind sfr_sched_dwrr sfr_sched_dwrr_checker #(
  .NUM_HEADS (NUM_HEADS),
  .DEFICIT_W (DEFICIT_W),
  .RESERVED  (RESERVED),
  .SHARED_CHARGE_DISPATCH (SHARED_CHARGE_DISPATCH)
) u_sfr_sched_dwrr_checker (.*);
