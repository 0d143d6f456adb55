// Scheduler assertions

module sfr_sched_checker
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS = NUM_HEADS_MAX,
  localparam int INDEX_W   = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1
) (
  input logic                                                     clk,
  input logic                                                     rst_n,
  input logic            [NUM_HEADS-1:0]                          ctrl_sched_abort,
  input logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input sfr_slot_state_e [NUM_HEADS-1:0][NUM_SLOTS-1:0]           sched_slot_state,
  input logic            [NUM_HEADS-1:0]                          sched_head_purge,
  input logic            [NUM_HEADS-1:0]                          sched_ctrl_drained,
  input logic            [NUM_HEADS-1:0]                          sched_ingest_slot_free,
  input logic            [NUM_HEADS-1:0]                          sched_ingest_slot,
  input logic            [NUM_HEADS-1:0]                          ingest_sched_frame_start,
  input logic            [NUM_HEADS-1:0]                          ingest_sched_frame_accept,
  input logic            [NUM_HEADS-1:0]                          ingest_sched_cc_ready,
  input logic            [1:0]                                    ingest_sched_pipe_ready,
  input logic            [NUM_HEADS-1:0]                          ingest_sched_input_done,
  input logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           ingest_sched_busy,
  input logic                                                     sched_range_valid,
  input sfr_range_dispatch_t                                      sched_range_dispatch,
  input logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           range_sched_busy,
  input logic            [NUM_HEADS-1:0]                          cube_sched_room,
  input logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           cube_sched_busy,
  input logic                                                     sched_doppler_valid,
  input sfr_doppler_job_t                                         sched_doppler_job,
  input logic                                                     doppler_sched_ready,
  input logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           doppler_sched_busy,
  input logic            [NUM_HEADS-1:0]                          detect_sched_line_room,
  input logic            [NUM_HEADS-1:0]                          detect_sched_cell_valid,
  input logic                                                     sched_detect_pop_valid,
  input logic            [HEAD_W-1:0]                             sched_detect_pop_head,
  input logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           detect_sched_busy,
  input logic                                                     angle_sched_ready,
  input logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           angle_sched_busy,
  input logic            [NUM_HEADS-1:0]                          output_sched_room,
  input logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           output_sched_busy,
  input logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]           fabric_sched_busy,
  input logic                                                     doppler_decide,
  input logic            [INDEX_W-1:0]                            doppler_decide_head,
  input logic                                                     angle_decide,
  input logic            [INDEX_W-1:0]                            angle_decide_head,
  input logic            [NUM_HEADS-1:0]                          doppler_covered,
  input logic            [NUM_HEADS-1:0]                          angle_covered,
  input logic            [NUM_HEADS-1:0]                          angle_stale,
  input logic                                                     dop_estimate_room,
  input logic                                                     dop_estimate_valid,
  input logic                                                     dop_hold_q,
  input logic                                                     ang_estimate_room,
  input logic                                                     ang_estimate_valid,
  input logic                                                     ang_hold_q,
  input sfr_sched_charge_t                                        dop_charge,
  input sfr_sched_charge_t                                        ang_charge,
  input sfr_doppler_hold_t                                        dop_hold_data_q,
  input sfr_angle_hold_t                                          ang_hold_data_q
);


  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0] busy_any;
  logic [NUM_HEADS-1:0]                range_lock_q;
  logic [NUM_HEADS-1:0]                range_lock_past_q;
  logic [NUM_HEADS-1:0]                cc_ready_q;
  logic [NUM_HEADS-1:0]                cube_room_q;
  logic [1:0]                          pipe_ready_q;
  logic [NUM_HEADS-1:0]                line_room_q;
  logic                                doppler_ready_q;
  logic [NUM_HEADS-1:0]                cell_valid_q;
  logic [NUM_HEADS-1:0]                output_room_q;
  logic                                angle_ready_q;
  sfr_slot_state_e [NUM_HEADS-1:0][NUM_SLOTS-1:0] state_past_q;
  logic [INDEX_W-1:0]                  range_head;
  logic [INDEX_W-1:0]                  doppler_head;
  logic [INDEX_W-1:0]                  pop_head;

  assign range_head   = INDEX_W'(sched_range_dispatch.tag.head);
  assign doppler_head = INDEX_W'(sched_doppler_job.tag.head);
  assign pop_head     = INDEX_W'(sched_detect_pop_head);

  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        busy_any[h][s] = ingest_sched_busy[h][s] | range_sched_busy[h][s]
                       | cube_sched_busy[h][s] | doppler_sched_busy[h][s]
                       | detect_sched_busy[h][s] | angle_sched_busy[h][s]
                       | output_sched_busy[h][s] | fabric_sched_busy[h][s];
      end
    end
  end

  // Track each head's input lock the way ingest sees it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_lock_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (sched_range_valid && (range_head == INDEX_W'(h))) begin
          range_lock_q[h] <= 1'b1;
        end else if (ingest_sched_input_done[h]) begin
          range_lock_q[h] <= 1'b0;
        end
      end
    end
  end

  // Flags of the decision cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      range_lock_past_q <= '0;
      cc_ready_q        <= '0;
      cube_room_q       <= '0;
      pipe_ready_q      <= '0;
      line_room_q       <= '0;
      doppler_ready_q   <= 1'b0;
      cell_valid_q      <= '0;
      output_room_q     <= '0;
      angle_ready_q     <= 1'b0;
      state_past_q      <= '{default: '{default: SLOT_FREE}};
    end else begin
      state_past_q      <= sched_slot_state;
      range_lock_past_q <= range_lock_q;
      cc_ready_q        <= ingest_sched_cc_ready;
      cube_room_q       <= cube_sched_room;
      pipe_ready_q      <= ingest_sched_pipe_ready;
      line_room_q       <= detect_sched_line_room;
      doppler_ready_q   <= doppler_sched_ready;
      cell_valid_q      <= detect_sched_cell_valid;
      output_room_q     <= output_sched_room;
      angle_ready_q     <= angle_sched_ready;
    end
  end

  // Dispatches of one class are at least two cycles apart
  a_range_gap: assert property (@(posedge clk) disable iff (!rst_n)
    sched_range_valid |=> !sched_range_valid);
  a_doppler_gap: assert property (@(posedge clk) disable iff (!rst_n)
    sched_doppler_valid |=> !sched_doppler_valid);
  a_pop_gap: assert property (@(posedge clk) disable iff (!rst_n)
    sched_detect_pop_valid |=> !sched_detect_pop_valid);

  // Admission, judged on the flags of the decision cycle
  a_range_admit: assert property (@(posedge clk) disable iff (!rst_n)
    sched_range_valid |-> cc_ready_q[range_head] && cube_room_q[range_head]
                          && pipe_ready_q[sched_range_dispatch.pipe]
                          && !range_lock_past_q[range_head]);
  a_range_filling: assert property (@(posedge clk) disable iff (!rst_n)
    sched_range_valid |-> (state_past_q[range_head][sched_range_dispatch.tag.slot]
                           == SLOT_FILLING));
  a_doppler_admit: assert property (@(posedge clk) disable iff (!rst_n)
    sched_doppler_valid |-> doppler_ready_q && line_room_q[doppler_head] && doppler_sched_ready);
  a_doppler_slot: assert property (@(posedge clk) disable iff (!rst_n)
    sched_doppler_valid |->
      ((sched_slot_state[doppler_head][sched_doppler_job.tag.slot] == SLOT_WRITTEN)
       || (sched_slot_state[doppler_head][sched_doppler_job.tag.slot] == SLOT_TRANSFORMING))
      && (sched_doppler_job.tag.epoch
          == sched_slot_epoch[doppler_head][sched_doppler_job.tag.slot]));
  a_pop_admit: assert property (@(posedge clk) disable iff (!rst_n)
    sched_detect_pop_valid |-> cell_valid_q[pop_head] && output_room_q[pop_head]
                               && angle_ready_q);

  // Slot invariants
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head
    a_free_view: assert property (@(posedge clk) disable iff (!rst_n)
      sched_ingest_slot_free[h] |-> !sched_head_purge[h]
                                    && (sched_slot_state[h][sched_ingest_slot[h]] == SLOT_FREE));
    a_accept_free: assert property (@(posedge clk) disable iff (!rst_n)
      ingest_sched_frame_start[h] && ingest_sched_frame_accept[h] |-> sched_ingest_slot_free[h]);
    a_drained: assert property (@(posedge clk) disable iff (!rst_n)
      sched_ctrl_drained[h] |-> $past(sched_head_purge[h])
                                && (sched_slot_state[h][0] == SLOT_FREE)
                                && (sched_slot_state[h][1] == SLOT_FREE));
    a_purge_held: assert property (@(posedge clk) disable iff (!rst_n)
      sched_head_purge[h] && !$past(sched_head_purge[h]) |-> $past(ctrl_sched_abort[h]));

    for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_slot
      a_release_idle: assert property (@(posedge clk) disable iff (!rst_n)
        (sched_slot_state[h][s] != SLOT_FREE) ##1 (sched_slot_state[h][s] == SLOT_FREE)
        |-> $past(busy_any[h][s] == 1'b0));
      a_legal_step: assert property (@(posedge clk) disable iff (!rst_n)
        (sched_slot_state[h][s] != $past(sched_slot_state[h][s])) |->
          (sched_slot_state[h][s] == SLOT_ABORTING)
          || (($past(sched_slot_state[h][s]) == SLOT_FREE)
              && (sched_slot_state[h][s] == SLOT_FILLING))
          || (($past(sched_slot_state[h][s]) == SLOT_FILLING)
              && (sched_slot_state[h][s] == SLOT_WRITTEN))
          || (($past(sched_slot_state[h][s]) == SLOT_WRITTEN)
              && (sched_slot_state[h][s] == SLOT_TRANSFORMING))
          || (($past(sched_slot_state[h][s]) == SLOT_TRANSFORMING)
              && (sched_slot_state[h][s] == SLOT_GATHERING))
          || (($past(sched_slot_state[h][s]) == SLOT_GATHERING)
              && (sched_slot_state[h][s] == SLOT_FREE))
          || (($past(sched_slot_state[h][s]) == SLOT_ABORTING)
              && (sched_slot_state[h][s] == SLOT_FREE)));
      a_epoch_on_abort: assert property (@(posedge clk) disable iff (!rst_n)
        (sched_slot_epoch[h][s] != $past(sched_slot_epoch[h][s])) |->
          (sched_slot_state[h][s] == SLOT_ABORTING)
          && (sched_slot_epoch[h][s] == $past(sched_slot_epoch[h][s]) + 1'b1));
      a_abort_advances: assert property (@(posedge clk) disable iff (!rst_n)
        ctrl_sched_abort[h] && (sched_slot_state[h][s] != SLOT_FREE) |=>
          (sched_slot_state[h][s] == SLOT_ABORTING)
          && (sched_slot_epoch[h][s] == $past(sched_slot_epoch[h][s]) + 1'b1));
      a_no_start_in_purge: assert property (@(posedge clk) disable iff (!rst_n)
        sched_head_purge[h] && (sched_slot_state[h][s] == SLOT_FREE) |=>
          (sched_slot_state[h][s] != SLOT_FILLING) || $past(ingest_sched_frame_accept[h]));
    end
  end

  // Head abort with a Doppler tile in flight, and a frame start with no free slot
  logic [NUM_HEADS-1:0] abort_doppler_busy;
  logic [NUM_HEADS-1:0] start_without_slot;

  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      abort_doppler_busy[h] = ctrl_sched_abort[h] && (doppler_sched_busy[h] != '0);
      start_without_slot[h] = ingest_sched_frame_start[h] && !sched_ingest_slot_free[h];
    end
  end

  c_abort_doppler_busy: cover property (@(posedge clk) disable iff (!rst_n)
    abort_doppler_busy != '0);
  c_start_without_slot: cover property (@(posedge clk) disable iff (!rst_n)
    start_without_slot != '0);

  // Job buckets cover every dispatch, stale items aside
  a_doppler_bucket: assert property (@(posedge clk) disable iff (!rst_n)
    doppler_decide |-> doppler_covered[doppler_decide_head]);
  a_angle_bucket: assert property (@(posedge clk) disable iff (!rst_n)
    angle_decide |-> angle_covered[angle_decide_head] || angle_stale[angle_decide_head]);

  // Estimate queues never overflow, and every hold report finds its estimate
  a_doppler_estimate_room: assert property (@(posedge clk) disable iff (!rst_n)
    doppler_decide |-> dop_estimate_room);
  a_angle_estimate_room: assert property (@(posedge clk) disable iff (!rst_n)
    angle_decide |-> ang_estimate_room);
  a_doppler_report_known: assert property (@(posedge clk) disable iff (!rst_n)
    dop_hold_q |-> dop_estimate_valid);
  a_angle_report_known: assert property (@(posedge clk) disable iff (!rst_n)
    ang_hold_q |-> ang_estimate_valid);

  // Every report meets the charge of its own dispatch, the engines reporting in acceptance order
  a_doppler_report_head: assert property (@(posedge clk) disable iff (!rst_n)
    dop_hold_q |-> (dop_charge.head == dop_hold_data_q.tag.head));
  a_angle_report_head: assert property (@(posedge clk) disable iff (!rst_n)
    ang_hold_q |-> (ang_charge.head == ang_hold_data_q.head));

endmodule

bind sfr_sched sfr_sched_checker #(
  .NUM_HEADS (NUM_HEADS)
) u_sfr_sched_checker (.*);
