// Angle engine

module sfr_angle
  import sfr_pkg::*;
  import sfr_angle_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX,
  parameter int TILE_SIZE = TILE_SAMPLES
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  logic                                                 ctrl_tbl_wr_valid,
  input  sfr_tbl_wr_t                                          ctrl_tbl_wr,
  input  sfr_cfg_t     [NUM_HEADS-1:0][NUM_SLOTS-1:0]          sched_snap,
  input  logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0][FRAME_W-1:0] sched_slot_frame,
  input  logic         [NUM_HEADS-1:0]                         sched_head_purge,
  input  logic                                                 detect_angle_valid,
  input  sfr_cell_t                                            detect_angle_cell,
  output logic                                                 angle_sched_ready,
  output logic                                                 angle_sched_frame_done_valid,
  output sfr_tag_t                                             angle_sched_frame_done,
  output logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0]          angle_sched_busy,
  output logic                                                 angle_sched_hold_valid,
  output sfr_angle_hold_t                                      angle_sched_hold,
  output logic                                                 angle_sat_valid,
  output sfr_sat_evt_t                                         angle_sat,
  output logic                                                 angle_output_valid,
  input  logic                                                 angle_output_ready,
  output sfr_rec_msg_t                                         angle_output_msg,
  output logic                                                 angle_fabric_req_valid,
  input  logic                                                 angle_fabric_req_ready,
  output sfr_mem_req_t                                         angle_fabric_req,
  input  logic                                                 fabric_angle_rdat_valid,
  input  sfr_mem_rdat_t                                        fabric_angle_rdat,
  input  sfr_ecc_ctl_t                                         ctrl_angle_ecc,
  output sfr_ecc_evt_t [2:0]                                   angle_ctrl_ecc,
  output sfr_ecc_evt_t                                         angle_ctrl_fft_ecc
);

  localparam int INPUT_DEPTH = 8;
  localparam int INPUT_MARGIN = 4;
  localparam int INPUT_COUNT_W = $clog2(INPUT_DEPTH + 1);
  localparam int ITEM_COUNT_W = 6;
  localparam int AZ_STAGES = AZ_LOG2_MAX - 2;
  localparam int EL_STAGES = EL_LOG2_MAX - 2;

  // RAM reports, one array per group
  sfr_ecc_evt_t [1:0]                     gather_ecc;
  sfr_ecc_evt_t [3:0]                     table_ecc;
  sfr_ecc_evt_t [LANES+1:0]               grid_ecc;
  sfr_ecc_evt_t [AZ_STAGES+EL_STAGES-1:0] fft_ecc;

  // Input queue; ready keeps room for the pops still on their way
  logic                         queue_valid;
  logic                         queue_pop;
  logic                         queue_in_ready;
  sfr_cell_t                    queue_cell;
  logic [INPUT_COUNT_W-1:0]     queue_count;
  logic [INPUT_COUNT_W-1:0]     queue_count_next;

  sfr_fifo #(
    .T     (sfr_cell_t),
    .DEPTH (INPUT_DEPTH)
  ) u_input_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (detect_angle_valid),
    .in_ready  (queue_in_ready),
    .in_data   (detect_angle_cell),
    .out_valid (queue_valid),
    .out_ready (queue_pop),
    .out_data  (queue_cell),
    .count     (queue_count)
  );

  assign queue_count_next = queue_count + INPUT_COUNT_W'(detect_angle_valid && queue_in_ready)
                            - INPUT_COUNT_W'(queue_valid && queue_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_sched_ready <= 1'b0;
    end else begin
      angle_sched_ready <= queue_count_next <= INPUT_COUNT_W'(INPUT_DEPTH - INPUT_MARGIN);
    end
  end

  // Gather
  logic                         gather_place_valid;
  logic                         place_gather_ready;
  sfr_angle_gather_t            gather_place_desc;
  logic [GATHER_SLOTS-1:0]      gather_place_slot_full;
  logic                         place_gather_release_valid;
  logic [GATHER_SLOT_W-1:0]     place_gather_release_slot;
  logic                         place_gather_rd_en;
  logic [GATHER_SLOT_W-1:0]     place_gather_rd_slot;
  logic [SLOT_BEAT_W-2:0]       place_gather_rd_even_addr;
  logic [SLOT_BEAT_W-2:0]       place_gather_rd_odd_addr;
  logic                         place_gather_rd_even_used;
  logic                         place_gather_rd_odd_used;
  logic [AXI_DATA_W-1:0]        gather_place_rd_even;
  logic [AXI_DATA_W-1:0]        gather_place_rd_odd;

  sfr_angle_gather #(
    .NUM_HEADS (NUM_HEADS),
    .TILE_SIZE (TILE_SIZE)
  ) u_gather (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .sched_snap                 (sched_snap),
    .sched_slot_epoch           (sched_slot_epoch),
    .sched_slot_frame           (sched_slot_frame),
    .queue_gather_valid         (queue_valid),
    .gather_queue_ready         (queue_pop),
    .queue_gather_cell          (queue_cell),
    .angle_fabric_req_valid     (angle_fabric_req_valid),
    .angle_fabric_req_ready     (angle_fabric_req_ready),
    .angle_fabric_req           (angle_fabric_req),
    .fabric_angle_rdat_valid    (fabric_angle_rdat_valid),
    .fabric_angle_rdat          (fabric_angle_rdat),
    .gather_place_valid         (gather_place_valid),
    .gather_place_ready         (place_gather_ready),
    .gather_place_desc          (gather_place_desc),
    .gather_place_slot_full     (gather_place_slot_full),
    .place_gather_release_valid (place_gather_release_valid),
    .place_gather_release_slot  (place_gather_release_slot),
    .place_gather_rd_en         (place_gather_rd_en),
    .place_gather_rd_slot       (place_gather_rd_slot),
    .place_gather_rd_even_addr  (place_gather_rd_even_addr),
    .place_gather_rd_odd_addr   (place_gather_rd_odd_addr),
    .gather_place_rd_even       (gather_place_rd_even),
    .gather_place_rd_odd        (gather_place_rd_odd),
    .ctrl_gather_ecc            (ctrl_angle_ecc),
    .gather_ctrl_ecc            (gather_ecc),
    .place_gather_rd_even_used  (place_gather_rd_even_used),
    .place_gather_rd_odd_used   (place_gather_rd_odd_used)
  );

  // Calibration and placement
  logic                         place_azimuth_valid;
  logic                         azimuth_place_ready;
  sfr_angle_grid_t              place_azimuth_grid;
  logic                         azimuth_place_rd_en;
  logic                         azimuth_place_rd_bank;
  logic [ROW_W-1:0]             azimuth_place_rd_row;
  logic [AZ_BEAT_W-1:0]         azimuth_place_rd_beat;
  sfr_cplx_fft_t [LANES-1:0]    place_azimuth_rd_data;
  logic                         azimuth_place_release_valid;
  logic                         azimuth_place_release_bank;

  sfr_angle_place #(
    .NUM_HEADS(NUM_HEADS)
  ) u_place (
    .clk                         (clk),
    .rst_n                       (rst_n),
    .ctrl_tbl_wr_valid           (ctrl_tbl_wr_valid),
    .ctrl_tbl_wr                 (ctrl_tbl_wr),
    .gather_place_valid          (gather_place_valid),
    .place_gather_ready          (place_gather_ready),
    .gather_place_desc           (gather_place_desc),
    .gather_place_slot_full      (gather_place_slot_full),
    .place_gather_release_valid  (place_gather_release_valid),
    .place_gather_release_slot   (place_gather_release_slot),
    .place_gather_rd_en          (place_gather_rd_en),
    .place_gather_rd_slot        (place_gather_rd_slot),
    .place_gather_rd_even_addr   (place_gather_rd_even_addr),
    .place_gather_rd_odd_addr    (place_gather_rd_odd_addr),
    .gather_place_rd_even        (gather_place_rd_even),
    .gather_place_rd_odd         (gather_place_rd_odd),
    .place_azimuth_valid         (place_azimuth_valid),
    .azimuth_place_ready         (azimuth_place_ready),
    .place_azimuth_grid          (place_azimuth_grid),
    .azimuth_place_rd_en         (azimuth_place_rd_en),
    .azimuth_place_rd_bank       (azimuth_place_rd_bank),
    .azimuth_place_rd_row        (azimuth_place_rd_row),
    .azimuth_place_rd_beat       (azimuth_place_rd_beat),
    .place_azimuth_rd_data       (place_azimuth_rd_data),
    .azimuth_place_release_valid (azimuth_place_release_valid),
    .azimuth_place_release_bank  (azimuth_place_release_bank),
    .ctrl_place_ecc              (ctrl_angle_ecc),
    .place_ctrl_table_ecc        (table_ecc),
    .place_ctrl_grid_ecc         (grid_ecc[LANES+1:2]),
    .place_gather_rd_even_used   (place_gather_rd_even_used),
    .place_gather_rd_odd_used    (place_gather_rd_odd_used)
  );

  // Azimuth
  logic                             top_azimuth_credit;
  logic                             azimuth_top_start;
  logic                             azimuth_elevation_valid;
  logic                             elevation_azimuth_ready;
  sfr_angle_az_t                    azimuth_elevation_job;
  logic                             elevation_azimuth_spectrum_rd_en;
  logic [SPECTRUM_ADDR_W-1:0]       elevation_azimuth_spectrum_rd_addr;
  sfr_cplx_fft_t [LANES-1:0]        azimuth_elevation_spectrum;
  logic                             elevation_azimuth_final_rd_en;
  logic [FINAL_ADDR_W-1:0]          elevation_azimuth_final_rd_addr;
  logic [LANES-1:0][AZ_POWER_W-1:0] azimuth_elevation_final;
  logic                             elevation_azimuth_release_valid;
  logic                             elevation_azimuth_release_pbank;

  sfr_angle_azimuth u_azimuth (
    .clk                                (clk),
    .rst_n                              (rst_n),
    .place_azimuth_valid                (place_azimuth_valid),
    .azimuth_place_ready                (azimuth_place_ready),
    .place_azimuth_grid                 (place_azimuth_grid),
    .azimuth_place_rd_en                (azimuth_place_rd_en),
    .azimuth_place_rd_bank              (azimuth_place_rd_bank),
    .azimuth_place_rd_row               (azimuth_place_rd_row),
    .azimuth_place_rd_beat              (azimuth_place_rd_beat),
    .place_azimuth_rd_data              (place_azimuth_rd_data),
    .azimuth_place_release_valid        (azimuth_place_release_valid),
    .azimuth_place_release_bank         (azimuth_place_release_bank),
    .top_azimuth_credit                 (top_azimuth_credit),
    .azimuth_top_start                  (azimuth_top_start),
    .azimuth_elevation_valid            (azimuth_elevation_valid),
    .elevation_azimuth_ready            (elevation_azimuth_ready),
    .azimuth_elevation_job              (azimuth_elevation_job),
    .elevation_azimuth_spectrum_rd_en   (elevation_azimuth_spectrum_rd_en),
    .elevation_azimuth_spectrum_rd_addr (elevation_azimuth_spectrum_rd_addr),
    .azimuth_elevation_spectrum         (azimuth_elevation_spectrum),
    .elevation_azimuth_final_rd_en      (elevation_azimuth_final_rd_en),
    .elevation_azimuth_final_rd_addr    (elevation_azimuth_final_rd_addr),
    .azimuth_elevation_final            (azimuth_elevation_final),
    .elevation_azimuth_release_valid    (elevation_azimuth_release_valid),
    .elevation_azimuth_release_pbank    (elevation_azimuth_release_pbank),
    .ctrl_azimuth_ecc                   (ctrl_angle_ecc),
    .azimuth_ctrl_ecc                   (grid_ecc[1:0]),
    .azimuth_ctrl_fft_ecc               (fft_ecc[AZ_STAGES-1:0])
  );

  // Hold time of each item as it enters the azimuth feeder, which then feeds its beats
  // back to back: the larger of its placement cycles and its azimuth beats
  logic [HOLD_W-1:0] azimuth_beats;
  logic [HOLD_W-1:0] place_cycles;

  always_comb begin
    logic [4:0] rows;
    rows = '0;
    for (int row = 0; row < EL_FFT_MAX; row++) begin
      rows = rows + 5'(place_azimuth_grid.rows[row]);
    end
    azimuth_beats = (rows == '0) ? HOLD_W'(1)
                  : (HOLD_W'(rows) << (place_azimuth_grid.item.az_log2 - 3'd2));
    place_cycles  = HOLD_W'(place_azimuth_grid.place_cycles);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_sched_hold_valid <= 1'b0;
    end else begin
      angle_sched_hold_valid <= azimuth_top_start;
    end
  end

  always_ff @(posedge clk) begin
    if (azimuth_top_start) begin
      angle_sched_hold.head   <= place_azimuth_grid.item.tag.head;
      angle_sched_hold.slot   <= place_azimuth_grid.item.tag.slot;
      angle_sched_hold.data   <= place_azimuth_grid.has_bank && !place_azimuth_grid.item.stale
                              && !place_azimuth_grid.item.frame_end;
      angle_sched_hold.cycles <= (place_cycles > azimuth_beats) ? place_cycles : azimuth_beats;
    end
  end

  // Elevation
  logic                         elevation_interp_valid;
  sfr_angle_peak_t              elevation_interp_peak;

  sfr_angle_elevation u_elevation (
    .clk                                (clk),
    .rst_n                              (rst_n),
    .azimuth_elevation_valid            (azimuth_elevation_valid),
    .elevation_azimuth_ready            (elevation_azimuth_ready),
    .azimuth_elevation_job              (azimuth_elevation_job),
    .elevation_azimuth_spectrum_rd_en   (elevation_azimuth_spectrum_rd_en),
    .elevation_azimuth_spectrum_rd_addr (elevation_azimuth_spectrum_rd_addr),
    .azimuth_elevation_spectrum         (azimuth_elevation_spectrum),
    .elevation_azimuth_final_rd_en      (elevation_azimuth_final_rd_en),
    .elevation_azimuth_final_rd_addr    (elevation_azimuth_final_rd_addr),
    .azimuth_elevation_final            (azimuth_elevation_final),
    .elevation_azimuth_release_valid    (elevation_azimuth_release_valid),
    .elevation_azimuth_release_pbank    (elevation_azimuth_release_pbank),
    .elevation_interp_valid             (elevation_interp_valid),
    .elevation_interp_peak              (elevation_interp_peak),
    .ctrl_elevation_ecc                 (ctrl_angle_ecc),
    .elevation_ctrl_fft_ecc             (fft_ecc[AZ_STAGES +: EL_STAGES])
  );

  // Interpolation and records
  logic                         interp_top_valid;
  sfr_rec_msg_t                 interp_top_msg;
  logic                         interp_top_sat_valid;
  sfr_sat_evt_t                 interp_top_sat;

  sfr_angle_interp u_interp (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .elevation_interp_valid (elevation_interp_valid),
    .elevation_interp_peak  (elevation_interp_peak),
    .interp_top_valid       (interp_top_valid),
    .interp_top_msg         (interp_top_msg),
    .interp_top_sat_valid   (interp_top_sat_valid),
    .interp_top_sat         (interp_top_sat)
  );

  assign angle_sat_valid = interp_top_sat_valid;
  assign angle_sat       = interp_top_sat;

  // Output queue; the feeder holds a place in it for every item it starts
  logic                         output_in_ready;
  logic [OUT_COUNT_W-1:0]       output_count;
  logic [OUT_COUNT_W-1:0]       credit_used_q;
  logic                         output_take;

  sfr_fifo #(
    .T     (sfr_rec_msg_t),
    .DEPTH (OUT_DEPTH)
  ) u_output_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (interp_top_valid),
    .in_ready  (output_in_ready),
    .in_data   (interp_top_msg),
    .out_valid (angle_output_valid),
    .out_ready (angle_output_ready),
    .out_data  (angle_output_msg),
    .count     (output_count)
  );

  assign output_take        = angle_output_valid && angle_output_ready;
  assign top_azimuth_credit = credit_used_q < OUT_COUNT_W'(OUT_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_used_q <= '0;
    end else begin
      credit_used_q <= credit_used_q + OUT_COUNT_W'(azimuth_top_start) - OUT_COUNT_W'(output_take);
    end
  end

  // Frame end reported once its marker has been taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      angle_sched_frame_done_valid <= 1'b0;
    end else begin
      angle_sched_frame_done_valid <= output_take && angle_output_msg.frame_end
                                      && (angle_output_msg.tag.epoch
                                          == sched_slot_epoch[angle_output_msg.tag.head][angle_output_msg.tag.slot]);
    end
  end

  always_ff @(posedge clk) begin
    if (output_take) begin
      angle_sched_frame_done <= angle_output_msg.tag;
    end
  end

  // Items of each slot from acceptance until their message is taken
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][ITEM_COUNT_W-1:0] items_q;

  for (genvar head = 0; head < NUM_HEADS; head++) begin : g_head
    for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
      logic enter;
      logic leave;
      logic [ITEM_COUNT_W-1:0] items_next;

      assign enter = detect_angle_valid && (detect_angle_cell.tag.head == HEAD_W'(head))
                     && (detect_angle_cell.tag.slot == 1'(slot));
      assign leave = output_take && (angle_output_msg.tag.head == HEAD_W'(head))
                     && (angle_output_msg.tag.slot == 1'(slot));
      assign items_next = items_q[head][slot] + ITEM_COUNT_W'(enter) - ITEM_COUNT_W'(leave);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          items_q[head][slot]          <= '0;
          angle_sched_busy[head][slot] <= 1'b0;
        end else begin
          items_q[head][slot]          <= items_next;
          angle_sched_busy[head][slot] <= items_next != '0;
        end
      end
    end
  end

  logic unused_ok;
  assign unused_ok = ^{sched_head_purge, output_in_ready, output_count};

  // Merge the RAM reports, one port per group
  sfr_ram_ecc_merge #(
    .NUM_INPUTS(2)
  ) u_gather_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (gather_ecc),
    .merge_ctrl_event (angle_ctrl_ecc[0])
  );

  sfr_ram_ecc_merge #(
    .NUM_INPUTS(4)
  ) u_table_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (table_ecc),
    .merge_ctrl_event (angle_ctrl_ecc[1])
  );

  sfr_ram_ecc_merge #(
    .NUM_INPUTS(LANES + 2)
  ) u_grid_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (grid_ecc),
    .merge_ctrl_event (angle_ctrl_ecc[2])
  );

  sfr_ram_ecc_merge #(
    .NUM_INPUTS(AZ_STAGES + EL_STAGES)
  ) u_fft_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (fft_ecc),
    .merge_ctrl_event (angle_ctrl_fft_ecc)
  );

endmodule
