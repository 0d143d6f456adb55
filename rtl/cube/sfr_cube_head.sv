// Cube writer chirp buffers of one head

module sfr_cube_head
  import sfr_pkg::*;
  import sfr_cube_pkg::*;
#(
  parameter int  RANGE_FFT_SIZE = RANGE_FFT_MAX,
  parameter int  RX_NUM         = RX_MAX,
  parameter int  HEAD           = 0,
  localparam int BUFFER_ROWS    = RANGE_FFT_SIZE * RX_NUM / CUBE_BANKS,
  localparam int SLOT_ROW_W     = $clog2(BUFFER_ROWS / 2),
  localparam int ROW_W          = SLOT_ROW_W + 1,
  localparam int BANK_DEPTH     = CUBE_SLOTS << SLOT_ROW_W,
  localparam int BANK_ADDR_W    = CUBE_SLOT_W + SLOT_ROW_W
) (
  input  logic                                      clk,
  input  logic                                      rst_n,

  // Range beats of this head
  input  logic                                      in_valid,
  input  sfr_range_out_t                            in_beat,

  // Slot view
  input  sfr_cube_geom_t [NUM_SLOTS-1:0]            geom,
  input  logic [NUM_SLOTS-1:0][EPOCH_W-1:0]         slot_epoch,
  input  logic                                      purge,
  input  logic                                      dispatch,
  input  sfr_tag_t                                  dispatch_tag,

  // Segment generator
  output logic [CUBE_SLOTS-1:0]                     buffer_ready,
  output logic [CUBE_SLOT_W-1:0]                    buffer_oldest,
  output logic [CUBE_SLOTS-1:0]                     buffer_stale,
  output sfr_tag_t [CUBE_SLOTS-1:0]                 buffer_tag,
  output logic [CUBE_SLOTS-1:0][CHIRP_W-1:0]        buffer_chirp,
  input  logic                                      gen_take,
  input  logic [CUBE_SLOT_W-1:0]                    gen_buffer,
  input  logic                                      gen_done,
  input  logic                                      gen_active,

  // Reader
  input  logic                                      burst_start,
  input  logic [CUBE_SLOT_W-1:0]                    burst_start_buffer,
  input  logic                                      burst_end,
  input  logic [CUBE_SLOT_W-1:0]                    burst_end_buffer,
  input  logic                                      rd_en,
  input  logic [BANK_ADDR_W-1:0]                    rd_addr,
  output logic [CUBE_BANKS-1:0][CUBE_SAMPLE_W-1:0]  rd_data,

  output logic                                      head_sched_room,
  output logic [NUM_SLOTS-1:0]                      head_sched_busy,
  output logic                                      head_conflict,

  // SECDED
  input  sfr_ecc_ctl_t                              ctrl_head_ecc,
  output sfr_ecc_evt_t [CUBE_BANKS-1:0]             head_ctrl_ecc
);

  localparam int STAGES = 6;
  localparam int PENDING_W = 8;
  localparam int RESERVED_W = 3;

  typedef enum logic [1:0] {
    BUF_FREE = 2'd0,
    BUF_FILL = 2'd1,
    BUF_SEND = 2'd2
  } sfr_buf_state_e;

  typedef struct packed {
    sfr_tag_t             tag;
    logic [CHIRP_W-1:0]   chirp;
    logic [CUBE_SLOT_W-1:0] buffer;
    logic                 complete;
    logic [RX_W-1:0]      rx;
  } sfr_write_ctl_t;

  // Buffer state, one per slot; a wide chirp's buffer also holds the next slot
  sfr_buf_state_e [CUBE_SLOTS-1:0]              state_q;
  sfr_tag_t       [CUBE_SLOTS-1:0]              owner_q;
  logic           [CUBE_SLOTS-1:0][CHIRP_W-1:0] chirp_q;
  logic           [CUBE_SLOTS-1:0][4:0]         received_q;
  logic           [CUBE_SLOTS-1:0]              wide_q;
  logic           [CUBE_SLOTS-1:0]              taken_q;
  logic           [CUBE_SLOTS-1:0]              generated_q;
  logic           [CUBE_SLOTS-1:0][PENDING_W-1:0] pending_q;
  logic [CUBE_SLOTS-1:0][CUBE_SLOTS-1:0]        older_q;
  logic           [CUBE_SLOTS-1:0]              slot_used;

  // Input stage
  logic                            valid_s1;
  sfr_range_out_t                  beat_s1;
  logic                            stale_s1;
  logic [CUBE_SLOT_W-1:0]          buffer_s1;
  logic                            write_cc_q;
  logic                            cc_write_s1;
  logic                            allocate_s1;
  logic                            complete_s1;
  sfr_cube_geom_t                  geom_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      beat_s1 <= in_beat;
    end
  end

  assign geom_s1   = geom[beat_s1.hdr.tag.slot];
  assign stale_s1  = purge || (beat_s1.hdr.tag.epoch != slot_epoch[beat_s1.hdr.tag.slot]);
  assign buffer_s1 = geom_s1.wide ? {beat_s1.hdr.chirp[0], 1'b0} : beat_s1.hdr.chirp[1:0];

  // Slots held by a buffer
  always_comb begin
    for (int slot = 0; slot < CUBE_SLOTS; slot++) begin
      slot_used[slot] = (state_q[slot] != BUF_FREE);
      if ((slot % 2 == 1) && (state_q[slot-1] != BUF_FREE) && wide_q[slot-1]) begin
        slot_used[slot] = 1'b1;
      end
    end
  end

  // Place a channel-chirp in its chirp's buffer
  always_comb begin
    allocate_s1 = 1'b0;
    cc_write_s1 = write_cc_q;
    if (beat_s1.first) begin
      if (beat_s1.hdr.rx == '0) begin
        allocate_s1 = !stale_s1 && !slot_used[buffer_s1]
                   && !(geom_s1.wide && slot_used[buffer_s1 | CUBE_SLOT_W'(1)]);
        cc_write_s1 = allocate_s1;
      end else begin
        cc_write_s1 = !stale_s1 && (state_q[buffer_s1] == BUF_FILL)
                   && (owner_q[buffer_s1] == beat_s1.hdr.tag)
                   && (chirp_q[buffer_s1] == beat_s1.hdr.chirp);
      end
    end
    cc_write_s1 = cc_write_s1 && !stale_s1;
    complete_s1 = cc_write_s1 && beat_s1.last
               && ((allocate_s1 ? 5'd0 : received_q[buffer_s1]) + 5'd1 == geom_s1.num_rx);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_cc_q <= 1'b0;
    end else if (valid_s1) begin
      write_cc_q <= cc_write_s1 && !beat_s1.last;
    end
  end

  assign head_conflict = valid_s1 && beat_s1.first && !stale_s1 && !cc_write_s1;

  // Range bin of lane 0 without its two top bits
  logic [7:0] low_bin_s1;

  always_comb begin
    logic [7:0] reversed;
    for (int bit_index = 0; bit_index < 8; bit_index++) begin
      reversed[bit_index] = beat_s1.beat[7 - bit_index];
    end
    low_bin_s1 = reversed >> (4'd10 - geom_s1.range_log2);
  end

  // Address pipeline
  logic           [STAGES:2]                  valid_q;
  sfr_write_ctl_t [STAGES:2]                  ctl_q;
  sfr_cplx16_t    [STAGES-1:2][LANES-1:0]     data_q;
  logic           [7:0]                       low_bin_s2;
  logic           [4:0]                       num_rx_s2;
  logic           [3:0][CUBE_QUARTER_W-1:0]   quarter_s2;
  logic           [3:0][CUBE_QUARTER_W-1:0]   quarter_s3;
  logic           [3:0][CUBE_QUARTER_W-1:0]   quarter_s4;
  logic           [CUBE_OFFSET_W-1:0]         product_s3;
  logic           [CUBE_OFFSET_W-1:0]         product_s4;
  logic           [LANES-1:0][CUBE_OFFSET_W-1:0] address_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-1:2], valid_s1 && cc_write_s1};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      ctl_q[2].tag      <= beat_s1.hdr.tag;
      ctl_q[2].chirp    <= beat_s1.hdr.chirp;
      ctl_q[2].buffer   <= buffer_s1;
      ctl_q[2].complete <= complete_s1;
      ctl_q[2].rx       <= beat_s1.hdr.rx;
      data_q[2]         <= beat_s1.sample;
      low_bin_s2        <= low_bin_s1;
      num_rx_s2         <= geom_s1.num_rx;
      quarter_s2[0]     <= '0;
      quarter_s2[1]     <= geom_s1.quarter;
      quarter_s2[2]     <= geom_s1.quarter << 1;
      quarter_s2[3]     <= geom_s1.quarter + (geom_s1.quarter << 1);
    end
    for (int stage = 3; stage <= STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        ctl_q[stage] <= ctl_q[stage-1];
      end
    end
    for (int stage = 3; stage < STAGES; stage++) begin
      if (valid_q[stage-1]) begin
        data_q[stage] <= data_q[stage-1];
      end
    end

    // Multiply the bin by the channel count over two stages
    if (valid_q[2]) begin
      product_s3 <= CUBE_OFFSET_W'(low_bin_s2) * CUBE_OFFSET_W'(num_rx_s2);
      quarter_s3 <= quarter_s2;
    end
    if (valid_q[3]) begin
      product_s4 <= product_s3;
      quarter_s4 <= quarter_s3;
    end

    // Lane k holds quarter bitrev2(k) of the range axis
    if (valid_q[4]) begin
      for (int lane = 0; lane < LANES; lane++) begin
        address_s5[lane] <= product_s4 + CUBE_OFFSET_W'(ctl_q[4].rx)
                          + CUBE_OFFSET_W'(quarter_s4[{lane[0], lane[1]}]);
      end
    end
  end

  // Route lanes to banks: bank = (address + 2 quarter) mod 8
  logic [CUBE_BANKS-1:0]                      bank_wr_en_s6;
  logic [CUBE_BANKS-1:0][BANK_ADDR_W-1:0]     bank_wr_addr_s6;
  logic [CUBE_BANKS-1:0][CUBE_SAMPLE_W-1:0]   bank_wr_data_s6;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_wr_en_s6 <= '0;
    end else begin
      for (int bank = 0; bank < CUBE_BANKS; bank++) begin
        bank_wr_en_s6[bank] <= 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (valid_q[5]
              && (3'(address_s5[lane][2:0] + 3'({lane[0], lane[1], 1'b0})) == 3'(bank))) begin
            bank_wr_en_s6[bank] <= 1'b1;
          end
        end
      end
    end
  end

  // Start every slot on a power of two of rows, so that a wide chirp fits in two slots even when
  // RX_NUM is not a power of two
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < CUBE_BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (valid_q[5]
            && (3'(address_s5[lane][2:0] + 3'({lane[0], lane[1], 1'b0})) == 3'(bank))) begin
          bank_wr_addr_s6[bank] <= (BANK_ADDR_W'(ctl_q[5].buffer) << SLOT_ROW_W)
                                 + BANK_ADDR_W'(ROW_W'(address_s5[lane] >> 3));
          bank_wr_data_s6[bank] <= data_q[5][lane];
        end
      end
    end
  end

  // Sample banks
  sfr_ecc_flip_t [CUBE_BANKS-1:0] bank_inject;
  logic [CUBE_BANKS-1:0]      bank_corrected;
  logic [CUBE_BANKS-1:0]      bank_uncorrected;

  for (genvar bank = 0; bank < CUBE_BANKS; bank++) begin : g_bank
    sfr_ram_1r1w #(
      .WIDTH        (CUBE_SAMPLE_W),
      .DEPTH        (BANK_DEPTH),
      .READ_LATENCY (2)
    ) u_bank (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (bank_wr_en_s6[bank]),
      .wr_addr         (bank_wr_addr_s6[bank]),
      .wr_data         (bank_wr_data_s6[bank]),
      .rd_en           (rd_en),
      .rd_addr         (rd_addr),
      .rd_data         (rd_data[bank]),
      .ecc_inject      (bank_inject[bank]),
      .ecc_corrected   (bank_corrected[bank]),
      .ecc_uncorrected (bank_uncorrected[bank])
    );

    sfr_ram_ecc_tap #(
      .DEPTH        (BANK_DEPTH),
      .READ_LATENCY (2),
      .RAM_INDEX    (ECC_RAM_CUBE_CHIRP),
      .OWNER_HEAD   (HEAD)
    ) u_bank_ecc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctrl_ecc_control    (ctrl_head_ecc),
      .wr_en               (bank_wr_en_s6[bank]),
      .wr_addr             (bank_wr_addr_s6[bank]),
      .rd_en               (rd_en),
      .rd_addr             (rd_addr),
      .rd_written          (1'b1),
      .tap_ram_inject      (bank_inject[bank]),
      .ram_tap_corrected   (bank_corrected[bank]),
      .ram_tap_uncorrected (bank_uncorrected[bank]),
      .tap_ctrl_event      (head_ctrl_ecc[bank])
    );
  end

  // Buffer states
  logic [CUBE_SLOTS-1:0] stale;
  logic [CUBE_SLOTS-1:0] release_buffer;
  logic                  complete_s6;

  assign complete_s6 = valid_q[STAGES] && ctl_q[STAGES].complete
                    && (state_q[ctl_q[STAGES].buffer] == BUF_FILL)
                    && (owner_q[ctl_q[STAGES].buffer] == ctl_q[STAGES].tag)
                    && (chirp_q[ctl_q[STAGES].buffer] == ctl_q[STAGES].chirp);

  always_comb begin
    for (int buffer = 0; buffer < CUBE_SLOTS; buffer++) begin
      stale[buffer] = (state_q[buffer] != BUF_FREE)
                   && (purge || (owner_q[buffer].epoch != slot_epoch[owner_q[buffer].slot]));
      release_buffer[buffer] = (state_q[buffer] == BUF_FILL) && stale[buffer];
      if ((state_q[buffer] == BUF_SEND) && (generated_q[buffer] || stale[buffer])
          && (pending_q[buffer] == '0)
          && !(gen_active && (gen_buffer == CUBE_SLOT_W'(buffer)))
          && !(gen_take && (gen_buffer == CUBE_SLOT_W'(buffer)))) begin
        release_buffer[buffer] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= {CUBE_SLOTS{BUF_FREE}};
      owner_q     <= '0;
      chirp_q     <= '0;
      received_q  <= '0;
      wide_q      <= '0;
      taken_q     <= '0;
      generated_q <= '0;
      pending_q   <= '0;
      older_q     <= '0;
    end else begin
      for (int buffer = 0; buffer < CUBE_SLOTS; buffer++) begin
        if (release_buffer[buffer]) begin
          state_q[buffer] <= BUF_FREE;
        end else if (valid_s1 && allocate_s1 && (buffer_s1 == CUBE_SLOT_W'(buffer))) begin
          state_q[buffer]     <= BUF_FILL;
          owner_q[buffer]     <= beat_s1.hdr.tag;
          chirp_q[buffer]     <= beat_s1.hdr.chirp;
          wide_q[buffer]      <= geom_s1.wide;
          received_q[buffer]  <= '0;
          taken_q[buffer]     <= 1'b0;
          generated_q[buffer] <= 1'b0;
        end else if (complete_s6 && (ctl_q[STAGES].buffer == CUBE_SLOT_W'(buffer))) begin
          state_q[buffer] <= BUF_SEND;

          // Every other complete buffer is older than this one
          for (int other = 0; other < CUBE_SLOTS; other++) begin
            older_q[other][buffer] <= (other != buffer);
            older_q[buffer][other] <= 1'b0;
          end
        end

        // Channel-chirps received into the buffer
        if (valid_s1 && cc_write_s1 && beat_s1.last && (buffer_s1 == CUBE_SLOT_W'(buffer))) begin
          received_q[buffer] <= (allocate_s1 ? 5'd0 : received_q[buffer]) + 5'd1;
        end

        if (gen_take && (gen_buffer == CUBE_SLOT_W'(buffer))) begin
          taken_q[buffer] <= 1'b1;
        end
        if (gen_done && (gen_buffer == CUBE_SLOT_W'(buffer))) begin
          generated_q[buffer] <= 1'b1;
        end

        // Bursts handed to the reader and not yet read out
        pending_q[buffer] <= pending_q[buffer]
                           + PENDING_W'(burst_start && (burst_start_buffer == CUBE_SLOT_W'(buffer)))
                           - PENDING_W'(burst_end && (burst_end_buffer == CUBE_SLOT_W'(buffer)));
      end
    end
  end

  // Register the stale flags that the generator sees. This keeps the slot epoch
  // and the purge off the path to the stream bucket's take, so a buffer's burst
  // can still be handed over in the cycle after the buffer turned stale. The
  // write queue retires that burst, and the buffer is released only after the
  // generator has left it and its bursts are read out.
  logic [CUBE_SLOTS-1:0] stale_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else begin
      stale_q <= stale;
    end
  end

  // Offer the oldest complete buffer to the generator
  always_comb begin
    buffer_oldest = '0;
    for (int buffer = 0; buffer < CUBE_SLOTS; buffer++) begin
      logic younger;
      younger = 1'b0;
      buffer_ready[buffer] = (state_q[buffer] == BUF_SEND) && !taken_q[buffer] && !stale_q[buffer];
      buffer_tag[buffer]   = owner_q[buffer];
      buffer_chirp[buffer] = chirp_q[buffer];
      for (int other = 0; other < CUBE_SLOTS; other++) begin
        if ((state_q[other] == BUF_SEND) && !taken_q[other] && !stale_q[other]
            && older_q[other][buffer]) begin
          younger = 1'b1;
        end
      end
      if (buffer_ready[buffer] && !younger) begin
        buffer_oldest = CUBE_SLOT_W'(buffer);
      end
    end
  end

  assign buffer_stale = stale_q;

  // Chirps dispatched whose first channel-chirp has not arrived, counted in
  // slots; a chirp reserves its slots from its first dispatch so that chirps
  // need not wait for range output before the next is admitted
  logic                  disp_valid_q;
  sfr_tag_t              disp_tag_q;
  logic [4:0]            disp_rx_q;
  logic [RESERVED_W-1:0] reserved_q;
  logic                  disp_new_chirp;
  logic [RESERVED_W-1:0] disp_slots;
  logic [RESERVED_W-1:0] arrive_slots;
  logic                  arrival_s1;
  logic [RESERVED_W-1:0] used_slots;
  logic                  disp_live;

  assign disp_new_chirp = !disp_valid_q || (disp_tag_q != dispatch_tag) || (disp_rx_q == '0);
  assign disp_slots     = geom[dispatch_tag.slot].wide ? RESERVED_W'(2) : RESERVED_W'(1);
  assign arrival_s1     = valid_s1 && beat_s1.first && (beat_s1.hdr.rx == '0);
  assign arrive_slots   = geom_s1.wide ? RESERVED_W'(2) : RESERVED_W'(1);

  always_comb begin
    used_slots = '0;
    for (int slot = 0; slot < CUBE_SLOTS; slot++) begin
      used_slots = used_slots + RESERVED_W'(slot_used[slot]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_valid_q <= 1'b0;
      disp_tag_q   <= '0;
      disp_rx_q    <= '0;
      reserved_q   <= '0;
    end else if (purge) begin
      disp_valid_q <= 1'b0;
      disp_rx_q    <= '0;
      reserved_q   <= '0;
    end else begin
      if (dispatch) begin
        logic [4:0] rx;
        rx = disp_new_chirp ? 5'd0 : disp_rx_q;
        disp_valid_q <= 1'b1;
        disp_tag_q   <= dispatch_tag;
        disp_rx_q    <= (rx + 5'd1 >= geom[dispatch_tag.slot].num_rx) ? 5'd0 : rx + 5'd1;
      end
      reserved_q <= reserved_q + ((dispatch && disp_new_chirp) ? disp_slots : '0)
                  - ((arrival_s1 && (reserved_q != '0)) ? arrive_slots : '0);
    end
  end

  // The next channel-chirp continues the open chirp only while its frame is live
  assign disp_live = disp_valid_q && (disp_rx_q != '0)
                  && (disp_tag_q.epoch == slot_epoch[disp_tag_q.slot]);

  // Room for one more dispatch: a new chirp may need two slots
  logic room_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= 1'b0;
    end else if (purge || dispatch) begin
      room_q <= 1'b0;
    end else begin
      room_q <= disp_live || (32'(used_slots) + 32'(reserved_q) + 2 <= CUBE_SLOTS);
    end
  end

  assign head_sched_room = room_q;

  // Slot busy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_sched_busy <= '0;
    end else begin
      logic [NUM_SLOTS-1:0] busy;
      busy = '0;
      for (int buffer = 0; buffer < CUBE_SLOTS; buffer++) begin
        if ((state_q[buffer] != BUF_FREE) && !release_buffer[buffer]) begin
          busy[owner_q[buffer].slot] = 1'b1;
        end
      end
      if (in_valid) begin
        busy[in_beat.hdr.tag.slot] = 1'b1;
      end
      if (valid_s1) begin
        busy[beat_s1.hdr.tag.slot] = 1'b1;
      end
      for (int stage = 2; stage <= STAGES; stage++) begin
        if (valid_q[stage]) begin
          busy[ctl_q[stage].tag.slot] = 1'b1;
        end
      end
      if (valid_s1 && allocate_s1) begin
        busy[beat_s1.hdr.tag.slot] = 1'b1;
      end
      head_sched_busy <= busy;
    end
  end

  logic unused_ok;
  assign unused_ok = ^{beat_s1.hdr.range_log2, beat_s1.hdr.scale, ctl_q[STAGES].rx, geom_s1,
                       disp_tag_q.head};

endmodule
