// Scheduler event trace for share measurements

module sfr_sched_trace_checker
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS = NUM_HEADS_MAX,
  localparam int TURN_W    = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1
) (
  input logic                                          clk,
  input logic                                          rst_n,
  input sfr_slot_state_e [NUM_HEADS-1:0][NUM_SLOTS-1:0] sched_slot_state,
  input logic                                          sched_doppler_valid,
  input sfr_doppler_job_t                              sched_doppler_job,
  input logic                                          doppler_sched_hold_valid,
  input sfr_doppler_hold_t                             doppler_sched_hold,
  input logic                                          doppler_sched_fence_valid,
  input sfr_doppler_job_t                              doppler_sched_fence,
  input logic                                          sched_detect_pop_valid,
  input logic [HEAD_W-1:0]                             sched_detect_pop_head,
  input logic [NUM_HEADS-1:0]                          detect_sched_cell_valid,
  input sfr_cell_t [NUM_HEADS-1:0]                     detect_sched_cell,
  input logic [NUM_HEADS-1:0]                          detect_sched_line_room,
  input logic [NUM_HEADS-1:0]                          output_sched_room,
  input logic                                          angle_sched_hold_valid,
  input sfr_angle_hold_t                               angle_sched_hold,
  input logic                                          doppler_sched_ready,
  input logic                                          angle_count_ready,
  input logic [TURN_W-1:0]                             doppler_turn,
  input logic [TURN_W-1:0]                             angle_turn
);

  int                                           trace;
  longint unsigned                              cycle;
  sfr_slot_state_e [NUM_HEADS-1:0][NUM_SLOTS-1:0] state_seen;
  logic [NUM_HEADS-1:0]                         cell_seen;
  sfr_cell_t [NUM_HEADS-1:0]                    front_seen;
  logic [NUM_HEADS-1:0]                         line_room_seen;
  logic [NUM_HEADS-1:0]                         record_room_seen;
  logic [1:0]                                   ready_seen;
  logic [1:0][TURN_W-1:0]                       turn_seen;

  // Open the trace only when a file is named. The cycle count starts at time zero like the
  // testbench's, so the lines line up with its AXI trace.
  initial begin
    string path;
    cycle = 0;
    state_seen = '{default: '{default: SLOT_FREE}};
    cell_seen = '0;
    front_seen = '0;
    line_room_seen = '0;
    record_room_seen = '0;
    ready_seen = '0;
    turn_seen = '1;
    if ($value$plusargs("sched_trace=%s", path)) trace = $fopen(path, "w");
    else trace = 0;
  end

  always @(posedge clk) begin
    if (trace != 0 && rst_n) begin
      // Log slot states and cell queues when they change
      for (int h = 0; h < NUM_HEADS; h++) begin
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (sched_slot_state[h][s] != state_seen[h][s]) begin
            $fdisplay(trace, "ss %0d %0d %0d %0d", cycle, h, s, sched_slot_state[h][s]);
          end
        end
      end
      if (detect_sched_cell_valid != cell_seen) begin
        $fdisplay(trace, "cv %0d %0d", cycle, detect_sched_cell_valid);
      end

      // Log each head's front item and both room flags when they change, for the backlog
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (detect_sched_cell_valid[h] != cell_seen[h]
            || (detect_sched_cell_valid[h] && (detect_sched_cell[h] != front_seen[h]))) begin
          $fdisplay(trace, "fc %0d %0d %0d %0d %0d %0d %0d", cycle, h, detect_sched_cell_valid[h],
                    detect_sched_cell[h].tag.slot, detect_sched_cell[h].tag.epoch,
                    detect_sched_cell[h].range_bin, detect_sched_cell[h].frame_end);
        end
      end
      if (detect_sched_line_room != line_room_seen) begin
        $fdisplay(trace, "lr %0d %0d", cycle, detect_sched_line_room);
      end
      if (output_sched_room != record_room_seen) begin
        $fdisplay(trace, "or %0d %0d", cycle, output_sched_room);
      end

      // Log the turns of both round robins and the signals that start their turns' counts when
      // they change: the Doppler engine's ready, and the angle round robin's count_ready
      if (doppler_turn != turn_seen[0]) begin
        $fdisplay(trace, "dt %0d %0d", cycle, doppler_turn);
      end
      if (angle_turn != turn_seen[1]) begin
        $fdisplay(trace, "at %0d %0d", cycle, angle_turn);
      end
      if (doppler_sched_ready != ready_seen[0]) begin
        $fdisplay(trace, "dr %0d %0d", cycle, doppler_sched_ready);
      end
      if (angle_count_ready != ready_seen[1]) begin
        $fdisplay(trace, "ar %0d %0d", cycle, angle_count_ready);
      end

      // Log dispatches, hold reports and fences
      if (sched_doppler_valid) begin
        $fdisplay(trace, "dd %0d %0d %0d %0d", cycle, sched_doppler_job.tag.head,
                  sched_doppler_job.tag.slot, sched_doppler_job.tile);
      end
      if (doppler_sched_hold_valid) begin
        $fdisplay(trace, "dh %0d %0d %0d %0d", cycle, doppler_sched_hold.tag.head,
                  doppler_sched_hold.tag.slot, doppler_sched_hold.cycles);
      end
      if (doppler_sched_fence_valid) begin
        $fdisplay(trace, "df %0d %0d %0d %0d", cycle, doppler_sched_fence.tag.head,
                  doppler_sched_fence.tag.slot, doppler_sched_fence.tile);
      end
      if (sched_detect_pop_valid) begin
        $fdisplay(trace, "ap %0d %0d", cycle, sched_detect_pop_head);
      end
      if (angle_sched_hold_valid) begin
        $fdisplay(trace, "ah %0d %0d %0d %0d %0d", cycle, angle_sched_hold.head,
                  angle_sched_hold.slot, angle_sched_hold.data, angle_sched_hold.cycles);
      end
    end
    state_seen <= sched_slot_state;
    cell_seen  <= detect_sched_cell_valid;
    front_seen <= detect_sched_cell;
    line_room_seen   <= detect_sched_line_room;
    record_room_seen <= output_sched_room;
    if (trace != 0 && rst_n) begin
      ready_seen <= {angle_count_ready, doppler_sched_ready};
      turn_seen  <= {angle_turn, doppler_turn};
    end
    cycle      <= cycle + 1;
  end

  final begin
    if (trace != 0) $fclose(trace);
  end

endmodule

bind sfr_sched sfr_sched_trace_checker #(
  .NUM_HEADS (NUM_HEADS)
) u_sfr_sched_trace_checker (
  .clk                       (clk),
  .rst_n                     (rst_n),
  .sched_slot_state          (sched_slot_state),
  .sched_doppler_valid       (sched_doppler_valid),
  .sched_doppler_job         (sched_doppler_job),
  .doppler_sched_hold_valid  (doppler_sched_hold_valid),
  .doppler_sched_hold        (doppler_sched_hold),
  .doppler_sched_fence_valid (doppler_sched_fence_valid),
  .doppler_sched_fence       (doppler_sched_fence),
  .sched_detect_pop_valid    (sched_detect_pop_valid),
  .sched_detect_pop_head     (sched_detect_pop_head),
  .detect_sched_cell_valid   (detect_sched_cell_valid),
  .detect_sched_cell         (detect_sched_cell),
  .detect_sched_line_room    (detect_sched_line_room),
  .output_sched_room         (output_sched_room),
  .angle_sched_hold_valid    (angle_sched_hold_valid),
  .angle_sched_hold          (angle_sched_hold),
  .doppler_sched_ready       (doppler_sched_ready),
  .angle_count_ready         (angle_count_ready),
  .doppler_turn              (doppler_decide_head),
  .angle_turn                (angle_decide_head)
);
