// Doppler tile setup

module sfr_doppler_setup
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX,
  parameter int TILE_SIZE = TILE_SAMPLES
) (
  input  logic                                            clk,
  input  logic                                            rst_n,
  input  sfr_cfg_t         [NUM_HEADS-1:0][NUM_SLOTS-1:0] sched_snap,
  input  sfr_doppler_job_t                                sched_doppler_job,
  input  logic                                            accept,
  input  logic             [CTX_W-1:0]                    accept_ctx,
  input  logic                                            accept_buffer,
  output logic                                            setup_done_valid,
  output logic             [CTX_W-1:0]                    setup_done_ctx,
  output sfr_dop_tile_t                                   setup_done_tile
);

  localparam int SETUP_STAGES = 6;

  logic [SETUP_STAGES:1]        setup_valid;
  logic [CTX_W-1:0]             setup_ctx [SETUP_STAGES:1];
  sfr_dop_tile_t                setup_tile [SETUP_STAGES:1];
  sfr_cfg_t                     setup_cfg_s1;
  logic [TILE_IDX_W+4:0]        offset_factor_s3;
  logic [TILE_IDX_W+4:0]        offset_factor_s4;
  logic [8:0]                   channels_s3;
  logic [8:0]                   channels_s4;
  logic [AXI_ADDR_W-1:0]        offset_s5;
  logic [15:0]                  vc_samples_s5;

  // Return the transmitters per extraction step, so that the write-back of a
  // range bin never takes longer than its transform
  function automatic logic [3:0] vc_take(input logic [4:0] num_rx, input logic [2:0] band_log2);
    if (num_rx == 5'd1) return 4'd8;
    if (num_rx == 5'd2) return (band_log2 == 3'd4) ? 4'd2 : 4'd4;
    if (num_rx == 5'd3) return (band_log2 == 3'd4) ? 4'd1 : 4'd2;
    return 4'd1;
  endfunction

  // Return whether two transmitters B / 2 bands apart must take separate steps
  function automatic logic vc_pair(input logic [4:0] num_rx, input logic [2:0] band_log2);
    return ((num_rx == 5'd2) && (band_log2 == 3'd4)) || ((num_rx == 5'd3) && (band_log2 == 3'd3));
  endfunction

  // Derive the tile settings from the slot snapshot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      setup_valid <= '0;
    end else begin
      setup_valid <= {setup_valid[SETUP_STAGES-1:1], accept};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the Doppler settings of the snapshot are taken
  always_ff @(posedge clk) begin
    sfr_cfg_t cfg;
    int       head;
    head = (int'(sched_doppler_job.tag.head) < NUM_HEADS) ? int'(sched_doppler_job.tag.head) : 0;
    cfg  = sched_snap[head][sched_doppler_job.tag.slot];
    if (accept) begin
      setup_cfg_s1              <= cfg;
      setup_ctx[1]              <= accept_ctx;
      setup_tile[1]             <= '0;
      setup_tile[1].tag         <= sched_doppler_job.tag;
      setup_tile[1].tile        <= sched_doppler_job.tile;
      setup_tile[1].buffer      <= accept_buffer;
      setup_tile[1].base        <= cfg.cube_base[sched_doppler_job.tag.slot];
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    sfr_dop_tile_t        tile;
    logic [BANDS_MAX-1:0] occupied;
    logic [3:0]           tile_log2;
    logic [2:0]           rx_log2;
    tile      = setup_tile[1];
    tile_log2 = sfr_tile_log2(setup_cfg_s1, $clog2(TILE_SIZE));
    rx_log2   = 3'(sfr_clog2_rx(setup_cfg_s1.num_rx));
    for (int band = 0; band < BANDS_MAX; band++) begin
      occupied[band] = (band >= (1 << setup_cfg_s1.band_log2));
      for (int tx = 0; tx < TX_MAX; tx++) begin
        if (tx < int'(setup_cfg_s1.num_tx) && int'(setup_cfg_s1.tx_band[tx]) == band) begin
          occupied[band] = 1'b1;
        end
      end
    end
    tile.chirp_log2    = setup_cfg_s1.chirp_log2;
    tile.num_rx        = setup_cfg_s1.num_rx;
    tile.rx_log2       = rx_log2;
    tile.num_tx        = setup_cfg_s1.num_tx;
    tile.band_log2     = setup_cfg_s1.band_log2;
    tile.dprime_log2   = setup_cfg_s1.chirp_log2 - 4'(setup_cfg_s1.band_log2);
    tile.tile_log2     = tile_log2;
    tile.row_log2      = 3'(tile_log2 + 4'(rx_log2) - 4'd3);
    tile.empty         = ~occupied;
    tile.vc_take       = vc_take(setup_cfg_s1.num_rx, setup_cfg_s1.band_log2);
    tile.vc_pair       = vc_pair(setup_cfg_s1.num_rx, setup_cfg_s1.band_log2);
    for (int tx = 0; tx < TX_MAX; tx++) begin
      tile.vc_split[tx] = (tx + 1 < TX_MAX)
                       && ((setup_cfg_s1.tx_band[tx] ^ setup_cfg_s1.tx_band[(tx + 1) % TX_MAX])
                           == BAND_W'((1 << setup_cfg_s1.band_log2) >> 1));
    end
    tile.tx_band       = setup_cfg_s1.tx_band;
    tile.doppler_scale = setup_cfg_s1.doppler_scale;
    tile.nci_shift     = setup_cfg_s1.nci_shift;
    tile.bank_win      = setup_cfg_s1.bank_doppler_win;
    tile.last_tile     = (32'(tile.tile) == (1 << (setup_cfg_s1.range_log2 - tile_log2)) - 1);
    tile.read_beats    = BEATS_W'(setup_cfg_s1.num_rx) << (tile_log2 + setup_cfg_s1.chirp_log2 - 4'd3);
    tile.cols          = COLS_W'(setup_cfg_s1.num_rx) << tile_log2;
    setup_tile[2]      <= tile;
    setup_ctx[2]       <= setup_ctx[1];
  end

  // Offset and write-back size, multiplies with two register stages
  always_ff @(posedge clk) begin
    offset_factor_s3 <= setup_tile[2].tile * setup_tile[2].num_rx;
    channels_s3      <= setup_tile[2].num_tx * setup_tile[2].num_rx;
    offset_factor_s4 <= offset_factor_s3;
    channels_s4      <= channels_s3;
    setup_tile[3]    <= setup_tile[2];
    setup_tile[4]    <= setup_tile[3];
    setup_ctx[3]     <= setup_ctx[2];
    setup_ctx[4]     <= setup_ctx[3];
  end

  always_ff @(posedge clk) begin
    offset_s5     <= AXI_ADDR_W'(offset_factor_s4)
                  << (5'(setup_tile[4].tile_log2) + 5'(setup_tile[4].chirp_log2) + 5'd2);
    vc_samples_s5 <= 16'(channels_s4) << (setup_tile[4].tile_log2 + setup_tile[4].dprime_log2);
    setup_tile[5] <= setup_tile[4];
    setup_ctx[5]  <= setup_ctx[4];
  end

  always_ff @(posedge clk) begin
    setup_tile[6]          <= setup_tile[5];
    setup_tile[6].base     <= setup_tile[5].base + offset_s5;
    setup_tile[6].vc_beats <= BEATS_W'((vc_samples_s5 + 16'd7) >> 3);
    setup_tile[6].vc_tail  <= vc_samples_s5[2:0];
    setup_ctx[6]           <= setup_ctx[5];
  end

  assign setup_done_valid = setup_valid[SETUP_STAGES];
  assign setup_done_ctx   = setup_ctx[SETUP_STAGES];
  assign setup_done_tile  = setup_tile[SETUP_STAGES];

endmodule
