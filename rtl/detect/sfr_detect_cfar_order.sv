// Detection CFAR Doppler order statistic

module sfr_detect_cfar_order
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
(
  input  logic                                      clk,

  input  logic                                      delay_order_advance,
  input  logic                                      delay_order_first,
  input  logic [POWER_W-1:0]                        delay_order_lead_in,
  input  logic [POWER_W-1:0]                        delay_order_lag_in,
  input  logic [DOPPLER_OS_SIDE-1:0][POWER_W-1:0]   delay_order_lead,
  input  logic                                      delay_order_valid,
  input  logic [2:0]                                delay_order_train_log2,
  input  logic [DOPPLER_PICK_W-1:0]                 delay_order_pick,

  output logic [POWER_W-1:0]                        order_decide_rank
);

  // The lead side is the head of the delay line, the lag side a copy taken at its inner tap, so
  // both sit at fixed places whatever the guard. Each pair of training places keeps one order
  // bit, set when the newer cell is not above the older, and only the cells entering on each
  // side are compared as the line moves.
  localparam int SIDE = DOPPLER_OS_SIDE;

  logic [SIDE-1:0][POWER_W-1:0] lead_next;
  logic [SIDE-1:0][POWER_W-1:0] lag_q;
  logic [SIDE-1:0][POWER_W-1:0] lag_next;
  logic [SIDE-1:0][SIDE-1:0]    lead_order_q;
  logic [SIDE-1:0][SIDE-1:0]    lead_order_next;
  logic [SIDE-1:0][SIDE-1:0]    lag_order_q;
  logic [SIDE-1:0][SIDE-1:0]    lag_order_next;
  logic [SIDE-1:0][SIDE-1:0]    cross_order_q;
  logic [SIDE-1:0][SIDE-1:0]    cross_order_next;

  always_comb begin
    for (int i = 0; i < SIDE; i++) begin
      if (i == 0) begin
        lead_next[i] = delay_order_lead_in;
      end else begin
        lead_next[i] = delay_order_first ? '0 : delay_order_lead[i-1];
      end
      lag_next[i] = (i == 0) ? delay_order_lag_in : lag_q[i-1];
    end

    // Order within each side, i newer than j
    for (int i = 0; i < SIDE; i++) begin
      for (int j = 0; j < SIDE; j++) begin
        if (j <= i) begin
          lead_order_next[i][j] = 1'b0;
          lag_order_next[i][j]  = 1'b0;
        end else if (i == 0) begin
          lead_order_next[i][j] = (lead_next[0] <= lead_next[j]);
          lag_order_next[i][j]  = (lag_next[0] <= lag_next[j]);
        end else begin
          lead_order_next[i][j] = lead_order_q[i-1][j-1];
          lag_order_next[i][j]  = lag_order_q[i-1][j-1];
        end
      end
    end

    // Order across the sides, lead cell i against lag cell j, lead cells being newer
    for (int i = 0; i < SIDE; i++) begin
      for (int j = 0; j < SIDE; j++) begin
        if (i == 0) begin
          cross_order_next[i][j] = (lead_next[0] <= lag_next[j]);
        end else if (j == 0) begin
          cross_order_next[i][j] = (lead_next[i] <= lag_next[0]);
        end else begin
          cross_order_next[i][j] = cross_order_q[i-1][j-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (delay_order_advance) begin
      lag_q            <= lag_next;
      lead_order_q     <= lead_order_next;
      lag_order_q      <= lag_order_next;
      cross_order_q    <= cross_order_next;
    end
  end

  // Stage 2: rank of every training cell, from the order bits and cells of stage 1. The line
  // only moves on the next advance, so the lead places and lag_q still hold this cell's window.
  function automatic logic [5:0] count_ones(input logic [2*SIDE-1:0] bits);
    logic [SIDE-1:0][1:0]   pairs;
    logic [SIDE/2-1:0][2:0] quads;
    logic [SIDE/4-1:0][3:0] octets;
    logic [SIDE/8-1:0][4:0] halves;
    for (int i = 0; i < SIDE; i++) begin
      pairs[i] = 2'(bits[2*i]) + 2'(bits[2*i+1]);
    end
    for (int i = 0; i < SIDE / 2; i++) begin
      quads[i] = 3'(pairs[2*i]) + 3'(pairs[2*i+1]);
    end
    for (int i = 0; i < SIDE / 4; i++) begin
      octets[i] = 4'(quads[2*i]) + 4'(quads[2*i+1]);
    end
    for (int i = 0; i < SIDE / 8; i++) begin
      halves[i] = 5'(octets[2*i]) + 5'(octets[2*i+1]);
    end
    return 6'(halves[0]) + 6'(halves[1]);
  endfunction

  logic [SIDE-1:0]              train_mask;
  logic [SIDE-1:0]              lead_hit;
  logic [SIDE-1:0]              lag_hit;
  logic [POWER_W-1:0]           rank_value;

  assign train_mask = SIDE'((32'd1 << (32'd1 << delay_order_train_log2)) - 32'd1);

  always_comb begin
    for (int i = 0; i < SIDE; i++) begin
      logic [2*SIDE-1:0] ahead;
      // Lead cell i: lead cells and lag cells that come ahead of it
      for (int j = 0; j < SIDE; j++) begin
        if (j < i) begin
          ahead[j] = train_mask[j] && lead_order_q[j][i];
        end else if (j > i) begin
          ahead[j] = train_mask[j] && !lead_order_q[i][j];
        end else begin
          ahead[j] = 1'b0;
        end
        ahead[SIDE+j] = train_mask[j] && !cross_order_q[i][j];
      end
      lead_hit[i] = train_mask[i] && (count_ones(ahead) == 6'(delay_order_pick));

      // Lag cell i: lead cells and lag cells that come ahead of it
      for (int j = 0; j < SIDE; j++) begin
        ahead[j] = train_mask[j] && cross_order_q[j][i];
        if (j < i) begin
          ahead[SIDE+j] = train_mask[j] && lag_order_q[j][i];
        end else if (j > i) begin
          ahead[SIDE+j] = train_mask[j] && !lag_order_q[i][j];
        end else begin
          ahead[SIDE+j] = 1'b0;
        end
      end
      lag_hit[i] = train_mask[i] && (count_ones(ahead) == 6'(delay_order_pick));
    end

    // Exactly one training cell holds the rank
    rank_value = '0;
    for (int i = 0; i < SIDE; i++) begin
      rank_value = rank_value | ({POWER_W{lead_hit[i]}} & delay_order_lead[i])
                              | ({POWER_W{lag_hit[i]}} & lag_q[i]);
    end
  end

  logic [POWER_W-1:0] s2_doppler_rank_q;

  always_ff @(posedge clk) begin
    if (delay_order_valid) begin
      s2_doppler_rank_q <= rank_value;
    end
  end

  assign order_decide_rank = s2_doppler_rank_q;

endmodule
