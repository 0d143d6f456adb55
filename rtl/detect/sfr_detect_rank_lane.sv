// Detection range order statistic lane

module sfr_detect_rank_lane
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
(
  input  logic                                  clk,

  input  logic                                  seq_rank_valid,
  input  logic                                  seq_rank_first,
  input  logic [LINE_BANKS-1:0]                 seq_rank_used,
  input  logic [RANGE_PICK_W-1:0]               seq_rank_pick,
  input  logic [LINE_BANKS-1:0][POWER_W-1:0]    seq_rank_data,
  output logic [SUM_W-1:0]                      rank_seq_value
);

  localparam int PAD = LINE_BANKS - 1;

  sfr_detect_os_lane_t os_q;
  sfr_detect_os_lane_t os_base;
  sfr_detect_os_lane_t os_next;

  // Merge each beat's values into the ascending list. A list entry goes ahead of a new value it
  // equals, and equal new values keep their bank order, so every place has one source.
  always_comb begin
    sfr_detect_os_entry_t [LINE_BANKS-1:0]            entry;
    logic [LINE_BANKS-1:0][RANGE_OS_CELLS+1:0]        ahead;
    logic [LINE_BANKS-1:0][RANGE_OS_CELLS+PAD:0]      slot;
    logic [LINE_BANKS-1:0][1:0]                       rank;
    logic [RANGE_OS_CELLS-1:0][2:0]                   shift;

    // Compare the new values with the list and with each other
    for (int m = 0; m < LINE_BANKS; m++) begin
      entry[m].empty = !seq_rank_used[m];
      entry[m].value = entry[m].empty ? '0 : seq_rank_data[m];
    end
    for (int m = 0; m < LINE_BANKS; m++) begin
      ahead[m][0]                = 1'b0;
      ahead[m][RANGE_OS_CELLS+1] = 1'b1;
    end
    for (int j = 0; j < RANGE_OS_CELLS; j++) begin
      os_base[j] = seq_rank_first ? '{empty: 1'b1, value: '0} : os_q[j];
      shift[j]   = '0;
      for (int m = 0; m < LINE_BANKS; m++) begin
        ahead[m][j+1] = ({entry[m].empty, entry[m].value} < {os_base[j].empty, os_base[j].value});
        shift[j]      = shift[j] + 3'(ahead[m][j+1]);
      end
    end
    for (int m = 0; m < LINE_BANKS; m++) begin
      rank[m] = '0;
      for (int k = 0; k < LINE_BANKS; k++) begin
        if (k < m && {entry[k].empty, entry[k].value} <= {entry[m].empty, entry[m].value}) begin
          rank[m] = rank[m] + 2'd1;
        end else if (k > m
                     && {entry[k].empty, entry[k].value} < {entry[m].empty, entry[m].value}) begin
          rank[m] = rank[m] + 2'd1;
        end
      end

      // Find the first list place the value sorts ahead of, padded below place 0
      slot[m] = '0;
      for (int j = 0; j <= RANGE_OS_CELLS; j++) begin
        slot[m][j+PAD] = ahead[m][j+1] && !ahead[m][j];
      end
    end

    // Place list entries and new values
    for (int i = 0; i < RANGE_OS_CELLS; i++) begin
      sfr_detect_os_entry_t place;
      place = '0;
      for (int j = 0; j <= i; j++) begin
        if (i - j <= LINE_BANKS && 32'(shift[j]) == i - j) begin
          place = place | os_base[j];
        end
      end
      for (int m = 0; m < LINE_BANKS; m++) begin
        for (int r = 0; r < LINE_BANKS; r++) begin
          if (rank[m] == 2'(r) && slot[m][i-r+PAD]) begin
            place = place | entry[m];
          end
        end
      end
      os_next[i] = place;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_rank_valid) begin
      os_q <= os_next;
    end
  end

  // Select the ranked place from the finished list
  assign rank_seq_value = SUM_W'(os_q[seq_rank_pick].value);

endmodule
