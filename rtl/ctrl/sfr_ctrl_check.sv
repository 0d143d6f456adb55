// Configuration set check

module sfr_ctrl_check
  import sfr_pkg::*;
#(
  parameter int RANGE_LOG2_MAX   = 10,
  parameter int DOPPLER_LOG2_MAX = 9,
  parameter int RX_NUM           = RX_MAX,
  parameter int TX_NUM           = TX_MAX,
  parameter int POINTS_NUM       = POINTS_MAX,
  parameter int TILE_SIZE        = TILE_SAMPLES
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  sfr_cfg_t              cfg,
  input  logic [AXI_ADDR_W-1:0] window_base,
  input  logic [AXI_ADDR_W-1:0] window_size,
  input  logic [AXI_ADDR_W-1:0] ring_base,
  input  logic [4:0]            ring_size_log2,
  input  logic                  job_bucket_enable,
  input  logic [23:0]           job_bucket_depth,
  output logic                  cfg_ok
);

  localparam int SPAN_W = AXI_ADDR_W + 1;
  localparam int TILE_LOG2 = $clog2(TILE_SIZE);

  logic [4:0]        bands;
  logic [5:0]        range_train;
  logic [5:0]        doppler_train;
  logic [3:0]        dprime_log2;
  logic [3:0]        tile_log2;
  logic [12:0]       range_span;
  logic [12:0]       doppler_span;
  logic [11:0]       line_rows;
  logic [SPAN_W-1:0] cube_bytes;
  logic [SPAN_W-1:0] ring_bytes;
  logic [SPAN_W-1:0] window_end;
  logic [SPAN_W-1:0] cube_end [NUM_SLOTS];
  logic [SPAN_W-1:0] ring_end;

  logic              geometry_ok_s1;
  logic              bands_ok_s1;
  logic              cfar_ok_s1;
  logic              line_ok_s1;
  logic              misc_ok_s1;
  logic              placement_ok_s1;
  logic              cfg_ok_q;

  // Largest job of the set against the job bucket's depth
  logic [8:0]        vc_product_s1;
  logic [8:0]        vc_count_s2;
  logic [24:0]       read_bytes_s1;
  logic [24:0]       read_bytes_s2;
  logic [4:0]        vc_shift_s1;
  logic [4:0]        vc_shift_s2;
  logic [24:0]       vc_samples;
  logic [24:0]       tile_bytes;
  logic [24:0]       cell_bytes;
  logic              bucket_ok;
  logic              cfg_ok_s3_q;

  assign bands         = 5'd1 << cfg.band_log2;
  assign range_train   = 6'd1 << cfg.range_train_log2;
  assign doppler_train = 6'd1 << cfg.doppler_train_log2;
  assign dprime_log2   = sfr_dprime_log2(cfg);
  assign tile_log2     = sfr_tile_log2(cfg, TILE_LOG2);
  assign range_span    = 13'({6'(cfg.range_guard) + range_train, 1'b1});
  assign doppler_span  = 13'({6'(cfg.doppler_guard) + doppler_train, 1'b1});
  assign line_rows     = 12'(range_span) + (12'd1 << tile_log2);

  // Byte extents of the cube buffers, the ring and the window
  assign cube_bytes = SPAN_W'(cfg.num_rx) << (5'(cfg.range_log2) + 5'(cfg.chirp_log2) + 5'd2);
  assign ring_bytes = SPAN_W'(16) << ring_size_log2;
  assign window_end = SPAN_W'(window_base) + SPAN_W'(window_size);
  assign ring_end   = SPAN_W'(ring_base) + ring_bytes;
  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_cube_end
    assign cube_end[s] = SPAN_W'(cfg.cube_base[s]) + cube_bytes;
  end

  // Return whether two byte ranges are disjoint
  function automatic logic disjoint(input logic [SPAN_W-1:0] a_base, input logic [SPAN_W-1:0] a_end,
                                    input logic [SPAN_W-1:0] b_base,
                                    input logic [SPAN_W-1:0] b_end);
    return (a_end <= b_base) || (b_end <= a_base);
  endfunction

  // Return whether the transmitter bands are distinct and inside the band count
  function automatic logic bands_distinct(input logic [TX_MAX-1:0][BAND_W-1:0] tx_band,
                                          input logic [3:0] num_tx, input logic [4:0] band_count);
    logic ok;
    ok = 1'b1;
    for (int t = 0; t < TX_MAX; t++) begin
      if (t < int'(num_tx)) begin
        if (5'(tx_band[t]) >= band_count) ok = 1'b0;
        for (int u = t + 1; u < TX_MAX; u++) begin
          if (u < int'(num_tx) && tx_band[t] == tx_band[u]) ok = 1'b0;
        end
      end
    end
    return ok;
  endfunction

  // Stage 1: independent checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geometry_ok_s1  <= 1'b0;
      bands_ok_s1     <= 1'b0;
      cfar_ok_s1      <= 1'b0;
      line_ok_s1      <= 1'b0;
      misc_ok_s1      <= 1'b0;
      placement_ok_s1 <= 1'b0;
    end else begin
      geometry_ok_s1 <= (cfg.range_log2 >= 4'd6) && (int'(cfg.range_log2) <= RANGE_LOG2_MAX)
                     && (cfg.chirp_log2 >= 4'd5) && (int'(cfg.chirp_log2) <= DOPPLER_LOG2_MAX)
                     && (cfg.num_rx >= 5'd1) && (int'(cfg.num_rx) <= RX_NUM)
                     && (cfg.band_log2 >= 3'd1) && (cfg.band_log2 <= 3'd4)
                     && (cfg.num_tx >= 4'd1) && (int'(cfg.num_tx) <= TX_NUM)
                     && (5'(cfg.num_tx) < bands)
                     && ((9'(cfg.num_rx) << cfg.band_log2) >= 9'd8)
                     && (5'(cfg.chirp_log2) + 5'(sfr_clog2_rx(cfg.num_rx)) <= 5'(TILE_LOG2));

      bands_ok_s1 <= bands_distinct(cfg.tx_band, cfg.num_tx, bands);

      cfar_ok_s1 <= (cfg.range_train_log2 <= 3'd4) && (cfg.doppler_train_log2 <= 3'd4)
                 && (cfg.cfar_dims != 2'd3)
                 && ((cfg.cfar_dims == CFAR_DOPPLER)
                     || ((13'd1 << cfg.range_log2) >= range_span))
                 && ((cfg.cfar_dims == CFAR_RANGE)
                     || ((13'd1 << dprime_log2) >= doppler_span))
                 && ((cfg.cfar_dims == CFAR_DOPPLER) || !cfg.range_os
                     || ((cfg.range_train_log2 <= 3'd3) && (cfg.range_rank != '0)
                         && (7'(cfg.range_rank) <= (7'(range_train) << 1))))
                 && ((cfg.cfar_dims == CFAR_RANGE) || !cfg.doppler_os
                     || ((cfg.doppler_rank != '0)
                         && (7'(cfg.doppler_rank) <= (7'(doppler_train) << 1))));

      line_ok_s1 <= ((24'(line_rows) << dprime_log2) <= 24'(LINE_CELLS));

      misc_ok_s1 <= (!cfg.intf_enable || (cfg.intf_taper_log2 <= 4'd6))
                 && (cfg.az_log2 >= 3'd4) && (cfg.az_log2 <= 3'd6) && (cfg.el_log2 <= 3'd4)
                 && (int'(cfg.point_limit) <= POINTS_NUM)
                 && (cfg.stall_timeout != '0);

      placement_ok_s1 <= (cfg.cube_base[0][11:0] == '0) && (cfg.cube_base[1][11:0] == '0)
                      && (SPAN_W'(cfg.cube_base[0]) >= SPAN_W'(window_base))
                      && (cube_end[0] <= window_end)
                      && (SPAN_W'(cfg.cube_base[1]) >= SPAN_W'(window_base))
                      && (cube_end[1] <= window_end)
                      && disjoint(SPAN_W'(cfg.cube_base[0]), cube_end[0],
                                  SPAN_W'(cfg.cube_base[1]), cube_end[1])
                      && disjoint(SPAN_W'(cfg.cube_base[0]), cube_end[0], SPAN_W'(ring_base), ring_end)
                      && disjoint(SPAN_W'(cfg.cube_base[1]), cube_end[1], SPAN_W'(ring_base), ring_end);
    end
  end

  // Job sizes, the channel product through two registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vc_product_s1 <= '0;
      vc_count_s2   <= '0;
      read_bytes_s1 <= '0;
      read_bytes_s2 <= '0;
      vc_shift_s1   <= '0;
      vc_shift_s2   <= '0;
    end else begin
      vc_product_s1 <= 9'(cfg.num_tx * cfg.num_rx);
      vc_count_s2   <= vc_product_s1;
      read_bytes_s1 <= 25'(cfg.num_rx) << (5'(tile_log2) + 5'(cfg.chirp_log2) + 5'd2);
      read_bytes_s2 <= read_bytes_s1;
      vc_shift_s1   <= 5'(tile_log2) + 5'(dprime_log2);
      vc_shift_s2   <= vc_shift_s1;
    end
  end

  assign vc_samples = 25'(vc_count_s2) << vc_shift_s2;
  assign tile_bytes = read_bytes_s2 + (((vc_samples + 25'd7) >> 3) << 5);
  assign cell_bytes = ((((25'(vc_count_s2) << 2) + 25'd59) >> 5) << 5) + 25'd16;
  assign bucket_ok  = !job_bucket_enable
                   || ((25'(job_bucket_depth) >= tile_bytes) && (25'(job_bucket_depth) >= cell_bytes));

  // Stage 2: combine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ok_q <= 1'b0;
    end else begin
      cfg_ok_q <= geometry_ok_s1 && bands_ok_s1 && cfar_ok_s1 && line_ok_s1 && misc_ok_s1
               && placement_ok_s1;
    end
  end

  // Stage 3: the job bucket
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_ok_s3_q <= 1'b0;
    end else begin
      cfg_ok_s3_q <= cfg_ok_q && bucket_ok;
    end
  end

  assign cfg_ok = cfg_ok_s3_q;

endmodule
