// Cube writer segment and burst generator of one head

module sfr_cube_segment
  import sfr_pkg::*;
  import sfr_cube_pkg::*;
(
  input  logic                            clk,
  input  logic                            rst_n,

  // Chirp buffers of the head
  input  logic [CUBE_SLOTS-1:0]                buffer_ready,
  input  logic [CUBE_SLOT_W-1:0]               buffer_oldest,
  input  logic [CUBE_SLOTS-1:0]                buffer_stale,
  input  sfr_tag_t [CUBE_SLOTS-1:0]            buffer_tag,
  input  logic [CUBE_SLOTS-1:0][CHIRP_W-1:0]   buffer_chirp,
  input  sfr_cube_geom_t [NUM_SLOTS-1:0]  geom,
  output logic                            gen_take,
  output logic [CUBE_SLOT_W-1:0]          gen_buffer,
  output logic                            gen_done,
  output logic                            gen_active,

  // Bursts to the reader
  output logic                            burst_valid,
  input  logic                            burst_ready,
  output sfr_cube_burst_t                 burst
);

  localparam int BEAT_ADDR_W = AXI_ADDR_W - 5;

  typedef enum logic [2:0] {
    GEN_IDLE     = 3'd0,
    GEN_MULTIPLY = 3'd1,
    GEN_PRODUCT  = 3'd2,
    GEN_BASE     = 3'd3,
    GEN_SEGMENT  = 3'd4,
    GEN_BURST    = 3'd5
  } sfr_gen_state_e;

  sfr_gen_state_e            state_q;
  logic [CUBE_SLOT_W-1:0]    buffer_q;
  sfr_tag_t                  tag_q;
  logic [CHIRP_W-1:0]        chirp_q;
  sfr_cube_geom_t            geom_q;
  logic [23:0]               product_s1;
  logic [23:0]               product_s2;
  logic [AXI_ADDR_W-1:0]     seg_addr_q;
  logic [TILE_IDX_W-1:0]     seg_index_q;
  logic [CUBE_OFFSET_W-1:0]  seg_lo_q;
  logic [CUBE_OFFSET_W-1:0]  seg_hi_q;
  logic [BEAT_ADDR_W-1:0]    beat_addr_q;
  logic [7:0]                end_beat_q;
  logic signed [CUBE_OFFSET_W-1:0] first_sample_q;

  logic                      pick;
  logic [CUBE_SLOT_W-1:0]    pick_buffer;
  logic                      stale;
  logic [7:0]                remaining;
  logic [7:0]                to_boundary;
  logic [4:0]                beats;
  logic                      segment_end;
  logic                      chirp_end;
  logic                      advance;

  // Oldest complete buffer first
  always_comb begin
    pick_buffer = buffer_oldest;
    pick        = (state_q == GEN_IDLE) && (buffer_ready != '0);
  end

  assign stale = (state_q != GEN_IDLE) && buffer_stale[buffer_q];

  // Burst length: at most 16 beats, inside the segment, short of a 4 KB boundary
  always_comb begin
    remaining   = end_beat_q[7:0] - beat_addr_q[7:0] + 8'd1;
    to_boundary = 8'd128 - {1'b0, beat_addr_q[6:0]};
    beats       = 5'd16;
    if (remaining < 8'(beats)) begin
      beats = 5'(remaining);
    end
    if (to_boundary < 8'(beats)) begin
      beats = 5'(to_boundary);
    end
    segment_end = (8'(beats) == remaining);
    chirp_end   = segment_end && (seg_index_q == geom_q.seg_last);
  end

  assign burst_valid = (state_q == GEN_BURST) && !stale;
  assign advance     = burst_valid && burst_ready;

  always_comb begin
    burst.tag          = tag_q;
    burst.buffer       = buffer_q;
    burst.chirp_last   = chirp_end;
    burst.beat_addr    = beat_addr_q;
    burst.len          = 4'(beats - 5'd1);
    burst.first_sample = first_sample_q;
    burst.seg_lo       = seg_lo_q;
    burst.seg_hi       = seg_hi_q;
    burst.quarter      = geom_q.quarter;
  end

  // Walk the segments of the chirp
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= GEN_IDLE;
    end else if (stale) begin
      state_q <= GEN_IDLE;
    end else begin
      case (state_q)
        GEN_IDLE: begin
          if (pick) begin
            state_q <= GEN_MULTIPLY;
          end
        end
        GEN_MULTIPLY: state_q <= GEN_PRODUCT;
        GEN_PRODUCT:  state_q <= GEN_BASE;
        GEN_BASE:     state_q <= GEN_SEGMENT;
        GEN_SEGMENT:  state_q <= GEN_BURST;
        GEN_BURST: begin
          if (advance && segment_end) begin
            state_q <= chirp_end ? GEN_IDLE : GEN_SEGMENT;
          end
        end
        default: state_q <= GEN_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    case (state_q)
      GEN_IDLE: begin
        if (pick) begin
          buffer_q <= pick_buffer;
          tag_q    <= buffer_tag[pick_buffer];
          chirp_q  <= buffer_chirp[pick_buffer];
          geom_q   <= geom[buffer_tag[pick_buffer].slot];
        end
      end

      // Chirp offset c x R_t x N_rx over two stages
      GEN_MULTIPLY: begin
        product_s1 <= 24'(chirp_q) * 24'(geom_q.seg_samples);
      end
      GEN_PRODUCT: begin
        product_s2 <= product_s1;
      end
      GEN_BASE: begin
        seg_addr_q  <= geom_q.cube_base + AXI_ADDR_W'({product_s2, 2'b00});
        seg_index_q <= '0;
        seg_lo_q    <= '0;
      end

      // First beat, last beat and sample window of the segment
      GEN_SEGMENT: begin
        beat_addr_q    <= seg_addr_q[AXI_ADDR_W-1:5];
        end_beat_q     <= 8'((seg_addr_q
                                        + AXI_ADDR_W'({geom_q.seg_samples, 2'b00})
                                        - AXI_ADDR_W'(1)) >> 5);
        first_sample_q <= $signed(seg_lo_q) - $signed(CUBE_OFFSET_W'(seg_addr_q[4:2]));
        seg_hi_q       <= seg_lo_q + geom_q.seg_samples;
      end

      GEN_BURST: begin
        if (advance) begin
          beat_addr_q    <= beat_addr_q + BEAT_ADDR_W'(beats);
          first_sample_q <= first_sample_q + $signed(CUBE_OFFSET_W'({beats, 3'b000}));
          if (segment_end) begin
            seg_addr_q  <= seg_addr_q + AXI_ADDR_W'(geom_q.tile_stride);
            seg_index_q <= seg_index_q + 1'b1;
            seg_lo_q    <= seg_lo_q + geom_q.seg_samples;
          end
        end
      end

      default: ;
    endcase
  end

  assign gen_take   = pick;
  assign gen_buffer = (state_q == GEN_IDLE) ? pick_buffer : buffer_q;
  assign gen_done   = stale || (advance && chirp_end);
  assign gen_active = (state_q != GEN_IDLE);

  logic unused_ok;
  assign unused_ok = ^{geom_q.range_log2, geom_q.num_rx, geom_q.wide, geom_q.chirp_last};

endmodule
