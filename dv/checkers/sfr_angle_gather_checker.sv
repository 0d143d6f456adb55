// Angle gather checker

module sfr_angle_gather_checker
  import sfr_pkg::*;
  import sfr_angle_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input logic                                 clk,
  input logic                                 rst_n,
  input logic                                 fabric_angle_rdat_valid,
  input logic [HEAD_W-1:0]                    rdat_head,
  input logic [NUM_HEADS-1:0]                 queue_push,
  input logic [NUM_HEADS-1:0]                 queue_in_ready,
  input logic [NUM_HEADS-1:0]                 queue_valid,
  input logic [GATHER_SLOTS-1:0]              slot_busy_q,
  input logic [GATHER_SLOTS-1:0]              slot_issued_q,
  input logic [GATHER_SLOTS-1:0]              slot_cut_q,
  input logic                                 burst_cut,
  input logic [GATHER_SLOT_W-1:0]             slot_q,
  input logic [SLOT_BEAT_W:0]                 beats_left_q,
  input logic                                 desc_has_data,
  input logic [GATHER_SLOTS-1:0][SLOT_BEAT_W:0] slot_expect_q,
  input logic [GATHER_SLOTS-1:0][SLOT_BEAT_W:0] slot_count_q,
  input logic [GATHER_SLOTS-1:0]              gather_place_slot_full,
  input logic                                 place_gather_release_valid,
  input logic [GATHER_SLOT_W-1:0]             place_gather_release_slot,
  input logic                                 place_gather_rd_en,
  input logic [GATHER_SLOT_W-1:0]             place_gather_rd_slot,
  input logic                                 desc_push,
  input logic                                 desc_in_ready
);

  // Burst queues never overflow, and read data always has its burst
  a_queue_room : assert property (@(posedge clk) disable iff (!rst_n)
    (queue_push & ~queue_in_ready) == '0);

  a_data_expected : assert property (@(posedge clk) disable iff (!rst_n)
    fabric_angle_rdat_valid |-> queue_valid[rdat_head]);

  // A slot never receives more beats than it asked for, nor more than it holds
  for (genvar slot = 0; slot < GATHER_SLOTS; slot++) begin : g_slot
    a_slot_count : assert property (@(posedge clk) disable iff (!rst_n)
      slot_busy_q[slot] |-> slot_count_q[slot] <= slot_expect_q[slot]
                            && slot_expect_q[slot] <= (SLOT_BEAT_W + 1)'(SLOT_BEATS));
  end

  // A cut item's slot is never handed to placement, and is freed once its beats are in
  for (genvar slot = 0; slot < GATHER_SLOTS; slot++) begin : g_cut
    a_cut_not_issued : assert property (@(posedge clk) disable iff (!rst_n)
      slot_cut_q[slot] |-> slot_busy_q[slot] && !slot_issued_q[slot] && !gather_place_slot_full[slot]);

    a_cut_not_released : assert property (@(posedge clk) disable iff (!rst_n)
      slot_cut_q[slot] |-> !(place_gather_release_valid && place_gather_release_slot == GATHER_SLOT_W'(slot)));

    a_cut_not_read : assert property (@(posedge clk) disable iff (!rst_n)
      slot_cut_q[slot] |-> !(place_gather_rd_en && place_gather_rd_slot == GATHER_SLOT_W'(slot)));

    a_cut_freed : assert property (@(posedge clk) disable iff (!rst_n)
      slot_cut_q[slot] && (slot_count_q[slot] == slot_expect_q[slot]) |=> !slot_busy_q[slot] && !slot_cut_q[slot]);
  end

  // An item goes to placement with data only when every burst of its slot was issued
  a_data_complete : assert property (@(posedge clk) disable iff (!rst_n)
    desc_push && desc_has_data |-> beats_left_q == '0);

  c_cut_before_burst : cover property (@(posedge clk) disable iff (!rst_n)
    burst_cut && slot_expect_q[slot_q] == '0);

  c_cut_after_burst : cover property (@(posedge clk) disable iff (!rst_n)
    burst_cut && slot_expect_q[slot_q] != '0);

  // Only a complete slot is released
  a_release_full : assert property (@(posedge clk) disable iff (!rst_n)
    place_gather_release_valid |-> gather_place_slot_full[place_gather_release_slot]);

  a_desc_hold : assert property (@(posedge clk) disable iff (!rst_n)
    desc_push && !desc_in_ready |=> desc_push);

endmodule

bind sfr_angle_gather sfr_angle_gather_checker #(
  .NUM_HEADS (NUM_HEADS)
) u_sfr_angle_gather_checker (
  .clk                        (clk),
  .rst_n                      (rst_n),
  .fabric_angle_rdat_valid    (fabric_angle_rdat_valid),
  .rdat_head                  (rdat_head),
  .queue_push                 (queue_push),
  .queue_in_ready             (queue_in_ready),
  .queue_valid                (queue_valid),
  .slot_busy_q                (slot_busy_q),
  .slot_issued_q              (slot_issued_q),
  .slot_cut_q                 (slot_cut_q),
  .burst_cut                  (burst_cut),
  .slot_q                     (slot_q),
  .beats_left_q               (beats_left_q),
  .desc_has_data              (desc_in.has_data),
  .slot_expect_q              (slot_expect_q),
  .slot_count_q               (slot_count_q),
  .gather_place_slot_full     (gather_place_slot_full),
  .place_gather_release_valid (place_gather_release_valid),
  .place_gather_release_slot  (place_gather_release_slot),
  .place_gather_rd_en         (place_gather_rd_en),
  .place_gather_rd_slot       (place_gather_rd_slot),
  .desc_push                  (desc_push),
  .desc_in_ready              (desc_in_ready)
);
