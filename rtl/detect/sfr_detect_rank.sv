// Detection range order statistic

module sfr_detect_rank
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
(
  input  logic                            clk,

  input  logic                            seq_rank_valid,
  input  logic                            seq_rank_first,
  input  logic [LINE_BANKS-1:0]           seq_rank_used,
  input  logic [RANGE_PICK_W-1:0]         seq_rank_pick,
  input  sfr_line_beat_t                  seq_rank_data,
  output sfr_sum_word_t                   rank_seq_value
);

  // Keep each lane's list in an instance of its own, so that place and route can cut along lanes
  for (genvar l = 0; l < LINE_LANES; l++) begin : g_lane
    logic [LINE_BANKS-1:0][POWER_W-1:0] lane_data;

    // Take the power of each bank's cell in this lane
    for (genvar m = 0; m < LINE_BANKS; m++) begin : g_bank
      assign lane_data[m] = seq_rank_data[m][l][POWER_W-1:0];
    end

    sfr_detect_rank_lane u_lane (
      .clk            (clk),
      .seq_rank_valid (seq_rank_valid),
      .seq_rank_first (seq_rank_first),
      .seq_rank_used  (seq_rank_used),
      .seq_rank_pick  (seq_rank_pick),
      .seq_rank_data  (lane_data),
      .rank_seq_value (rank_seq_value[l])
    );
  end

endmodule
