// Doppler tile reader

module sfr_doppler_reader
  import sfr_pkg::*;
  import sfr_doppler_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                                clk,
  input  logic                                rst_n,

  // Tile contexts
  input  logic [CTX_NUM-1:0]                  ctx_valid,
  input  logic [CTX_NUM-1:0]                  ctx_setup,
  input  logic [CTX_NUM-1:0]                  ctx_read_done,
  input  logic [CTX_NUM-1:0]                  ctx_abandon,
  input  sfr_dop_tile_t [CTX_NUM-1:0]         ctx_tile,
  output logic                                reader_done_valid,
  output logic [CTX_W-1:0]                    reader_done_ctx,
  output logic                                reader_err_valid,
  output logic [CTX_W-1:0]                    reader_err_ctx,

  // Fabric read client
  output logic                                reader_req_valid,
  input  logic                                reader_req_offered,
  input  logic                                reader_req_ready,
  output sfr_mem_req_t                        reader_req,
  input  logic                                fabric_doppler_rdat_valid,
  input  sfr_mem_rdat_t                       fabric_doppler_rdat,

  // Tile buffer write port
  output logic                                reader_buf_valid,
  output logic                                reader_buf_buffer,
  output logic [ROW_W-1:0]                    reader_buf_chirp,
  output logic [COLS_W-1:0]                   reader_buf_col,
  output logic [COLS_W-1:0]                   reader_buf_cols,
  output logic [2:0]                          reader_buf_row_log2,
  output sfr_cplx16_t [SAMPLES_PER_BEAT-1:0]  reader_buf_data
);

  localparam int BURST_BYTES_LOG2 = $clog2(BURST_BEATS_MAX * BEAT_BYTES);
  localparam int DISCARD_W = BEATS_W;

  logic [CTX_W-1:0]       ctx_q;
  logic                   active_q;
  logic [BEATS_W-1:0]     issued_q;
  logic [BEATS_W-1:0]     received_q;
  logic                   hold_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some fields of the tile are needed here
  sfr_dop_tile_t          tile_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ROW_W-1:0]       chirp_q;
  logic [COLS_W-1:0]      col_q;
  logic [COLS_W-1:0]      remain;
  logic                   start;
  logic                   take;
  logic                   finish;
  logic                   abandon;
  logic                   req_fire;
  logic                   owed_head;
  logic                   give_up;
  logic [DISCARD_W-1:0]   owed_beats;

  // Beats that abandoned tiles still owe, per head
  logic [NUM_HEADS-1:0][DISCARD_W-1:0] discard_q;
  logic [NUM_HEADS-1:0]                discard_hit;
  logic [NUM_HEADS-1:0]                give_up_hit;

  assign abandon   = ctx_abandon[ctx_q];
  assign start     = !active_q && ctx_valid[ctx_q] && ctx_setup[ctx_q] && !ctx_read_done[ctx_q];
  assign req_fire  = reader_req_valid && reader_req_ready;
  assign take      = fabric_doppler_rdat_valid && !owed_head && active_q;

  // Finish in the cycle of the last beat. The feed may then chain to this tile
  // in the same cycle, and the buffer write of that beat lands before the feed
  // reads the last chirp rows. An abandoned tile finishes as soon as no request
  // is offered and hands the beats it is still owed to its head's discard count.
  assign give_up    = active_q && !reader_req_valid && abandon;
  assign owed_beats = DISCARD_W'(issued_q - received_q - BEATS_W'(take));
  assign finish     = give_up
                   || (active_q && !reader_req_valid && (issued_q == tile_q.read_beats)
                       && ((received_q == issued_q) || (take && (received_q + 1'b1 == issued_q))));

  // Drop a beat that its head still owes to an abandoned tile
  always_comb begin
    owed_head = 1'b0;
    for (int head = 0; head < NUM_HEADS; head++) begin
      if (int'(fabric_doppler_rdat.head) == head && discard_q[head] != '0) begin
        owed_head = 1'b1;
      end
    end
    for (int head = 0; head < NUM_HEADS; head++) begin
      discard_hit[head] = fabric_doppler_rdat_valid && owed_head
                       && (int'(fabric_doppler_rdat.head) == head);
      give_up_hit[head] = give_up && (int'(tile_q.tag.head) == head);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= '0;
    end else begin
      for (int head = 0; head < NUM_HEADS; head++) begin
        discard_q[head] <= discard_q[head] - DISCARD_W'(discard_hit[head])
                         + (give_up_hit[head] ? owed_beats : '0);
      end
    end
  end

  // Issue whole bursts, stop at a stale epoch but keep a request already offered
  assign reader_req_valid = active_q && (issued_q != tile_q.read_beats) && (!abandon || hold_q);
  assign reader_req.addr  = tile_q.base + (AXI_ADDR_W'(issued_q >> 4) << BURST_BYTES_LOG2);
  assign reader_req.len   = 4'(BURST_BEATS_MAX - 1);
  assign reader_req.tag   = tile_q.tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_q      <= '0;
      active_q   <= 1'b0;
      issued_q   <= '0;
      received_q <= '0;
      hold_q     <= 1'b0;
    end else begin
      hold_q <= reader_req_offered && !reader_req_ready;
      if (start) begin
        active_q   <= 1'b1;
        issued_q   <= '0;
        received_q <= '0;
      end else if (finish) begin
        active_q <= 1'b0;
        ctx_q    <= ctx_q + 1'b1;
      end else begin
        if (req_fire) begin
          issued_q <= issued_q + BEATS_W'(BURST_BEATS_MAX);
        end
        if (take) begin
          received_q <= received_q + 1'b1;
        end
      end
    end
  end

  // Tile settings and write position
  assign remain = tile_q.cols - col_q;

  always_ff @(posedge clk) begin
    if (start) begin
      tile_q  <= ctx_tile[ctx_q];
      chirp_q <= '0;
      col_q   <= '0;
    end else if (take) begin
      if (remain > COLS_W'(SAMPLES_PER_BEAT)) begin
        col_q <= col_q + COLS_W'(SAMPLES_PER_BEAT);
      end else begin
        chirp_q <= chirp_q + 1'b1;
        col_q   <= COLS_W'(SAMPLES_PER_BEAT) - remain;
      end
    end
  end

  assign reader_buf_valid    = take;
  assign reader_buf_buffer   = tile_q.buffer;
  assign reader_buf_chirp    = chirp_q;
  assign reader_buf_col      = col_q;
  assign reader_buf_cols     = tile_q.cols;
  assign reader_buf_row_log2 = tile_q.row_log2;
  assign reader_buf_data     = fabric_doppler_rdat.data;

  assign reader_done_valid = finish;
  assign reader_done_ctx   = ctx_q;
  assign reader_err_valid  = take && fabric_doppler_rdat.err;
  assign reader_err_ctx    = ctx_q;

  logic unused_ok;
  assign unused_ok = fabric_doppler_rdat.last;

endmodule
