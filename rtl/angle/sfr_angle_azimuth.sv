// Angle engine azimuth transform and peak

module sfr_angle_azimuth
  import sfr_pkg::*;
  import sfr_angle_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,

  input  logic                              place_azimuth_valid,
  output logic                              azimuth_place_ready,
  input  sfr_angle_grid_t                   place_azimuth_grid,
  output logic                              azimuth_place_rd_en,
  output logic                              azimuth_place_rd_bank,
  output logic [ROW_W-1:0]                  azimuth_place_rd_row,
  output logic [AZ_BEAT_W-1:0]              azimuth_place_rd_beat,
  input  sfr_cplx_fft_t [LANES-1:0]         place_azimuth_rd_data,
  output logic                              azimuth_place_release_valid,
  output logic                              azimuth_place_release_bank,

  input  logic                              top_azimuth_credit,
  output logic                              azimuth_top_start,

  output logic                              azimuth_elevation_valid,
  input  logic                              elevation_azimuth_ready,
  output sfr_angle_az_t                     azimuth_elevation_job,
  input  logic                              elevation_azimuth_spectrum_rd_en,
  input  logic [SPECTRUM_ADDR_W-1:0]        elevation_azimuth_spectrum_rd_addr,
  output sfr_cplx_fft_t [LANES-1:0]         azimuth_elevation_spectrum,
  input  logic                              elevation_azimuth_final_rd_en,
  input  logic [FINAL_ADDR_W-1:0]           elevation_azimuth_final_rd_addr,
  output logic [LANES-1:0][AZ_POWER_W-1:0]  azimuth_elevation_final,
  input  logic                              elevation_azimuth_release_valid,
  input  logic                              elevation_azimuth_release_pbank,
  input  sfr_ecc_ctl_t                        ctrl_azimuth_ecc,
  output sfr_ecc_evt_t [1:0]                  azimuth_ctrl_ecc,
  output sfr_ecc_evt_t [AZ_LOG2_MAX-3:0]      azimuth_ctrl_fft_ecc
);

  localparam int DUMMY_LOG2 = 2;
  localparam int QUEUE_DEPTH = OUT_DEPTH;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int TRACK_STAGES = POWER_LATENCY + 4;

  typedef struct packed {
    logic                   dummy;
    logic                   pbank;
    logic                   first_row;
    logic                   last_row;
    logic [ROW_W-1:0]       row;
    logic [2:0]             az_log2;
  } fft_tag_t;

  localparam int TAG_W = $bits(fft_tag_t);

  typedef struct packed {
    logic                   first;
    logic                   last;
    logic [3:0]             size_log2;
    logic [AZ_LOG2_MAX-1:0] scale;
    fft_tag_t               tag;
  } feed_t;

  typedef struct packed {
    sfr_angle_item_t        item;
    logic                   has_rows;
    logic                   pbank;
    logic [EL_FFT_MAX-1:0]  rows;
  } side_t;

  typedef struct packed {
    fft_tag_t               tag;
    logic                   row_last;
    logic [AZ_BEAT_W-1:0]   beat;
    logic [AZ_LOG2_MAX-1:0] fft_sat;
    logic                   round_sat;
  } track_t;

  typedef struct packed {
    logic [AZ_POWER_W-1:0]  power;
    logic [AZ_W-1:0]        index;
  } candidate_t;

  // Larger power wins, the lower bin on a tie
  function automatic logic better(input candidate_t challenger, input candidate_t holder);
    return (challenger.power > holder.power)
           || ((challenger.power == holder.power) && (challenger.index < holder.index));
  endfunction

  // Feeder state
  logic                         cur_valid_q;
  logic                         cur_dummy_q;
  logic                         cur_has_bank_q;
  logic                         cur_bank_q;
  logic                         cur_pbank_q;
  logic [EL_FFT_MAX-1:0]        rows_left_q;
  logic [ROW_W-1:0]             row_q;
  logic                         first_row_q;
  logic [AZ_BEAT_W-1:0]         beat_q;
  logic [AZ_BEAT_W-1:0]         beat_last_q;
  logic [2:0]                   az_log2_q;
  logic [AZ_LOG2_MAX-1:0]       az_scale_q;
  logic                         next_pbank_q;
  logic [1:0]                   pbank_free_q;

  logic                         row_done;
  logic                         cell_done;
  logic                         load;
  logic                         grid_has_rows;
  logic [ROW_W-1:0]             grid_first_row;
  logic [ROW_W-1:0]             next_row;

  assign grid_has_rows  = place_azimuth_grid.rows != '0;
  assign grid_first_row = sfr_angle_first_row(place_azimuth_grid.rows);
  assign next_row       = sfr_angle_first_row(rows_left_q);
  assign row_done       = cur_valid_q && (beat_q == beat_last_q);
  assign cell_done      = row_done && (rows_left_q == '0);
  assign load           = (!cur_valid_q || cell_done) && place_azimuth_valid && top_azimuth_credit
                          && (!grid_has_rows || pbank_free_q[next_pbank_q]);

  assign azimuth_place_ready = load;
  assign azimuth_top_start   = load;

  // Rows back to back, and the next item directly behind the last row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_valid_q  <= 1'b0;
      next_pbank_q <= 1'b0;
    end else begin
      if (load) begin
        cur_valid_q <= 1'b1;
        if (grid_has_rows) begin
          next_pbank_q <= !next_pbank_q;
        end
      end else if (cell_done) begin
        cur_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cur_dummy_q    <= !grid_has_rows;
      cur_has_bank_q <= place_azimuth_grid.has_bank;
      cur_bank_q     <= place_azimuth_grid.bank;
      cur_pbank_q    <= next_pbank_q;
      row_q          <= grid_first_row;
      rows_left_q    <= place_azimuth_grid.rows & ~(EL_FFT_MAX'(1) << grid_first_row);
      first_row_q    <= 1'b1;
      beat_q         <= '0;
      beat_last_q    <= grid_has_rows ? AZ_BEAT_W'((1 << (place_azimuth_grid.item.az_log2 - 3'd2)) - 1) : '0;
      az_log2_q      <= place_azimuth_grid.item.az_log2;
      az_scale_q     <= place_azimuth_grid.item.az_scale;
    end else if (row_done) begin
      row_q       <= next_row;
      rows_left_q <= rows_left_q & ~(EL_FFT_MAX'(1) << next_row);
      first_row_q <= 1'b0;
      beat_q      <= '0;
    end else if (cur_valid_q) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // Grid bank back to placement after its last read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      azimuth_place_release_valid <= 1'b0;
    end else begin
      azimuth_place_release_valid <= cell_done && cur_has_bank_q;
    end
  end

  always_ff @(posedge clk) begin
    if (cell_done) begin
      azimuth_place_release_bank <= cur_bank_q;
    end
  end

  assign azimuth_place_rd_en   = cur_valid_q && !cur_dummy_q;
  assign azimuth_place_rd_bank = cur_bank_q;
  assign azimuth_place_rd_row  = row_q;
  assign azimuth_place_rd_beat = beat_q;

  // Spectrum banks between this stage and elevation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pbank_free_q <= 2'b11;
    end else begin
      if (load && grid_has_rows) begin
        pbank_free_q[next_pbank_q] <= 1'b0;
      end
      if (elevation_azimuth_release_valid) begin
        pbank_free_q[elevation_azimuth_release_pbank] <= 1'b1;
      end
    end
  end

  // Item fields wait here while the rows are transformed
  side_t                        side_in;
  side_t                        side_head;
  logic                         side_in_ready;
  logic                         side_valid;
  logic                         side_pop;
  logic [QUEUE_COUNT_W-1:0]     side_count;

  assign side_in.item     = place_azimuth_grid.item;
  assign side_in.has_rows = grid_has_rows;
  assign side_in.pbank    = next_pbank_q;
  assign side_in.rows     = place_azimuth_grid.rows;

  sfr_fifo #(
    .T     (side_t),
    .DEPTH (QUEUE_DEPTH)
  ) u_side_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (load),
    .in_ready  (side_in_ready),
    .in_data   (side_in),
    .out_valid (side_valid),
    .out_ready (side_pop),
    .out_data  (side_head),
    .count     (side_count)
  );

  // Feed beats line up with the grid read data
  feed_t                        feed_in;
  feed_t                        feed_s1;
  feed_t                        feed_s2;
  logic                         feed_valid_s1;
  logic                         feed_valid_s2;

  always_comb begin
    feed_in               = '0;
    feed_in.first         = (beat_q == '0);
    feed_in.last          = (beat_q == beat_last_q);
    feed_in.size_log2     = cur_dummy_q ? 4'(DUMMY_LOG2) : 4'(az_log2_q);
    feed_in.scale         = cur_dummy_q ? '0 : az_scale_q;
    feed_in.tag.dummy     = cur_dummy_q;
    feed_in.tag.pbank     = cur_pbank_q;
    feed_in.tag.first_row = first_row_q;
    feed_in.tag.last_row  = (rows_left_q == '0);
    feed_in.tag.row       = row_q;
    feed_in.tag.az_log2   = az_log2_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_valid_s1 <= 1'b0;
      feed_valid_s2 <= 1'b0;
    end else begin
      feed_valid_s1 <= cur_valid_q;
      feed_valid_s2 <= feed_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (cur_valid_q) begin
      feed_s1 <= feed_in;
    end
    if (feed_valid_s1) begin
      feed_s2 <= feed_s1;
    end
  end

  // Azimuth FFT
  logic                         fft_out_valid;
  logic                         fft_out_first;
  logic                         fft_out_last;
  fft_tag_t                     fft_out_tag;
  sfr_cplx_fft_t [LANES-1:0]    fft_out_data;
  logic [AZ_LOG2_MAX-1:0]       fft_out_sat;
  sfr_cplx_fft_t [LANES-1:0]    fft_in_data;

  assign fft_in_data = feed_s2.tag.dummy ? '0 : place_azimuth_rd_data;

  sfr_fft #(
    .MAX_LOG2 (AZ_LOG2_MAX),
    .TAG_W    (TAG_W)
  ) u_fft (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (feed_valid_s2),
    .in_first     (feed_s2.first),
    .in_last      (feed_s2.last),
    .in_log2      (feed_s2.size_log2),
    .in_scale     (feed_s2.scale),
    .in_tag       (feed_s2.tag),
    .in_data      (fft_in_data),
    .out_valid    (fft_out_valid),
    .out_first    (fft_out_first),
    .out_last     (fft_out_last),
    .out_tag      (fft_out_tag),
    .out_data     (fft_out_data),
    .out_sat      (fft_out_sat),
    .ctrl_fft_ecc (ctrl_azimuth_ecc),
    .fft_ctrl_ecc (azimuth_ctrl_fft_ecc)
  );

  // Output beat count and stage flags of the item
  logic [AZ_BEAT_W-1:0]         out_beat_q;
  logic [AZ_LOG2_MAX-1:0]       fft_sat_q;
  logic [AZ_LOG2_MAX-1:0]       fft_sat_cell;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat_q <= '0;
    end else if (fft_out_valid) begin
      out_beat_q <= fft_out_last ? '0 : out_beat_q + 1'b1;
    end
  end

  assign fft_sat_cell = (fft_out_tag.first_row ? '0 : fft_sat_q) | (fft_out_tag.dummy ? '0 : fft_out_sat);

  always_ff @(posedge clk) begin
    if (fft_out_valid && fft_out_last) begin
      fft_sat_q <= fft_sat_cell;
    end
  end

  // Row spectra for the elevation input
  sfr_ecc_flip_t spectrum_inject;
  logic [1:0] spectrum_ecc;

  sfr_ecc_flip_t final_inject;
  logic [1:0] final_ecc;


  sfr_ram_1r1w #(
    .WIDTH        (LANES * 2 * FFT_DATA_W),
    .DEPTH        (1 << SPECTRUM_ADDR_W),
    .READ_LATENCY (2)
  ) u_spectrum (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (fft_out_valid && !fft_out_tag.dummy),
    .wr_addr         ({fft_out_tag.pbank, fft_out_tag.row, out_beat_q}),
    .wr_data         (fft_out_data),
    .rd_en           (elevation_azimuth_spectrum_rd_en),
    .rd_addr         (elevation_azimuth_spectrum_rd_addr),
    .rd_data         (azimuth_elevation_spectrum),
    .ecc_inject      (spectrum_inject),
    .ecc_corrected   (spectrum_ecc[0]),
    .ecc_uncorrected (spectrum_ecc[1])
  );

  sfr_ram_ecc_tap #(
    .DEPTH        (1 << SPECTRUM_ADDR_W),
    .READ_LATENCY (2),
    .RAM_INDEX    (ECC_RAM_ANGLE_GRID)
  ) u_spectrum_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_azimuth_ecc),
    .wr_en               (fft_out_valid && !fft_out_tag.dummy),
    .wr_addr             ({fft_out_tag.pbank, fft_out_tag.row, out_beat_q}),
    .rd_en               (elevation_azimuth_spectrum_rd_en),
    .rd_addr             (elevation_azimuth_spectrum_rd_addr),
    .rd_written          (1'b1),
    .tap_ram_inject      (spectrum_inject),
    .ram_tap_corrected   (spectrum_ecc[0]),
    .ram_tap_uncorrected (spectrum_ecc[1]),
    .tap_ctrl_event      (azimuth_ctrl_ecc[0])
  );

  // Rounded power per lane
  logic [LANES-1:0][EL_POWER_W-1:0] lane_power;
  logic [LANES-1:0]                 lane_sat;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_power
    sfr_angle_power u_power (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (fft_out_valid),
      .in_data   (fft_out_data[lane]),
      .out_power (lane_power[lane]),
      .out_sat   (lane_sat[lane])
    );
  end

  // Beat tracking alongside the power pipeline
  track_t                       track_in;
  logic [TRACK_STAGES-1:0]      track_valid_q;
  track_t                       track_q [TRACK_STAGES];
  logic                         round_sat_cell;

  always_comb begin
    track_in           = '0;
    track_in.tag       = fft_out_tag;
    track_in.row_last  = fft_out_last;
    track_in.beat      = out_beat_q;
    track_in.fft_sat   = fft_sat_cell;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q <= '0;
    end else begin
      track_valid_q <= {track_valid_q[TRACK_STAGES-2:0], fft_out_valid};
    end
  end

  always_ff @(posedge clk) begin
    track_q[0] <= track_in;
    for (int stage = 1; stage < TRACK_STAGES; stage++) begin
      track_q[stage] <= track_q[stage-1];
    end
    if (track_valid_q[POWER_LATENCY-1]) begin
      track_q[POWER_LATENCY].round_sat <= round_sat_cell;
    end
  end

  // Row power sum; the first row loads the accumulator
  localparam int ACC = POWER_LATENCY - 1;
  logic [AZ_BEATS-1:0][LANES-1:0][AZ_POWER_W-1:0] sum_q;
  logic [LANES-1:0][AZ_POWER_W-1:0]               sum_next;
  logic [LANES-1:0][AZ_POWER_W-1:0]               sum_s5;
  logic                                           round_sat_q;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      sum_next[lane] = AZ_POWER_W'(lane_power[lane]);
      if (!track_q[ACC].tag.first_row) begin
        sum_next[lane] = sum_next[lane] + sum_q[track_q[ACC].beat][lane];
      end
    end
  end

  assign round_sat_cell = ((track_q[ACC].tag.first_row && (track_q[ACC].beat == '0)) ? 1'b0 : round_sat_q)
                          | (!track_q[ACC].tag.dummy && (lane_sat != '0));

  always_ff @(posedge clk) begin
    if (track_valid_q[ACC]) begin
      sum_q[track_q[ACC].beat] <= sum_next;
      sum_s5                   <= sum_next;
      round_sat_q              <= round_sat_cell;
    end
  end

  // Final sums of the last row, kept for the neighbour reads
  sfr_ram_1r1w #(
    .WIDTH        (LANES * AZ_POWER_W),
    .DEPTH        (1 << FINAL_ADDR_W),
    .READ_LATENCY (2)
  ) u_final (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (track_valid_q[ACC+1] && track_q[ACC+1].tag.last_row && !track_q[ACC+1].tag.dummy),
    .wr_addr         ({track_q[ACC+1].tag.pbank, track_q[ACC+1].beat}),
    .wr_data         (sum_s5),
    .rd_en           (elevation_azimuth_final_rd_en),
    .rd_addr         (elevation_azimuth_final_rd_addr),
    .rd_data         (azimuth_elevation_final),
    .ecc_inject      (final_inject),
    .ecc_corrected   (final_ecc[0]),
    .ecc_uncorrected (final_ecc[1])
  );

  sfr_ram_ecc_tap #(
    .DEPTH        (1 << FINAL_ADDR_W),
    .READ_LATENCY (2),
    .RAM_INDEX    (ECC_RAM_ANGLE_GRID)
  ) u_final_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_azimuth_ecc),
    .wr_en               (track_valid_q[ACC+1] && track_q[ACC+1].tag.last_row && !track_q[ACC+1].tag.dummy),
    .wr_addr             ({track_q[ACC+1].tag.pbank, track_q[ACC+1].beat}),
    .rd_en               (elevation_azimuth_final_rd_en),
    .rd_addr             (elevation_azimuth_final_rd_addr),
    .rd_written          (1'b1),
    .tap_ram_inject      (final_inject),
    .ram_tap_corrected   (final_ecc[0]),
    .ram_tap_uncorrected (final_ecc[1]),
    .tap_ctrl_event      (azimuth_ctrl_ecc[1])
  );

  // Running peak over the last row: lane pairs, then the beat, then the item
  candidate_t [1:0]             pair_best_s6;
  candidate_t                   beat_best_s7;
  candidate_t                   peak_q;
  candidate_t [LANES-1:0]       lane_candidate;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_candidate[lane].power = sum_s5[lane];
      lane_candidate[lane].index = sfr_angle_bitrev(AZ_W'({track_q[ACC+1].beat, 2'(lane)}),
                                                    track_q[ACC+1].tag.az_log2);
    end
  end

  always_ff @(posedge clk) begin
    if (track_valid_q[ACC+1]) begin
      pair_best_s6[0] <= better(lane_candidate[1], lane_candidate[0]) ? lane_candidate[1] : lane_candidate[0];
      pair_best_s6[1] <= better(lane_candidate[3], lane_candidate[2]) ? lane_candidate[3] : lane_candidate[2];
    end
    if (track_valid_q[ACC+2]) begin
      beat_best_s7 <= better(pair_best_s6[1], pair_best_s6[0]) ? pair_best_s6[1] : pair_best_s6[0];
    end
    if (track_valid_q[ACC+3]) begin
      if ((track_q[ACC+3].beat == '0) || better(beat_best_s7, peak_q)) begin
        peak_q <= beat_best_s7;
      end
    end
  end

  // Hand the item to elevation after its last beat
  localparam int DONE = ACC + 4;
  logic                         done;
  logic                         job_in_ready;
  sfr_angle_az_t                job_in;
  logic [QUEUE_COUNT_W-1:0]     job_count;

  assign done     = track_valid_q[DONE] && track_q[DONE].tag.last_row && track_q[DONE].row_last;
  assign side_pop = done;

  always_comb begin
    job_in                = '0;
    job_in.item           = side_head.item;
    job_in.has_rows       = side_head.has_rows;
    job_in.pbank          = side_head.pbank;
    job_in.rows           = side_head.rows;
    job_in.peak           = track_q[DONE].tag.dummy ? '0 : peak_q.index;
    job_in.power          = track_q[DONE].tag.dummy ? '0 : peak_q.power;
    job_in.sat            = '0;
    job_in.sat[SAT_AZ_LSB+:AZ_LOG2_MAX] = track_q[DONE].fft_sat;
    job_in.sat[SAT_ROUND_BIT]           = track_q[DONE].round_sat;
  end

  sfr_fifo #(
    .T     (sfr_angle_az_t),
    .DEPTH (QUEUE_DEPTH)
  ) u_job_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (done),
    .in_ready  (job_in_ready),
    .in_data   (job_in),
    .out_valid (azimuth_elevation_valid),
    .out_ready (elevation_azimuth_ready),
    .out_data  (azimuth_elevation_job),
    .count     (job_count)
  );

  logic unused_ok;
  assign unused_ok = ^{side_in_ready, side_valid, side_count, job_in_ready, job_count, fft_out_first,
                       place_azimuth_grid.place_cycles};

endmodule
