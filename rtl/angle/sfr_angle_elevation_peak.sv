// Angle engine elevation power and peak

module sfr_angle_elevation_peak
  import sfr_pkg::*;
  import sfr_angle_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,

  input  logic                              fft_peak_valid,
  input  logic                              fft_peak_last,
  input  logic                              fft_peak_bypass,
  input  logic [2:0]                        fft_peak_el_log2,
  input  sfr_cplx_fft_t [LANES-1:0]         fft_peak_data,
  input  logic [EL_LOG2_MAX-1:0]            fft_peak_sat,

  input  sfr_angle_item_t                   side_peak_item,
  input  logic [AZ_W-1:0]                   side_peak_az_peak,
  input  logic [AZ_POWER_W-1:0]             side_peak_az_minus,
  input  logic [AZ_POWER_W-1:0]             side_peak_az_center,
  input  logic [AZ_POWER_W-1:0]             side_peak_az_plus,
  input  logic [SAT_W-1:0]                  side_peak_sat,
  output logic                              peak_side_pop,

  output logic                              elevation_interp_valid,
  output sfr_angle_peak_t                   elevation_interp_peak
);

  localparam int TRACK_STAGES = POWER_LATENCY + 5;

  typedef struct packed {
    logic                   bypass;
    logic [2:0]             el_log2;
    logic                   last;
    logic [EL_BEAT_W-1:0]   beat;
    logic [EL_LOG2_MAX-1:0] fft_sat;
    logic                   round_sat;
    logic                   snap;
  } track_t;

  typedef struct packed {
    logic                   valid;
    logic [EL_POWER_W-1:0]  power;
    logic [EL_W-1:0]        index;
  } candidate_t;

  // Larger power wins, the lower bin on a tie, an empty lane never
  function automatic logic better(input candidate_t challenger, input candidate_t holder);
    if (!challenger.valid) begin
      return 1'b0;
    end
    if (!holder.valid) begin
      return 1'b1;
    end
    return (challenger.power > holder.power)
           || ((challenger.power == holder.power) && (challenger.index < holder.index));
  endfunction

  // Output beats
  logic [EL_BEAT_W-1:0] out_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_beat_q <= '0;
    end else if (fft_peak_valid) begin
      out_beat_q <= fft_peak_last ? '0 : out_beat_q + 1'b1;
    end
  end

  logic [LANES-1:0][EL_POWER_W-1:0] lane_power;
  logic [LANES-1:0]                 lane_sat;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_power
    sfr_angle_power u_power (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (fft_peak_valid),
      .in_data   (fft_peak_data[lane]),
      .out_power (lane_power[lane]),
      .out_sat   (lane_sat[lane])
    );
  end

  // Beat tracking alongside the power pipeline
  localparam int ACC = POWER_LATENCY - 1;
  track_t                       track_in;
  logic [TRACK_STAGES-1:0]      track_valid_q;
  track_t                       track_q [TRACK_STAGES];
  logic                         round_sat_q;
  logic                         round_sat_cell;
  logic                         snap_q;

  always_comb begin
    track_in          = '0;
    track_in.bypass   = fft_peak_bypass;
    track_in.el_log2  = fft_peak_el_log2;
    track_in.last     = fft_peak_last;
    track_in.beat     = out_beat_q;
    track_in.fft_sat  = fft_peak_sat;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_valid_q <= '0;
    end else begin
      track_valid_q <= {track_valid_q[TRACK_STAGES-2:0], fft_peak_valid};
    end
  end

  assign round_sat_cell = ((track_q[ACC].beat == '0) ? 1'b0 : round_sat_q) | (lane_sat != '0);

  always_ff @(posedge clk) begin
    track_q[0] <= track_in;
    for (int stage = 1; stage < TRACK_STAGES; stage++) begin
      track_q[stage] <= track_q[stage-1];
    end
    if (track_valid_q[ACC]) begin
      track_q[ACC+1].round_sat <= round_sat_cell;
      track_q[ACC+1].snap      <= snap_q;
      round_sat_q              <= round_sat_cell;
    end
  end

  // Column powers by bin, two snapshots so that a lookup outlives the next item
  candidate_t [LANES-1:0]                      lane_candidate;
  logic [EL_FFT_MAX-1:0][EL_POWER_W-1:0]       column_power_q;
  logic [EL_FFT_MAX-1:0][EL_POWER_W-1:0]       column_power_next;
  logic [1:0][EL_FFT_MAX-1:0][EL_POWER_W-1:0]  snapshot_q;

  always_comb begin
    logic [2:0] size_log2;
    size_log2 = track_q[ACC].el_log2;
    for (int lane = 0; lane < LANES; lane++) begin
      lane_candidate[lane].power = lane_power[lane];
      if (track_q[ACC].bypass) begin
        lane_candidate[lane].index = EL_W'(lane);
        lane_candidate[lane].valid = (lane == 0) || ((lane == 1) && (size_log2 != 3'd0));
      end else begin
        lane_candidate[lane].index = EL_W'(sfr_angle_bitrev(AZ_W'({track_q[ACC].beat, 2'(lane)}), size_log2));
        lane_candidate[lane].valid = 1'b1;
      end
    end
    column_power_next = (track_q[ACC].beat == '0) ? '0 : column_power_q;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_candidate[lane].valid) begin
        column_power_next[lane_candidate[lane].index] = lane_power[lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_q <= 1'b0;
    end else if (track_valid_q[ACC] && track_q[ACC].last) begin
      snap_q <= !snap_q;
    end
  end

  always_ff @(posedge clk) begin
    if (track_valid_q[ACC]) begin
      column_power_q <= column_power_next;
      if (track_q[ACC].last) begin
        snapshot_q[snap_q] <= column_power_next;
      end
    end
  end

  // Running peak: lane pairs, then the beat, then the item
  candidate_t [1:0]             pair_best_s5;
  candidate_t                   beat_best_s6;
  candidate_t                   peak_q;

  always_ff @(posedge clk) begin
    if (track_valid_q[ACC]) begin
      pair_best_s5[0] <= better(lane_candidate[1], lane_candidate[0]) ? lane_candidate[1] : lane_candidate[0];
      pair_best_s5[1] <= better(lane_candidate[3], lane_candidate[2]) ? lane_candidate[3] : lane_candidate[2];
    end
    if (track_valid_q[ACC+1]) begin
      beat_best_s6 <= better(pair_best_s5[1], pair_best_s5[0]) ? pair_best_s5[1] : pair_best_s5[0];
    end
    if (track_valid_q[ACC+2]) begin
      if ((track_q[ACC+2].beat == '0) || better(beat_best_s6, peak_q)) begin
        peak_q <= beat_best_s6;
      end
    end
  end

  // Neighbours from the item's snapshot
  localparam int LOOK = ACC + 3;
  localparam int DONE = ACC + 4;
  logic [EL_W-1:0]              el_mask;
  logic [EL_W-1:0]              peak_s8;
  logic [EL_POWER_W-1:0]        center_s8;
  logic [EL_POWER_W-1:0]        minus_s8;
  logic [EL_POWER_W-1:0]        plus_s8;

  assign el_mask = EL_W'((1 << track_q[LOOK].el_log2) - 1);

  always_ff @(posedge clk) begin
    if (track_valid_q[LOOK]) begin
      peak_s8   <= peak_q.index;
      center_s8 <= peak_q.power;
      minus_s8  <= snapshot_q[track_q[LOOK].snap][(peak_q.index - 1'b1) & el_mask];
      plus_s8   <= snapshot_q[track_q[LOOK].snap][(peak_q.index + 1'b1) & el_mask];
    end
  end

  // Join with the item fields
  logic done;

  assign done          = track_valid_q[DONE] && track_q[DONE].last;
  assign peak_side_pop = done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elevation_interp_valid <= 1'b0;
    end else begin
      elevation_interp_valid <= done;
    end
  end

  always_ff @(posedge clk) begin
    if (done) begin
      elevation_interp_peak.item      <= side_peak_item;
      elevation_interp_peak.az_peak   <= side_peak_az_peak;
      elevation_interp_peak.az_minus  <= side_peak_az_minus;
      elevation_interp_peak.az_center <= side_peak_az_center;
      elevation_interp_peak.az_plus   <= side_peak_az_plus;
      elevation_interp_peak.el_peak   <= peak_s8;
      elevation_interp_peak.el_minus  <= AZ_POWER_W'(minus_s8);
      elevation_interp_peak.el_center <= AZ_POWER_W'(center_s8);
      elevation_interp_peak.el_plus   <= AZ_POWER_W'(plus_s8);
      elevation_interp_peak.sat       <= side_peak_sat
                                         | (SAT_W'(track_q[DONE].fft_sat) << SAT_EL_LSB)
                                         | (SAT_W'(track_q[DONE].round_sat) << SAT_ROUND_BIT);
    end
  end

endmodule
