// Detection range order statistic assertions

module sfr_detect_rank_checker
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
(
  input logic                    clk,
  input logic                    rst_n,
  input logic                    rank_valid,
  input logic                    rank_result,
  input logic [LINE_BANKS-1:0]   rank_used,
  input logic [RANGE_PICK_W-1:0] rank_pick,
  input sfr_detect_os_word_t     os_base,
  input sfr_detect_os_word_t     os_next
);

  default clocking cb @(posedge clk);
  endclocking

  // Assertions sample the reset synchronously, the design resets asynchronously
  /* verilator lint_off SYNCASYNCNET */
  default disable iff (!rst_n);
  /* verilator lint_on SYNCASYNCNET */

  logic [2:0] used_count;

  always_comb begin
    used_count = '0;
    for (int b = 0; b < LINE_BANKS; b++) begin
      used_count = used_count + 3'(rank_used[b]);
    end
  end

  // A merge never drops a value, keeps the list ascending, and the ranked place is filled
  for (genvar l = 0; l < LINE_LANES; l++) begin : g_lane
    a_os_room: assert property (
      rank_valid && used_count != '0 |-> os_base[l][RANGE_OS_CELLS-32'(used_count)].empty);

    a_os_pick: assert property (rank_valid && rank_result |-> !os_next[l][rank_pick].empty);

    for (genvar i = 1; i < RANGE_OS_CELLS; i++) begin : g_place
      a_os_order: assert property (
        rank_valid && !os_next[l][i].empty
        |-> !os_next[l][i-1].empty && os_next[l][i-1].value <= os_next[l][i].value);
    end
  end

endmodule

bind sfr_detect_seq sfr_detect_rank_checker u_sfr_detect_rank_checker (
  .clk         (clk),
  .rst_n       (rst_n),
  .rank_valid  (ret_range && ret_tag.os),
  .rank_result (ret_tag.result),
  .rank_used   (ret_tag.use_data ? ret_tag.beat : '0),
  .rank_pick   (ret_tag.os_pick),
  .os_base     ({u_rank.g_lane[7].u_lane.os_base,
                 u_rank.g_lane[6].u_lane.os_base,
                 u_rank.g_lane[5].u_lane.os_base,
                 u_rank.g_lane[4].u_lane.os_base,
                 u_rank.g_lane[3].u_lane.os_base,
                 u_rank.g_lane[2].u_lane.os_base,
                 u_rank.g_lane[1].u_lane.os_base,
                 u_rank.g_lane[0].u_lane.os_base}),
  .os_next     ({u_rank.g_lane[7].u_lane.os_next,
                 u_rank.g_lane[6].u_lane.os_next,
                 u_rank.g_lane[5].u_lane.os_next,
                 u_rank.g_lane[4].u_lane.os_next,
                 u_rank.g_lane[3].u_lane.os_next,
                 u_rank.g_lane[2].u_lane.os_next,
                 u_rank.g_lane[1].u_lane.os_next,
                 u_rank.g_lane[0].u_lane.os_next})
);
