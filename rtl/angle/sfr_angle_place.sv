// Angle engine calibration and grid placement

module sfr_angle_place
  import sfr_pkg::*;
  import sfr_angle_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                              clk,
  input  logic                              rst_n,

  input  logic                              ctrl_tbl_wr_valid,
  input  sfr_tbl_wr_t                       ctrl_tbl_wr,

  input  logic                              gather_place_valid,
  output logic                              place_gather_ready,
  input  sfr_angle_gather_t                 gather_place_desc,
  input  logic [GATHER_SLOTS-1:0]           gather_place_slot_full,
  output logic                              place_gather_release_valid,
  output logic [GATHER_SLOT_W-1:0]          place_gather_release_slot,
  output logic                              place_gather_rd_en,
  output logic [GATHER_SLOT_W-1:0]          place_gather_rd_slot,
  output logic [SLOT_BEAT_W-2:0]            place_gather_rd_even_addr,
  output logic [SLOT_BEAT_W-2:0]            place_gather_rd_odd_addr,
  output logic                              place_gather_rd_even_used,
  output logic                              place_gather_rd_odd_used,
  input  logic [AXI_DATA_W-1:0]             gather_place_rd_even,
  input  logic [AXI_DATA_W-1:0]             gather_place_rd_odd,

  output logic                              place_azimuth_valid,
  input  logic                              azimuth_place_ready,
  output sfr_angle_grid_t                   place_azimuth_grid,
  input  logic                              azimuth_place_rd_en,
  input  logic                              azimuth_place_rd_bank,
  input  logic [ROW_W-1:0]                  azimuth_place_rd_row,
  input  logic [AZ_BEAT_W-1:0]              azimuth_place_rd_beat,
  output sfr_cplx_fft_t [LANES-1:0]         place_azimuth_rd_data,
  input  logic                              azimuth_place_release_valid,
  input  logic                              azimuth_place_release_bank,
  input  sfr_ecc_ctl_t                        ctrl_place_ecc,
  output sfr_ecc_evt_t [3:0]                  place_ctrl_table_ecc,
  output sfr_ecc_evt_t [LANES-1:0]            place_ctrl_grid_ecc
);

  localparam int GRID_DEPTH = 4;
  localparam int GRID_COUNT_W = $clog2(GRID_DEPTH + 1);
  localparam int WRITE_DEPTH = 16;
  localparam int WRITE_COUNT_W = $clog2(WRITE_DEPTH + 1);
  localparam int WORD_W = 8;
  localparam int PRODUCT_W = 2 * SAMPLE_W;
  localparam int SUM_W = PRODUCT_W + 1;
  localparam int PAIR_STAGES = 6;

  typedef struct packed {
    logic                   valid0;
    logic                   valid1;
    logic                   last;
    logic                   odd0;
    logic                   odd1;
    logic [WORD_SEL_W-1:0]  pos0;
    logic [WORD_SEL_W-1:0]  pos1;
    logic                   bank;
    logic [2:0]             az_log2;
    logic [2:0]             el_log2;
  } pair_token_t;

  typedef struct packed {
    sfr_angle_item_t        item;
    logic                   has_bank;
    logic                   bank;
  } item_meta_t;

  typedef enum logic {
    PLACE_IDLE,
    PLACE_RUN
  } place_state_e;

  place_state_e                 state_q;
  logic [GATHER_SLOT_W-1:0]     slot_q;
  logic [WORD_W-1:0]            word_q;
  logic [PAIR_W-1:0]            pair_q;
  logic [PAIR_W-1:0]            pair_last_q;
  logic                         odd_last_q;
  logic [TABLE_ADDR_W-1:0]      calib_addr_q;
  logic [TABLE_ADDR_W-1:0]      geometry_addr_q;
  logic                         bank_q;
  logic [2:0]                   az_log2_q;
  logic [2:0]                   el_log2_q;
  logic                         next_bank_q;
  logic [1:0]                   bank_free_q;
  logic [GRID_COUNT_W-1:0]      items_q;
  logic [WRITE_COUNT_W-1:0]     tokens_q;

  logic                         start;
  logic                         start_ready;
  logic                         pair_issue;
  logic                         token_issue;
  pair_token_t                  token_in;
  logic [WORD_W-1:0]            word_next;
  logic [TABLE_ADDR_W-1:0]      calib_base;
  logic [TABLE_ADDR_W-1:0]      geometry_base;

  // Start an item when its data, a grid bank and room downstream are there
  assign start_ready = (items_q < GRID_COUNT_W'(GRID_DEPTH))
                       && (tokens_q < WRITE_COUNT_W'(WRITE_DEPTH))
                       && (!gather_place_desc.has_data
                           || (gather_place_slot_full[gather_place_desc.slot] && bank_free_q[next_bank_q]));
  assign start              = (state_q == PLACE_IDLE) && gather_place_valid && start_ready;
  assign place_gather_ready = start;
  assign pair_issue         = (state_q == PLACE_RUN) && (tokens_q < WRITE_COUNT_W'(WRITE_DEPTH));
  assign token_issue        = pair_issue || (start && !gather_place_desc.has_data);

  // Table bases of the item's banks
  assign calib_base    = sfr_angle_table_base(gather_place_desc.item.tag.head, gather_place_desc.bank_calib);
  assign geometry_base = sfr_angle_table_base(gather_place_desc.item.tag.head, gather_place_desc.bank_geometry);

  // Item walk, one pair of channels per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= PLACE_IDLE;
      next_bank_q <= 1'b0;
    end else begin
      case (state_q)
        PLACE_IDLE: begin
          if (start && gather_place_desc.has_data) begin
            state_q     <= PLACE_RUN;
            next_bank_q <= !next_bank_q;
          end
        end
        PLACE_RUN: begin
          if (pair_issue && (pair_q == pair_last_q)) begin
            state_q <= PLACE_IDLE;
          end
        end
        default: begin
          state_q <= PLACE_IDLE;
        end
      endcase
    end
  end

  assign word_next = word_q + WORD_W'(2);

  always_ff @(posedge clk) begin
    if (start) begin
      slot_q          <= gather_place_desc.slot;
      word_q          <= WORD_W'(gather_place_desc.word);
      pair_q          <= '0;
      pair_last_q     <= PAIR_W'((gather_place_desc.num_vc - 1'b1) >> 1);
      odd_last_q      <= gather_place_desc.num_vc[0];
      calib_addr_q    <= calib_base;
      geometry_addr_q <= geometry_base;
      bank_q          <= next_bank_q;
      az_log2_q       <= gather_place_desc.item.az_log2;
      el_log2_q       <= gather_place_desc.item.el_log2;
    end else if (pair_issue) begin
      word_q          <= word_next;
      pair_q          <= pair_q + 1'b1;
      calib_addr_q    <= calib_addr_q + 1'b1;
      geometry_addr_q <= geometry_addr_q + 1'b1;
    end
  end

  // Pair token with the word positions of both channels
  always_comb begin
    logic [WORD_W-1:0] word_b;
    word_b            = word_q + 1'b1;
    token_in          = '0;
    token_in.valid0   = pair_issue;
    token_in.valid1   = pair_issue && !((pair_q == pair_last_q) && odd_last_q);
    token_in.last     = !pair_issue || (pair_q == pair_last_q);
    token_in.odd0     = word_q[WORD_SEL_W];
    token_in.odd1     = word_b[WORD_SEL_W];
    token_in.pos0     = word_q[WORD_SEL_W-1:0];
    token_in.pos1     = word_b[WORD_SEL_W-1:0];
    token_in.bank     = bank_q;
    token_in.az_log2  = az_log2_q;
    token_in.el_log2  = el_log2_q;
  end

  assign place_gather_rd_en        = pair_issue;
  assign place_gather_rd_slot      = slot_q;
  assign place_gather_rd_odd_addr  = word_q[WORD_W-1:WORD_SEL_W+1];
  assign place_gather_rd_even_addr = (SLOT_BEAT_W - 1)'((word_q[WORD_W-1:WORD_SEL_W]
                                                         + (WORD_W - WORD_SEL_W)'(word_q[WORD_SEL_W])) >> 1);

  // Mark the beats a channel of the pair takes, the other beat may lie past the gather
  assign place_gather_rd_even_used = (token_in.valid0 && !token_in.odd0) || (token_in.valid1 && !token_in.odd1);
  assign place_gather_rd_odd_used  = (token_in.valid0 && token_in.odd0) || (token_in.valid1 && token_in.odd1);

  // The slot can be reused once its last beats have been read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_gather_release_valid <= 1'b0;
    end else begin
      place_gather_release_valid <= pair_issue && (pair_q == pair_last_q);
    end
  end

  always_ff @(posedge clk) begin
    if (pair_issue) begin
      place_gather_release_slot <= slot_q;
    end
  end

  // Calibration and geometry tables
  logic [31:0]                  calib_even;
  logic [31:0]                  calib_odd;
  logic [GEOMETRY_W-1:0]        geometry_even;
  logic [GEOMETRY_W-1:0]        geometry_odd;

  sfr_angle_tables #(
    .NUM_HEADS(NUM_HEADS)
  ) u_tables (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .ctrl_tbl_wr_valid         (ctrl_tbl_wr_valid),
    .ctrl_tbl_wr               (ctrl_tbl_wr),
    .place_table_rd_en         (pair_issue),
    .place_table_rd_odd_used   (token_in.valid1),
    .place_table_calib_addr    (calib_addr_q),
    .place_table_geometry_addr (geometry_addr_q),
    .table_place_calib_even    (calib_even),
    .table_place_calib_odd     (calib_odd),
    .table_place_geometry_even (geometry_even),
    .table_place_geometry_odd  (geometry_odd),
    .ctrl_table_ecc            (ctrl_place_ecc),
    .table_ctrl_ecc            (place_ctrl_table_ecc)
  );

  // Pair pipeline control
  logic        [PAIR_STAGES-1:0] token_valid_q;
  pair_token_t [PAIR_STAGES-1:0] token_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      token_valid_q <= '0;
    end else begin
      token_valid_q <= {token_valid_q[PAIR_STAGES-2:0], token_issue};
    end
  end

  always_ff @(posedge clk) begin
    token_q[0] <= token_in;
    for (int stage = 1; stage < PAIR_STAGES; stage++) begin
      token_q[stage] <= token_q[stage-1];
    end
  end

  // Select both channels' words from the gathered beats
  sfr_cplx16_t                  sample0_s3;
  sfr_cplx16_t                  sample1_s3;
  sfr_cplx16_t                  coef0_s3;
  sfr_cplx16_t                  coef1_s3;
  logic [GEOMETRY_W-1:0]        geometry0_s3;
  logic [GEOMETRY_W-1:0]        geometry1_s3;
  logic [AXI_DATA_W-1:0]        beat0;
  logic [AXI_DATA_W-1:0]        beat1;

  assign beat0 = token_q[1].odd0 ? gather_place_rd_odd : gather_place_rd_even;
  assign beat1 = token_q[1].odd1 ? gather_place_rd_odd : gather_place_rd_even;

  always_ff @(posedge clk) begin
    if (token_valid_q[1]) begin
      sample0_s3   <= beat0[32*token_q[1].pos0 +: 32];
      sample1_s3   <= beat1[32*token_q[1].pos1 +: 32];
      coef0_s3     <= calib_even;
      coef1_s3     <= calib_odd;
      geometry0_s3 <= geometry_even;
      geometry1_s3 <= geometry_odd;
    end
  end

  // Complex products, two register stages
  logic signed [PRODUCT_W-1:0]  product0_s4 [4];
  logic signed [PRODUCT_W-1:0]  product1_s4 [4];
  logic signed [PRODUCT_W-1:0]  product0_s5 [4];
  logic signed [PRODUCT_W-1:0]  product1_s5 [4];
  logic [GEOMETRY_W-1:0]        geometry0_s4;
  logic [GEOMETRY_W-1:0]        geometry1_s4;
  logic [GEOMETRY_W-1:0]        geometry0_s5;
  logic [GEOMETRY_W-1:0]        geometry1_s5;

  always_ff @(posedge clk) begin
    if (token_valid_q[2]) begin
      product0_s4[0] <= sample0_s3.re * coef0_s3.re;
      product0_s4[1] <= sample0_s3.im * coef0_s3.im;
      product0_s4[2] <= sample0_s3.re * coef0_s3.im;
      product0_s4[3] <= sample0_s3.im * coef0_s3.re;
      product1_s4[0] <= sample1_s3.re * coef1_s3.re;
      product1_s4[1] <= sample1_s3.im * coef1_s3.im;
      product1_s4[2] <= sample1_s3.re * coef1_s3.im;
      product1_s4[3] <= sample1_s3.im * coef1_s3.re;
      geometry0_s4   <= geometry0_s3;
      geometry1_s4   <= geometry1_s3;
    end
    if (token_valid_q[3]) begin
      product0_s5  <= product0_s4;
      product1_s5  <= product1_s4;
      geometry0_s5 <= geometry0_s4;
      geometry1_s5 <= geometry1_s4;
    end
  end

  // Sums with the rounding half folded in
  logic signed [SUM_W-1:0]      sum0_s6 [2];
  logic signed [SUM_W-1:0]      sum1_s6 [2];
  logic [GEOMETRY_W-1:0]        geometry0_s6;
  logic [GEOMETRY_W-1:0]        geometry1_s6;
  localparam logic signed [SUM_W-1:0] ROUND_HALF = SUM_W'(1) <<< (CALIB_SHIFT - 1);

  always_ff @(posedge clk) begin
    if (token_valid_q[4]) begin
      sum0_s6[0]   <= SUM_W'(product0_s5[0]) - SUM_W'(product0_s5[1]) + ROUND_HALF;
      sum0_s6[1]   <= SUM_W'(product0_s5[2]) + SUM_W'(product0_s5[3]) + ROUND_HALF;
      sum1_s6[0]   <= SUM_W'(product1_s5[0]) - SUM_W'(product1_s5[1]) + ROUND_HALF;
      sum1_s6[1]   <= SUM_W'(product1_s5[2]) + SUM_W'(product1_s5[3]) + ROUND_HALF;
      geometry0_s6 <= geometry0_s5;
      geometry1_s6 <= geometry1_s5;
    end
  end

  // Shift, saturate and decode the grid position
  function automatic logic signed [FFT_DATA_W-1:0] calib_round(input logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] shifted;
    shifted = sum >>> CALIB_SHIFT;
    if (shifted > SUM_W'((1 << (FFT_DATA_W - 1)) - 1)) begin
      return FFT_DATA_W'((1 << (FFT_DATA_W - 1)) - 1);
    end
    if (shifted < -SUM_W'(1 << (FFT_DATA_W - 1))) begin
      return FFT_DATA_W'(1 << (FFT_DATA_W - 1));
    end
    return shifted[FFT_DATA_W-1:0];
  endfunction

  function automatic logic in_grid(input logic [GEOMETRY_W-1:0] geometry, input logic [2:0] az_log2,
                                   input logic [2:0] el_log2);
    logic [EL_W-1:0] el;
    logic [AZ_W-1:0] az;
    el = geometry[AZ_W+:EL_W];
    az = geometry[AZ_W-1:0];
    return geometry[GEOMETRY_W-1] && ((el >> el_log2) == '0) && ((az >> az_log2) == '0);
  endfunction

  sfr_angle_grid_write_t write_in;

  pair_token_t token;

  assign token = token_q[PAIR_STAGES-1];

  always_comb begin
    write_in             = '0;
    write_in.place0      = token.valid0 && in_grid(geometry0_s6, token.az_log2, token.el_log2);
    write_in.el0         = geometry0_s6[AZ_W+:EL_W];
    write_in.az0         = geometry0_s6[AZ_W-1:0];
    write_in.value0.re   = calib_round(sum0_s6[0]);
    write_in.value0.im   = calib_round(sum0_s6[1]);
    write_in.place1      = token.valid1 && in_grid(geometry1_s6, token.az_log2, token.el_log2);
    write_in.el1         = geometry1_s6[AZ_W+:EL_W];
    write_in.az1         = geometry1_s6[AZ_W-1:0];
    write_in.value1.re   = calib_round(sum1_s6[0]);
    write_in.value1.im   = calib_round(sum1_s6[1]);
    write_in.last        = token.last;
    write_in.bank        = token.bank;
  end

  sfr_angle_grid_write_t                  write_s7;
  logic                         write_valid_s7;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_s7 <= 1'b0;
    end else begin
      write_valid_s7 <= token_valid_q[PAIR_STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (token_valid_q[PAIR_STAGES-1]) begin
      write_s7 <= write_in;
    end
  end

  // Write queue absorbs the extra cycle of a lane conflict
  logic                         write_valid;
  logic                         write_pop;
  logic                         write_in_ready;
  sfr_angle_grid_write_t                  write_head;
  logic [WRITE_COUNT_W-1:0]     write_count;
  logic                         first_done_q;
  logic                         conflict;
  logic                         do_write0;
  logic                         do_write1;

  sfr_fifo #(
    .T     (sfr_angle_grid_write_t),
    .DEPTH (WRITE_DEPTH)
  ) u_write_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (write_valid_s7),
    .in_ready  (write_in_ready),
    .in_data   (write_s7),
    .out_valid (write_valid),
    .out_ready (write_pop),
    .out_data  (write_head),
    .count     (write_count)
  );

  assign conflict  = write_head.place0 && write_head.place1
                     && (write_head.az0[1:0] == write_head.az1[1:0]);
  assign do_write0 = write_valid && write_head.place0 && !first_done_q;
  assign do_write1 = write_valid && write_head.place1 && !(conflict && !first_done_q);
  assign write_pop = write_valid && !(conflict && !first_done_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_done_q <= 1'b0;
    end else if (write_valid) begin
      first_done_q <= conflict && !first_done_q;
    end
  end

  // Token credit covers the pipeline and the write queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tokens_q <= '0;
    end else begin
      tokens_q <= tokens_q + WRITE_COUNT_W'(token_issue) - WRITE_COUNT_W'(write_pop);
    end
  end

  // Grid lanes and occupancy
  logic [EL_FFT_MAX-1:0] rows_next;
  logic                  clear_bank;

  assign clear_bank = start && gather_place_desc.has_data;

  sfr_angle_grid u_grid (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .place_grid_clear      (clear_bank),
    .place_grid_clear_bank (next_bank_q),
    .place_grid_write0     (do_write0),
    .place_grid_write1     (do_write1),
    .place_grid_write      (write_head),
    .grid_place_rows       (rows_next),
    .azimuth_grid_rd_en    (azimuth_place_rd_en),
    .azimuth_grid_rd_bank  (azimuth_place_rd_bank),
    .azimuth_grid_rd_row   (azimuth_place_rd_row),
    .azimuth_grid_rd_beat  (azimuth_place_rd_beat),
    .grid_azimuth_rd_data  (place_azimuth_rd_data),
    .ctrl_grid_ecc         (ctrl_place_ecc),
    .grid_ctrl_ecc         (place_ctrl_grid_ecc)
  );

  // Bank ownership between placement and the azimuth feeder
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_free_q <= 2'b11;
    end else begin
      if (clear_bank) begin
        bank_free_q[next_bank_q] <= 1'b0;
      end
      if (azimuth_place_release_valid) begin
        bank_free_q[azimuth_place_release_bank] <= 1'b1;
      end
    end
  end

  // Item order through the pipeline
  item_meta_t                   meta_in;
  item_meta_t                   meta_head;
  logic                         meta_in_ready;
  logic                         meta_valid;
  logic                         meta_pop;
  logic [GRID_COUNT_W-1:0]      meta_count;

  assign meta_in.item     = gather_place_desc.item;
  assign meta_in.has_bank = gather_place_desc.has_data;
  assign meta_in.bank     = next_bank_q;
  assign meta_pop         = write_pop && write_head.last;

  sfr_fifo #(
    .T     (item_meta_t),
    .DEPTH (GRID_DEPTH)
  ) u_meta_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (start),
    .in_ready  (meta_in_ready),
    .in_data   (meta_in),
    .out_valid (meta_valid),
    .out_ready (meta_pop),
    .out_data  (meta_head),
    .count     (meta_count)
  );

  // Placed items towards the feeder
  sfr_angle_grid_t              grid_in;
  logic                         grid_in_ready;
  logic [GRID_COUNT_W-1:0]      grid_count;

  assign grid_in.item     = meta_head.item;
  assign grid_in.has_bank = meta_head.has_bank;
  assign grid_in.bank     = meta_head.bank;
  assign grid_in.rows     = meta_head.has_bank ? rows_next : '0;

  // Write cycles of the item, two for a pair that shares a lane, counted for its hold time
  logic [PLACE_CYCLES_W-1:0] place_cycles_q;
  logic                      place_work;

  assign place_work           = write_valid && meta_head.has_bank;
  assign grid_in.place_cycles = place_cycles_q + PLACE_CYCLES_W'(place_work);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      place_cycles_q <= '0;
    end else if (meta_pop) begin
      place_cycles_q <= '0;
    end else if (place_work) begin
      place_cycles_q <= place_cycles_q + 1'b1;
    end
  end

  sfr_fifo #(
    .T     (sfr_angle_grid_t),
    .DEPTH (GRID_DEPTH)
  ) u_grid_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (meta_pop),
    .in_ready  (grid_in_ready),
    .in_data   (grid_in),
    .out_valid (place_azimuth_valid),
    .out_ready (azimuth_place_ready),
    .out_data  (place_azimuth_grid),
    .count     (grid_count)
  );

  // Item credit covers the pipeline and both queues
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      items_q <= '0;
    end else begin
      items_q <= items_q + GRID_COUNT_W'(start)
                 - GRID_COUNT_W'(place_azimuth_valid && azimuth_place_ready);
    end
  end

  logic unused_ok;
  assign unused_ok = ^{meta_in_ready, meta_valid, meta_count, grid_in_ready, grid_count,
                       write_in_ready, write_count, token.odd0, token.odd1, token.pos0, token.pos1};

endmodule
