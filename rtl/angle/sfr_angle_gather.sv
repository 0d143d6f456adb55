// Angle engine gather

module sfr_angle_gather
  import sfr_pkg::*;
  import sfr_angle_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX,
  parameter int TILE_SIZE = TILE_SAMPLES
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,

  input  sfr_cfg_t     [NUM_HEADS-1:0][NUM_SLOTS-1:0]          sched_snap,
  input  logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic         [NUM_HEADS-1:0][NUM_SLOTS-1:0][FRAME_W-1:0] sched_slot_frame,

  input  logic                                                 queue_gather_valid,
  output logic                                                 gather_queue_ready,
  input  sfr_cell_t                                            queue_gather_cell,

  output logic                                                 angle_fabric_req_valid,
  input  logic                                                 angle_fabric_req_ready,
  output sfr_mem_req_t                                         angle_fabric_req,
  input  logic                                                 fabric_angle_rdat_valid,
  input  sfr_mem_rdat_t                                        fabric_angle_rdat,

  output logic                                                 gather_place_valid,
  input  logic                                                 gather_place_ready,
  output sfr_angle_gather_t                                    gather_place_desc,
  output logic         [GATHER_SLOTS-1:0]                      gather_place_slot_full,
  input  logic                                                 place_gather_release_valid,
  input  logic         [GATHER_SLOT_W-1:0]                     place_gather_release_slot,

  input  logic                                                 place_gather_rd_en,
  input  logic         [GATHER_SLOT_W-1:0]                     place_gather_rd_slot,
  input  logic         [SLOT_BEAT_W-2:0]                       place_gather_rd_even_addr,
  input  logic         [SLOT_BEAT_W-2:0]                       place_gather_rd_odd_addr,
  input  logic                                                 place_gather_rd_even_used,
  input  logic                                                 place_gather_rd_odd_used,
  output logic         [AXI_DATA_W-1:0]                        gather_place_rd_even,
  output logic         [AXI_DATA_W-1:0]                        gather_place_rd_odd,
  input  sfr_ecc_ctl_t                        ctrl_gather_ecc,
  output sfr_ecc_evt_t [1:0]                  gather_ctrl_ecc
);

  localparam int BYTE_ADDR_W = 26;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int PAGE_BEATS_W = 12 - BEAT_SHIFT;
  localparam int QUEUE_COUNT_W = $clog2(BURST_QUEUE_DEPTH + 1);
  localparam int DESC_DEPTH = 8;
  localparam int DESC_COUNT_W = $clog2(DESC_DEPTH + 1);

  typedef enum logic [3:0] {
    ISSUE_IDLE,
    ISSUE_LOOKUP,
    ISSUE_SHAPE,
    ISSUE_MUL1,
    ISSUE_MUL2,
    ISSUE_MUL3,
    ISSUE_ADDR,
    ISSUE_RANGE,
    ISSUE_BURST,
    ISSUE_PUSH
  } issue_state_e;

  issue_state_e               state_q;
  sfr_cell_t                  cell_q;

  // Settings captured for the item
  logic [AXI_ADDR_W-1:0]      base_q;
  logic [3:0]                 range_log2_q;
  logic [3:0]                 chirp_log2_q;
  logic [4:0]                 num_rx_q;
  logic [3:0]                 num_tx_q;
  logic [2:0]                 band_log2_q;
  logic                       epoch_ok_q;
  sfr_angle_item_t            item_q;
  logic                       bank_calib_q;
  logic                       bank_geometry_q;

  // Address arithmetic
  logic [3:0]                 tile_log2;
  logic [3:0]                 dprime_log2;
  logic [BYTE_ADDR_W-1:0]     cell_index_q;
  logic [BYTE_ADDR_W-1:0]     tile_samples_q;
  logic [VC_W-1:0]            num_vc_s1;
  logic [VC_W-1:0]            num_vc_s2;
  logic [BYTE_ADDR_W-1:0]     tile_offset_s1;
  logic [BYTE_ADDR_W-1:0]     tile_offset_s2;
  logic [BYTE_ADDR_W-1:0]     cell_offset_s1;
  logic [BYTE_ADDR_W-1:0]     cell_offset_s2;
  logic [AXI_ADDR_W-1:0]      start_addr_q;
  logic [AXI_ADDR_W-1:0]      beat_addr_q;
  logic [SLOT_BEAT_W:0]       beats_left_q;
  logic [SLOT_BEAT_W:0]       burst_beats;
  logic [PAGE_BEATS_W:0]      page_beats;
  logic [AXI_ADDR_W-1:0]      end_addr;
  logic                       req_valid_q;
  sfr_mem_req_t               req_q;
  logic [SLOT_BEAT_W:0]       req_beats_q;

  // Gather slots
  logic [GATHER_SLOTS-1:0]                    slot_busy_q;
  logic [GATHER_SLOTS-1:0]                    slot_issued_q;
  logic [GATHER_SLOTS-1:0]                    slot_cut_q;
  logic [GATHER_SLOTS-1:0][SLOT_BEAT_W:0]     slot_expect_q;
  logic [GATHER_SLOTS-1:0][SLOT_BEAT_W:0]     slot_count_q;
  logic [GATHER_SLOT_W-1:0]                   slot_q;
  logic [GATHER_SLOT_W-1:0]                   free_slot;
  logic                                       free_slot_found;

  // Burst queues, one per head
  logic [NUM_HEADS-1:0]                       queue_push;
  logic [NUM_HEADS-1:0]                       queue_pop;
  logic [NUM_HEADS-1:0]                       queue_valid;
  logic [NUM_HEADS-1:0]                       queue_in_ready;
  logic [NUM_HEADS-1:0][GATHER_SLOT_W-1:0]    queue_slot;
  logic [NUM_HEADS-1:0][QUEUE_COUNT_W-1:0]    queue_count;
  logic [GATHER_SLOT_W-1:0]                   rdat_slot;
  logic [SLOT_BEAT_W-1:0]                     rdat_beat;
  logic [HEAD_W-1:0]                          rdat_head;

  // Descriptor queue
  logic                       desc_push;
  sfr_angle_gather_t          desc_in;
  logic                       desc_in_ready;
  logic [DESC_COUNT_W-1:0]    desc_count;

  logic [HEAD_W-1:0]          head;
  logic                       slot_sel;
  logic                       burst_done;
  logic                       burst_cut;
  logic                       epoch_now_ok;

  assign head     = cell_q.tag.head;
  assign slot_sel = cell_q.tag.slot;
  assign epoch_now_ok = (cell_q.tag.epoch == sched_slot_epoch[head][slot_sel]);

  assign gather_queue_ready = (state_q == ISSUE_IDLE);

  // Derived tile geometry of the captured settings
  always_comb begin
    sfr_cfg_t shape_cfg;
    shape_cfg            = '0;
    shape_cfg.range_log2 = range_log2_q;
    shape_cfg.chirp_log2 = chirp_log2_q;
    shape_cfg.num_rx     = num_rx_q;
    shape_cfg.band_log2  = band_log2_q;
    tile_log2            = sfr_tile_log2(shape_cfg, $clog2(TILE_SIZE));
    dprime_log2          = sfr_dprime_log2(shape_cfg);
  end

  // Pick the lowest free gather slot
  always_comb begin
    free_slot       = '0;
    free_slot_found = 1'b0;
    for (int index = GATHER_SLOTS - 1; index >= 0; index--) begin
      if (!slot_busy_q[index]) begin
        free_slot       = GATHER_SLOT_W'(index);
        free_slot_found = 1'b1;
      end
    end
  end

  // Size the next burst: at most 16 beats, never across a 4 KB page
  assign page_beats  = (PAGE_BEATS_W + 1)'(1 << PAGE_BEATS_W) - (PAGE_BEATS_W + 1)'(beat_addr_q[11:BEAT_SHIFT]);
  always_comb begin
    burst_beats = beats_left_q;
    if (burst_beats > (SLOT_BEAT_W + 1)'(BURST_BEATS_MAX)) begin
      burst_beats = (SLOT_BEAT_W + 1)'(BURST_BEATS_MAX);
    end
    if ((PAGE_BEATS_W + 1)'(burst_beats) > page_beats) begin
      burst_beats = (SLOT_BEAT_W + 1)'(page_beats);
    end
  end

  assign end_addr   = start_addr_q + AXI_ADDR_W'({num_vc_s2, 2'b00}) - AXI_ADDR_W'(1);
  assign burst_done = req_valid_q && angle_fabric_req_ready;

  // The item's epoch ended before all of its bursts were issued
  assign burst_cut  = (state_q == ISSUE_BURST) && !req_valid_q && (beats_left_q != '0) && !epoch_now_ok;

  // Issue sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ISSUE_IDLE;
      req_valid_q <= 1'b0;
    end else begin
      case (state_q)
        ISSUE_IDLE: begin
          if (queue_gather_valid) begin
            state_q <= ISSUE_LOOKUP;
          end
        end
        ISSUE_LOOKUP: begin
          state_q <= ISSUE_SHAPE;
        end
        ISSUE_SHAPE: begin
          if (item_q.frame_end || !epoch_ok_q) begin
            state_q <= ISSUE_PUSH;
          end else begin
            state_q <= ISSUE_MUL1;
          end
        end
        ISSUE_MUL1: begin
          state_q <= ISSUE_MUL2;
        end
        ISSUE_MUL2: begin
          state_q <= ISSUE_MUL3;
        end
        ISSUE_MUL3: begin
          state_q <= ISSUE_ADDR;
        end
        ISSUE_ADDR: begin
          state_q <= ISSUE_RANGE;
        end
        ISSUE_RANGE: begin
          if (free_slot_found) begin
            state_q <= ISSUE_BURST;
          end
        end
        ISSUE_BURST: begin
          if (burst_done) begin
            req_valid_q <= 1'b0;
          end else if (!req_valid_q) begin
            if ((beats_left_q == '0) || !epoch_now_ok) begin
              state_q <= ISSUE_PUSH;
            end else begin
              req_valid_q <= 1'b1;
            end
          end
        end
        ISSUE_PUSH: begin
          if (desc_in_ready) begin
            state_q <= ISSUE_IDLE;
          end
        end
        default: begin
          state_q <= ISSUE_IDLE;
        end
      endcase
    end
  end

  // Cell capture
  always_ff @(posedge clk) begin
    if ((state_q == ISSUE_IDLE) && queue_gather_valid) begin
      cell_q <= queue_gather_cell;
    end
  end

  // Snapshot lookup
  always_ff @(posedge clk) begin
    if (state_q == ISSUE_LOOKUP) begin
      base_q            <= sched_snap[head][slot_sel].cube_base[slot_sel];
      range_log2_q      <= sched_snap[head][slot_sel].range_log2;
      chirp_log2_q      <= sched_snap[head][slot_sel].chirp_log2;
      num_rx_q          <= sched_snap[head][slot_sel].num_rx;
      num_tx_q          <= sched_snap[head][slot_sel].num_tx;
      band_log2_q       <= sched_snap[head][slot_sel].band_log2;
      bank_calib_q      <= sched_snap[head][slot_sel].bank_calib;
      bank_geometry_q   <= sched_snap[head][slot_sel].bank_geometry;
      epoch_ok_q        <= epoch_now_ok;
      item_q.tag        <= cell_q.tag;
      item_q.frame_end  <= cell_q.frame_end;
      item_q.stale      <= !epoch_now_ok;
      item_q.excess     <= cell_q.excess;
      item_q.range_bin  <= cell_q.range_bin;
      item_q.shift      <= cell_q.shift;
      item_q.power      <= cell_q.power;
      item_q.noise      <= cell_q.noise;
      item_q.frame      <= sched_slot_frame[head][slot_sel];
      item_q.az_log2    <= sched_snap[head][slot_sel].az_log2;
      item_q.el_log2    <= sched_snap[head][slot_sel].el_log2;
      item_q.az_scale   <= sched_snap[head][slot_sel].az_scale;
      item_q.el_scale   <= sched_snap[head][slot_sel].el_scale;
    end

    // Mark a cut item stale, because part of its slot was never written
    if (burst_cut) begin
      item_q.stale <= 1'b1;
    end
  end

  // Tile and cell indices, unfolded Doppler bin
  always_ff @(posedge clk) begin
    if (state_q == ISSUE_SHAPE) begin
      tile_samples_q <= (BYTE_ADDR_W'(cell_q.range_bin) >> tile_log2)
                        << (5'(tile_log2) + 5'(chirp_log2_q));
      cell_index_q   <= ((BYTE_ADDR_W'(cell_q.range_bin) & ((BYTE_ADDR_W'(1) << tile_log2) - 1'b1))
                         << dprime_log2) + BYTE_ADDR_W'(cell_q.dprime);
      item_q.doppler <= DOPPLER_W'(cell_q.dprime) + (DOPPLER_W'(cell_q.shift) << dprime_log2);
      num_vc_s1      <= VC_W'(num_tx_q * num_rx_q);
    end
  end

  // Two-stage products: tile offset and cell offset in samples
  always_ff @(posedge clk) begin
    if (state_q == ISSUE_MUL1) begin
      num_vc_s2      <= num_vc_s1;
      tile_offset_s1 <= tile_samples_q * BYTE_ADDR_W'(num_rx_q);
    end
    if (state_q == ISSUE_MUL2) begin
      tile_offset_s2 <= tile_offset_s1;
      cell_offset_s1 <= cell_index_q * BYTE_ADDR_W'(num_vc_s2);
    end
    if (state_q == ISSUE_MUL3) begin
      cell_offset_s2 <= cell_offset_s1;
    end
  end

  // Byte address of the first channel
  always_ff @(posedge clk) begin
    if (state_q == ISSUE_ADDR) begin
      start_addr_q <= base_q + AXI_ADDR_W'({tile_offset_s2 + cell_offset_s2, 2'b00});
    end
  end

  // Beat range and burst walk
  always_ff @(posedge clk) begin
    if (state_q == ISSUE_RANGE) begin
      beat_addr_q  <= {start_addr_q[AXI_ADDR_W-1:BEAT_SHIFT], BEAT_SHIFT'(0)};
      beats_left_q <= (SLOT_BEAT_W + 1)'((end_addr[AXI_ADDR_W-1:BEAT_SHIFT]
                                          - start_addr_q[AXI_ADDR_W-1:BEAT_SHIFT]) + 1'b1);
      slot_q       <= free_slot;
    end
    if ((state_q == ISSUE_BURST) && !req_valid_q && (beats_left_q != '0) && epoch_now_ok) begin
      req_q.addr  <= beat_addr_q;
      req_q.len   <= 4'(burst_beats - 1'b1);
      req_q.tag   <= cell_q.tag;
      req_beats_q <= burst_beats;
    end
    if (burst_done) begin
      beat_addr_q  <= beat_addr_q + AXI_ADDR_W'({req_beats_q, BEAT_SHIFT'(0)});
      beats_left_q <= beats_left_q - req_beats_q;
    end
  end

  assign angle_fabric_req_valid = req_valid_q;
  assign angle_fabric_req       = req_q;

  // Slot bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q   <= '0;
      slot_issued_q <= '0;
      slot_cut_q    <= '0;
      slot_expect_q <= '0;
      slot_count_q  <= '0;
    end else begin
      if ((state_q == ISSUE_RANGE) && free_slot_found) begin
        slot_busy_q[free_slot]   <= 1'b1;
        slot_issued_q[free_slot] <= 1'b0;
        slot_cut_q[free_slot]    <= 1'b0;
        slot_expect_q[free_slot] <= '0;
        slot_count_q[free_slot]  <= '0;
      end
      if (burst_done) begin
        slot_expect_q[slot_q] <= slot_expect_q[slot_q] + req_beats_q;
      end
      if ((state_q == ISSUE_PUSH) && desc_in_ready && desc_in.has_data) begin
        slot_issued_q[slot_q] <= 1'b1;
      end
      if ((state_q == ISSUE_PUSH) && desc_in_ready && epoch_ok_q && item_q.stale) begin
        slot_cut_q[slot_q] <= 1'b1;
      end
      if (fabric_angle_rdat_valid) begin
        slot_count_q[rdat_slot] <= slot_count_q[rdat_slot] + 1'b1;
      end
      if (place_gather_release_valid) begin
        slot_busy_q[place_gather_release_slot] <= 1'b0;
      end

      // Free a cut item's slot once the beats of its issued bursts are in, unread
      for (int slot = 0; slot < GATHER_SLOTS; slot++) begin
        if (slot_cut_q[slot] && (slot_count_q[slot] == slot_expect_q[slot])) begin
          slot_busy_q[slot] <= 1'b0;
          slot_cut_q[slot]  <= 1'b0;
        end
      end
    end
  end

  for (genvar slot = 0; slot < GATHER_SLOTS; slot++) begin : g_slot_full
    assign gather_place_slot_full[slot] = slot_busy_q[slot] && slot_issued_q[slot]
                                          && (slot_count_q[slot] == slot_expect_q[slot]);
  end

  // Burst queues route read data of each head to its slot
  assign rdat_head = fabric_angle_rdat.head;
  assign rdat_slot = queue_slot[rdat_head];
  assign rdat_beat = slot_count_q[rdat_slot][SLOT_BEAT_W-1:0];

  for (genvar head_index = 0; head_index < NUM_HEADS; head_index++) begin : g_queue
    assign queue_push[head_index] = burst_done && (cell_q.tag.head == HEAD_W'(head_index));
    assign queue_pop[head_index]  = fabric_angle_rdat_valid && fabric_angle_rdat.last
                                    && (rdat_head == HEAD_W'(head_index));

    sfr_fifo #(
      .T     (logic [GATHER_SLOT_W-1:0]),
      .DEPTH (BURST_QUEUE_DEPTH)
    ) u_burst_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .in_valid  (queue_push[head_index]),
      .in_ready  (queue_in_ready[head_index]),
      .in_data   (slot_q),
      .out_valid (queue_valid[head_index]),
      .out_ready (queue_pop[head_index]),
      .out_data  (queue_slot[head_index]),
      .count     (queue_count[head_index])
    );
  end

  // Gather buffer, even and odd beats apart so that two neighbours read together
  sfr_ecc_flip_t buffer_even_inject;
  logic [1:0] buffer_even_ecc;

  sfr_ecc_flip_t buffer_odd_inject;
  logic [1:0] buffer_odd_ecc;


  sfr_ram_1r1w #(
    .WIDTH        (AXI_DATA_W),
    .DEPTH        (GATHER_SLOTS * SLOT_BEATS / 2),
    .READ_LATENCY (2)
  ) u_buffer_even (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (fabric_angle_rdat_valid && !rdat_beat[0]),
    .wr_addr         ({rdat_slot, rdat_beat[SLOT_BEAT_W-1:1]}),
    .wr_data         (fabric_angle_rdat.data),
    .rd_en           (place_gather_rd_en),
    .rd_addr         ({place_gather_rd_slot, place_gather_rd_even_addr}),
    .rd_data         (gather_place_rd_even),
    .ecc_inject      (buffer_even_inject),
    .ecc_corrected   (buffer_even_ecc[0]),
    .ecc_uncorrected (buffer_even_ecc[1])
  );

  sfr_ram_ecc_tap #(
    .DEPTH        (GATHER_SLOTS * SLOT_BEATS / 2),
    .READ_LATENCY (2),
    .RAM_INDEX    (ECC_RAM_ANGLE_GATHER)
  ) u_buffer_even_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_gather_ecc),
    .wr_en               (fabric_angle_rdat_valid && !rdat_beat[0]),
    .wr_addr             ({rdat_slot, rdat_beat[SLOT_BEAT_W-1:1]}),
    .rd_en               (place_gather_rd_en),
    .rd_addr             ({place_gather_rd_slot, place_gather_rd_even_addr}),
    .rd_written          (place_gather_rd_even_used),
    .tap_ram_inject      (buffer_even_inject),
    .ram_tap_corrected   (buffer_even_ecc[0]),
    .ram_tap_uncorrected (buffer_even_ecc[1]),
    .tap_ctrl_event      (gather_ctrl_ecc[0])
  );

  sfr_ram_1r1w #(
    .WIDTH        (AXI_DATA_W),
    .DEPTH        (GATHER_SLOTS * SLOT_BEATS / 2),
    .READ_LATENCY (2)
  ) u_buffer_odd (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (fabric_angle_rdat_valid && rdat_beat[0]),
    .wr_addr         ({rdat_slot, rdat_beat[SLOT_BEAT_W-1:1]}),
    .wr_data         (fabric_angle_rdat.data),
    .rd_en           (place_gather_rd_en),
    .rd_addr         ({place_gather_rd_slot, place_gather_rd_odd_addr}),
    .rd_data         (gather_place_rd_odd),
    .ecc_inject      (buffer_odd_inject),
    .ecc_corrected   (buffer_odd_ecc[0]),
    .ecc_uncorrected (buffer_odd_ecc[1])
  );

  sfr_ram_ecc_tap #(
    .DEPTH        (GATHER_SLOTS * SLOT_BEATS / 2),
    .READ_LATENCY (2),
    .RAM_INDEX    (ECC_RAM_ANGLE_GATHER)
  ) u_buffer_odd_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_gather_ecc),
    .wr_en               (fabric_angle_rdat_valid && rdat_beat[0]),
    .wr_addr             ({rdat_slot, rdat_beat[SLOT_BEAT_W-1:1]}),
    .rd_en               (place_gather_rd_en),
    .rd_addr             ({place_gather_rd_slot, place_gather_rd_odd_addr}),
    .rd_written          (place_gather_rd_odd_used),
    .tap_ram_inject      (buffer_odd_inject),
    .ram_tap_corrected   (buffer_odd_ecc[0]),
    .ram_tap_uncorrected (buffer_odd_ecc[1]),
    .tap_ctrl_event      (gather_ctrl_ecc[1])
  );

  // Descriptor queue towards calibration
  assign desc_push              = (state_q == ISSUE_PUSH);
  assign desc_in.item           = item_q;
  assign desc_in.has_data       = !item_q.stale && !item_q.frame_end;
  assign desc_in.slot           = slot_q;
  assign desc_in.word           = start_addr_q[BEAT_SHIFT-1:2];
  assign desc_in.num_vc         = num_vc_s2;
  assign desc_in.bank_calib     = bank_calib_q;
  assign desc_in.bank_geometry  = bank_geometry_q;

  sfr_fifo #(
    .T     (sfr_angle_gather_t),
    .DEPTH (DESC_DEPTH)
  ) u_desc_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (desc_push),
    .in_ready  (desc_in_ready),
    .in_data   (desc_in),
    .out_valid (gather_place_valid),
    .out_ready (gather_place_ready),
    .out_data  (gather_place_desc),
    .count     (desc_count)
  );

  logic unused_ok;
  assign unused_ok = ^{queue_valid, queue_in_ready, queue_count, desc_count, fabric_angle_rdat.err,
                       end_addr[BEAT_SHIFT-1:0]};

endmodule
