// Reserved round robin assertions

module sfr_sched_dwrr_checker
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS = NUM_HEADS_MAX,
  parameter int  COST_W    = 16,
  parameter int  DEFICIT_W = 24,
  parameter bit  RESERVED  = 1'b1,
  parameter bit  SHARED_CHARGE_DISPATCH = 1'b0,
  parameter int  CHARGE_MIN = 2,
  parameter int  GRACE     = 1024,
  parameter bit  COUNT_FROM_READY = 1'b1,
  localparam int TURN_W    = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1,
  localparam int ROOM_W    = DEFICIT_W + 1,
  localparam int DEBT_W    = 24,
  localparam int GRACE_W   = $clog2(GRACE + 1),
  localparam int COUNT_W   = 32
) (
  input logic                                clk,
  input logic                                rst_n,
  input logic        [NUM_HEADS-1:0]         head_member,
  input logic        [NUM_HEADS-1:0]         head_enable,
  input logic        [NUM_HEADS-1:0]         job_ready,
  input logic                                engine_ready,
  input logic                                count_ready,
  input logic                                settle_valid,
  input logic        [HEAD_W-1:0]            settle_head,
  input logic signed [DEBT_W-1:0]            settle_delta,
  input logic                                decide,
  input logic                                grant,
  input logic        [COST_W:0]              decide_charge,
  input logic                                advance,
  input logic        [TURN_W-1:0]            turn_q,
  input logic        [TURN_W-1:0]            turn_next,
  input logic        [DEFICIT_W-1:0]         turn_cost,
  input logic                                turn_enable,
  input logic                                turn_ready,
  input logic                                turn_over,
  input logic                                turn_counted,
  input logic                                start_other,
  input logic signed [ROOM_W-1:0]            timer_q,
  input logic signed [ROOM_W-1:0]            budget_q,
  input logic                                worked_q,
  input logic                                dispatched_q,
  input logic                                shared_q,
  input logic        [GRACE_W-1:0]           grace_q,
  input logic signed [NUM_HEADS-1:0][DEBT_W-1:0] debt_q,
  input logic        [NUM_HEADS-1:0][DEFICIT_W-1:0] quantum_s3
);

  if (RESERVED) begin : g_reserved
    localparam longint DEBT_MAX = (longint'(1) << (DEBT_W - 1)) - 1;

    logic        [TURN_W-1:0]                   start_head;
    logic        [NUM_HEADS-1:0][DEFICIT_W-1:0] quantum_max_q;
    logic        [NUM_HEADS-1:0][COUNT_W-1:0]   wait_q;
    logic        [NUM_HEADS-1:0][COUNT_W-1:0]   wait_bound;
    logic        [NUM_HEADS-1:0][NUM_HEADS-1:0] seen_q;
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
    logic        [COUNT_W-1:0]                  turn_count_q;
    logic        [DEFICIT_W-1:0]                loaded_q;
    logic                                       shared_start_q;
    logic                                       ready_seen_q;
    logic                                       first_ready;
    logic                                       count_start;

    logic        [DEFICIT_W-1:0]                start_quantum;

    assign start_head    = advance ? turn_next : turn_q;
    assign start_quantum = quantum_s3[start_head];
    assign wait_step   = !turn_enable || turn_counted;
    assign first_ready = engine_ready && !ready_seen_q;
    assign count_start = COUNT_FROM_READY ? engine_ready : count_ready;

    // Whether the engine was ready in an earlier cycle of the running turn
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ready_seen_q <= 1'b0;
      end else begin
        ready_seen_q <= !turn_over && (ready_seen_q || engine_ready);
      end
    end

    function automatic longint saturate(longint total);
      if (total > DEBT_MAX) return DEBT_MAX;
      if (total < -DEBT_MAX) return -DEBT_MAX;
      return total;
    endfunction

    function automatic longint report_of(int h);
      return (settle_valid && (settle_head == HEAD_W'(h))) ? longint'(settle_delta) : 0;
    endfunction

    // Largest quantum of each head so far (one for a pass while the quanta are still zero after
    // reset), the counted and wall-clock cycles since each member's last turn ended or since it
    // joined, and which heads were members meanwhile
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        quantum_max_q <= '0;
        wait_q        <= '0;
        clock_q       <= '0;
        seen_q        <= '0;
      end else begin
        for (int h = 0; h < NUM_HEADS; h++) begin
          if (quantum_s3[h] > quantum_max_q[h]) begin
            quantum_max_q[h] <= quantum_s3[h];
          end
          if ((turn_over && (turn_q == TURN_W'(h))) || !head_member[h]) begin
            wait_q[h]  <= '0;
            clock_q[h] <= '0;
            seen_q[h]  <= '0;
          end else begin
            if (wait_step) begin
              wait_q[h] <= wait_q[h] + 1'b1;
            end
            clock_q[h] <= clock_q[h] + 1'b1;
            seen_q[h]  <= seen_q[h] | head_member;
          end
        end
      end
    end

    // Cycles of the running turn that it does not count, and the most of any turn so far
    assign uncounted_max = (uncounted_q > uncounted_max_q) ? uncounted_q : uncounted_max_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        uncounted_q     <= '0;
        uncounted_max_q <= '0;
      end else begin
        uncounted_max_q <= uncounted_max;
        if (turn_over) begin
          uncounted_q <= '0;
        end else if (turn_enable && !turn_counted) begin
          uncounted_q <= uncounted_q + 1'b1;
        end
      end
    end

    // Load, counted cycles and membership of the running turn, as the turn start saw them
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        turn_count_q   <= '0;
        loaded_q       <= '0;
        shared_start_q <= 1'b0;
      end else if (turn_over) begin
        turn_count_q   <= '0;
        loaded_q       <= quantum_s3[start_head];
        shared_start_q <= (head_member & ~(NUM_HEADS'(1) << start_head)) != '0;
      end else if (turn_counted) begin
        turn_count_q <= turn_count_q + 1'b1;
      end
    end

    // Per head in its own turn: loaded with budget and two cycles or more, dispatched yet, and in
    // RUN with a job ready in every cycle so far
    always_comb begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        eligible[h] = head_member[h] && head_enable[h] && job_ready[h];
        load_ok[h]  = first_q[h] ? ((budget_q > 0) && (timer_q >= 2)) : load_ok_q[h];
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

    // Other members' largest quanta, and one cycle for each head that was not a member while
    // the head waited
    always_comb begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        wait_bound[h] = '0;
        for (int g = 0; g < NUM_HEADS; g++) begin
          if (g != h) begin
            if ((seen_q[h][g] || head_member[g]) && (quantum_max_q[g] != '0)) begin
              wait_bound[h] = wait_bound[h] + COUNT_W'(quantum_max_q[g]);
            end else begin
              wait_bound[h] = wait_bound[h] + COUNT_W'(1);
            end
          end
        end
      end
    end

    // Start values that the rule gives: the timer takes the quantum whatever the debt, and the
    // budget takes the quantum less the debt, or nothing once the debt reaches the quantum
    logic signed [ROOM_W-1:0]            expect_budget;
    logic signed [NUM_HEADS-1:0][DEBT_W-1:0] expect_debt;

    always_comb begin
      longint quantum;
      longint debt;
      longint overdraw;
      quantum  = longint'(quantum_s3[start_head]);
      overdraw = (budget_q < 0) ? -longint'(budget_q) : 0;
      debt     = longint'($signed(debt_q[start_head])) + (start_other ? 0 : overdraw);
      if (!head_enable[start_head]) begin
        expect_budget = ROOM_W'(quantum);
      end else if (debt >= quantum) begin
        expect_budget = '0;
      end else begin
        expect_budget = ROOM_W'(quantum - ((debt > 0) ? debt : 0));
      end
      for (int h = 0; h < NUM_HEADS; h++) begin
        longint total;
        if (TURN_W'(h) == start_head) begin
          total = ((debt >= quantum) ? (debt - quantum) : 0) + report_of(h);
        end else if (TURN_W'(h) == turn_q) begin
          // A turn that was not shared drops its overdraw and the debt once another head joins
          total = shared_q ? (longint'($signed(debt_q[h])) + overdraw + report_of(h)) : report_of(h);
        end else begin
          total = longint'($signed(debt_q[h])) + report_of(h);
        end
        expect_debt[h] = head_enable[h] ? DEBT_W'(saturate(total)) : '0;
      end
    end

    a_turn_load: assert property (@(posedge clk) disable iff (!rst_n)
      turn_over |=> (timer_q == $signed({1'b0, $past(start_quantum)}))
                    && (budget_q == $past(expect_budget)));
    a_debt_start: assert property (@(posedge clk) disable iff (!rst_n)
      turn_over |=> (debt_q == $past(expect_debt)));

    // Between turn starts every debt takes its reports, saturated, and is zero out of RUN
    for (genvar h = 0; h < NUM_HEADS; h++) begin : g_debt
      a_debt_report: assert property (@(posedge clk) disable iff (!rst_n)
        !turn_over |=> (debt_q[h] == ($past(head_enable[h])
                                      ? DEBT_W'(saturate($past(longint'($signed(debt_q[h])) + report_of(h))))
                                      : '0)));
    end

    // The timer runs down in counted cycles, the turn ends when it reaches zero, and a member's
    // turn lasts exactly its quantum in counted cycles
    a_timer_step: assert property (@(posedge clk) disable iff (!rst_n)
      turn_enable && !turn_over |=> (timer_q == $past(timer_q) - ROOM_W'($past(turn_counted))));
    a_turn_end: assert property (@(posedge clk) disable iff (!rst_n)
      turn_enable && (timer_q > 0) |-> (turn_over == (turn_counted && (timer_q == 1))));
    a_turn_count: assert property (@(posedge clk) disable iff (!rst_n)
      turn_enable |-> (turn_count_q + COUNT_W'(timer_q) == COUNT_W'(loaded_q)));
    a_turn_full: assert property (@(posedge clk) disable iff (!rst_n)
      turn_enable && turn_over
        |-> (turn_count_q + COUNT_W'(turn_counted && (timer_q > 0)) == COUNT_W'(loaded_q)));

    // A head outside the round is passed in one cycle
    a_pass: assert property (@(posedge clk) disable iff (!rst_n)
      !turn_enable |-> turn_over && advance);

    // Counted cycles: every cycle from the turn's first cycle with the engine ready, or with
    // count_ready for the angle engine
    a_worked: assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> (worked_q == (!$past(turn_over) && $past(turn_counted))));
    a_counted: assert property (@(posedge clk) disable iff (!rst_n)
      turn_counted == (count_start || worked_q));

    // The grace runs down from the turn start in counted cycles
    a_grace: assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> (grace_q == ($past(turn_over) ? GRACE_W'(GRACE)
                            : ($past(turn_counted) && ($past(grace_q) != '0)) ? $past(grace_q) - 1'b1
                            : $past(grace_q))));

    // Dispatch only with two cycles left, for a running member, into a ready engine, and with
    // budget left in a shared turn
    a_grant_budget: assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> (!shared_start_q || (budget_q > 0)) && (timer_q >= 2) && engine_ready && decide
                && turn_ready && head_enable[turn_q] && head_member[turn_q]);
    a_grant_inside: assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> !turn_over);
    a_budget_falls: assert property (@(posedge clk) disable iff (!rst_n)
      !turn_over |=> (budget_q <= $past(budget_q)));

    // A first dispatch after the turn's grace fits in the cycles left
    a_fit: assert property (@(posedge clk) disable iff (!rst_n)
      grant && shared_start_q && !dispatched_q && (grace_q == '0)
        |-> (ROOM_W'(turn_cost) + ROOM_W'(2) <= timer_q) && (ROOM_W'(CHARGE_MIN) <= timer_q));

    // A dispatch is charged its estimate, and at least the two cycles of a dispatch, or both in a
    // turn that was shared at its start where the round robin charges the dispatch cycles
    logic signed [ROOM_W-1:0] charge;

    always_comb begin
      if (SHARED_CHARGE_DISPATCH && shared_start_q) begin
        charge = ROOM_W'(turn_cost) + ROOM_W'(2);
      end else if (turn_cost < DEFICIT_W'(CHARGE_MIN)) begin
        charge = ROOM_W'(CHARGE_MIN);
      end else begin
        charge = ROOM_W'(turn_cost);
      end
    end

    a_shared_start: assert property (@(posedge clk) disable iff (!rst_n)
      shared_q == shared_start_q);
    a_charge: assert property (@(posedge clk) disable iff (!rst_n)
      grant && shared_start_q |=> (budget_q == $past(budget_q - charge)));

    // A turn that is not shared takes no charge from its budget
    logic signed [ROOM_W-1:0] budget_idle;

    assign budget_idle = (turn_counted && (budget_q >= timer_q)) ? (timer_q - 1'b1) : budget_q;

    a_lone_budget: assert property (@(posedge clk) disable iff (!rst_n)
      grant && !shared_start_q |=> (budget_q == $past(budget_idle)));
    a_charge_out: assert property (@(posedge clk) disable iff (!rst_n)
      grant |-> (ROOM_W'(decide_charge) == charge));
    a_budget_below: assert property (@(posedge clk) disable iff (!rst_n)
      budget_q <= timer_q);

    // Progress: a member's next turn starts within the other members' quanta and one cycle per
    // other head outside the round in counted cycles, and within one more of the longest
    // stretches that a turn does not count per other head in wall-clock cycles
    for (genvar h = 0; h < NUM_HEADS; h++) begin : g_wait
      a_wait_bound: assert property (@(posedge clk) disable iff (!rst_n)
        head_member[h] && (turn_q != TURN_W'(h))
          |-> (wait_q[h] + COUNT_W'(wait_step) <= wait_bound[h]));
      a_wait_clock: assert property (@(posedge clk) disable iff (!rst_n)
        head_member[h] && (turn_q != TURN_W'(h)) && turn_over && (start_head == TURN_W'(h))
          |-> (clock_q[h] + 1 <= wait_bound[h] + COUNT_W'(NUM_HEADS - 1) * uncounted_max));

      // Progress: a member in RUN with a job ready, in a turn loaded with budget and two cycles or
      // more, dispatches in the turn's first ready cycle while two cycles are left and the job
      // fits or the grace lasts
      a_first_dispatch: assert property (@(posedge clk) disable iff (!rst_n)
        pending_turn[h] && first_ready && (timer_q >= 2)
          && ((grace_q != '0) || ((ROOM_W'(turn_cost) + ROOM_W'(2) <= timer_q)
                                  && (ROOM_W'(CHARGE_MIN) <= timer_q)))
          |-> grant);

      // That cycle is the turn's first counted cycle when the count starts with the ready
      if (COUNT_FROM_READY) begin : g_counted_dispatch
        a_dispatch_bound: assert property (@(posedge clk) disable iff (!rst_n)
          pending_turn[h] |-> (wait_q[h] + COUNT_W'(wait_step) <= wait_bound[h] + 1));
        a_dispatch_clock: assert property (@(posedge clk) disable iff (!rst_n)
          pending_turn[h] && grant
            |-> (clock_q[h] + 1 <= wait_bound[h] + COUNT_W'(NUM_HEADS) * uncounted_max + 1));
      end
    end
  end

endmodule

bind sfr_sched_dwrr sfr_sched_dwrr_checker #(
  .NUM_HEADS (NUM_HEADS),
  .COST_W    (COST_W),
  .DEFICIT_W (DEFICIT_W),
  .RESERVED  (RESERVED),
  .SHARED_CHARGE_DISPATCH (SHARED_CHARGE_DISPATCH),
  .CHARGE_MIN (CHARGE_MIN),
  .GRACE     (GRACE),
  .COUNT_FROM_READY (COUNT_FROM_READY)
) u_sfr_sched_dwrr_checker (.*);
