// Point output

module sfr_output
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  sfr_ring_cfg_t [NUM_HEADS-1:0]                        ctrl_ring,
  input  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0]         sched_slot_sat,
  input  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0]         sched_slot_late,
  input  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0][13:0]   ingest_slot_wide,
  input  logic          [NUM_HEADS-1:0]                        sched_head_purge,
  input  logic                                                 sched_detect_pop_valid,
  input  logic          [HEAD_W-1:0]                           sched_detect_pop_head,
  input  logic                                                 angle_output_valid,
  output logic                                                 angle_output_ready,
  input  sfr_rec_msg_t                                         angle_output_msg,
  output logic          [NUM_HEADS-1:0]                        output_sched_room,
  output logic                                                 output_sched_summary_valid,
  output sfr_tag_t                                             output_sched_summary,
  output logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0]         output_sched_busy,
  output logic          [NUM_HEADS-1:0][31:0]                  output_ctrl_wr_ptr,
  output sfr_head_evt_t [NUM_HEADS-1:0]                        output_ctrl_evt,
  output logic                                                 output_fabric_req_valid,
  input  logic                                                 output_fabric_req_ready,
  output sfr_mem_req_t                                         output_fabric_req,
  output logic                                                 output_fabric_wdat_valid,
  input  logic                                                 output_fabric_wdat_ready,
  output sfr_mem_wdat_t                                        output_fabric_wdat,
  input  logic                                                 fabric_output_bresp_valid,
  input  sfr_mem_bresp_t                                       fabric_output_bresp,
  input  sfr_ecc_ctl_t                                         ctrl_output_ecc,
  output sfr_ecc_evt_t  [1:0]                                  output_ctrl_ecc
);
  localparam int HEAD_IDX_W = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1;
  localparam int PTR_W = $clog2(RECORD_STAGE_DEPTH) + 1;
  localparam int ENTRIES_W = $clog2(2 * BURST_BEATS_MAX) + 1;

  logic active_q;

  logic                                  pack_stage_read;
  logic [HEAD_IDX_W-1:0]                 pack_stage_head;
  sfr_rec_msg_t                          stage_pack_msg;
  logic                                  pack_stage_consume;
  logic                                  pack_stage_consume_slot;
  logic [NUM_HEADS-1:0][PTR_W-1:0]       stage_pack_count;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]   stage_busy;

  logic                                  pack_wdata_write;
  logic [AXI_DATA_W-1:0]                 pack_wdata_data;
  logic [1:0]                            pack_wdata_half;
  logic                                  pack_wdata_last;
  logic                                  wdata_pack_room;

  logic                                  pack_cpl_push;
  logic [HEAD_IDX_W-1:0]                 pack_cpl_head;
  logic [ENTRIES_W-1:0]                  pack_cpl_entries;
  logic                                  pack_cpl_summary;
  sfr_tag_t                              pack_cpl_tag;
  logic [NUM_HEADS-1:0]                  cpl_pack_room;

  logic [NUM_HEADS-1:0]                  pack_ring_drop;
  logic [NUM_HEADS-1:0]                  pack_summary_drop;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]   pack_busy;
  logic [NUM_HEADS-1:0]                  cpl_frame_done;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]   cpl_busy;
  sfr_ecc_evt_t [0:0]                    stage_ecc;
  sfr_ecc_evt_t [0:0]                    wdata_ecc;

  // Accept messages only out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  sfr_output_stage #(
    .NUM_HEADS(NUM_HEADS)
  ) u_stage (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .stage_active            (active_q),
    .sched_slot_epoch        (sched_slot_epoch),
    .sched_head_purge        (sched_head_purge),
    .sched_detect_pop_valid  (sched_detect_pop_valid),
    .sched_detect_pop_head   (sched_detect_pop_head),
    .angle_output_valid      (angle_output_valid),
    .angle_output_ready      (angle_output_ready),
    .angle_output_msg        (angle_output_msg),
    .output_sched_room       (output_sched_room),
    .pack_stage_read         (pack_stage_read),
    .pack_stage_head         (pack_stage_head),
    .stage_pack_msg          (stage_pack_msg),
    .pack_stage_consume      (pack_stage_consume),
    .pack_stage_consume_slot (pack_stage_consume_slot),
    .stage_pack_count        (stage_pack_count),
    .stage_busy              (stage_busy),
    .ctrl_stage_ecc          (ctrl_output_ecc),
    .stage_ctrl_ecc          (stage_ecc)
  );

  sfr_output_pack #(
    .NUM_HEADS(NUM_HEADS)
  ) u_pack (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .ctrl_ring               (ctrl_ring),
    .sched_slot_epoch        (sched_slot_epoch),
    .sched_slot_sat          (sched_slot_sat),
    .sched_slot_late         (sched_slot_late),
    .ingest_slot_wide        (ingest_slot_wide),
    .sched_head_purge        (sched_head_purge),
    .pack_stage_read         (pack_stage_read),
    .pack_stage_head         (pack_stage_head),
    .stage_pack_msg          (stage_pack_msg),
    .pack_stage_consume      (pack_stage_consume),
    .pack_stage_consume_slot (pack_stage_consume_slot),
    .stage_pack_count        (stage_pack_count),
    .pack_wdata_write        (pack_wdata_write),
    .pack_wdata_data         (pack_wdata_data),
    .pack_wdata_half         (pack_wdata_half),
    .pack_wdata_last         (pack_wdata_last),
    .wdata_pack_room         (wdata_pack_room),
    .pack_cpl_push           (pack_cpl_push),
    .pack_cpl_head           (pack_cpl_head),
    .pack_cpl_entries        (pack_cpl_entries),
    .pack_cpl_summary        (pack_cpl_summary),
    .pack_cpl_tag            (pack_cpl_tag),
    .cpl_pack_room           (cpl_pack_room),
    .output_fabric_req_valid (output_fabric_req_valid),
    .output_fabric_req_ready (output_fabric_req_ready),
    .output_fabric_req       (output_fabric_req),
    .pack_ring_drop          (pack_ring_drop),
    .pack_summary_drop       (pack_summary_drop),
    .pack_busy               (pack_busy)
  );

  sfr_output_wdata u_wdata (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .pack_wdata_write         (pack_wdata_write),
    .pack_wdata_data          (pack_wdata_data),
    .pack_wdata_half          (pack_wdata_half),
    .pack_wdata_last          (pack_wdata_last),
    .wdata_pack_room          (wdata_pack_room),
    .output_fabric_wdat_valid (output_fabric_wdat_valid),
    .output_fabric_wdat_ready (output_fabric_wdat_ready),
    .output_fabric_wdat       (output_fabric_wdat),
    .ctrl_wdata_ecc           (ctrl_output_ecc),
    .wdata_ctrl_ecc           (wdata_ecc)
  );

  sfr_output_cpl #(
    .NUM_HEADS(NUM_HEADS)
  ) u_cpl (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .pack_cpl_push              (pack_cpl_push),
    .pack_cpl_head              (pack_cpl_head),
    .pack_cpl_entries           (pack_cpl_entries),
    .pack_cpl_summary           (pack_cpl_summary),
    .pack_cpl_tag               (pack_cpl_tag),
    .cpl_pack_room              (cpl_pack_room),
    .fabric_output_bresp_valid  (fabric_output_bresp_valid),
    .fabric_output_bresp        (fabric_output_bresp),
    .output_sched_summary_valid (output_sched_summary_valid),
    .output_sched_summary       (output_sched_summary),
    .output_ctrl_wr_ptr         (output_ctrl_wr_ptr),
    .cpl_frame_done             (cpl_frame_done),
    .cpl_busy                   (cpl_busy)
  );

  assign output_sched_busy = stage_busy | pack_busy | cpl_busy;

  // Record events per head
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      output_ctrl_evt[head]              = '0;
      output_ctrl_evt[head].ring_drop    = pack_ring_drop[head];
      output_ctrl_evt[head].summary_drop = pack_summary_drop[head];
      output_ctrl_evt[head].frame_done   = cpl_frame_done[head];
    end
  end

  // Delay the RAM reports to the common latency
  sfr_ram_ecc_merge #(
    .NUM_INPUTS(1)
  ) u_stage_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (stage_ecc),
    .merge_ctrl_event (output_ctrl_ecc[0])
  );

  sfr_ram_ecc_merge #(
    .NUM_INPUTS(1)
  ) u_wdata_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (wdata_ecc),
    .merge_ctrl_event (output_ctrl_ecc[1])
  );

endmodule
