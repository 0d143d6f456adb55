// Cube writer

module sfr_cube_writer
  import sfr_pkg::*;
  import sfr_cube_pkg::*;
#(
  parameter int NUM_HEADS      = NUM_HEADS_MAX,
  parameter int RANGE_FFT_SIZE = RANGE_FFT_MAX,
  parameter int RX_NUM         = RX_MAX,
  parameter int TILE_SIZE      = TILE_SAMPLES
) (
  input  logic                                                   clk,
  input  logic                                                   rst_n,
  input  logic           [1:0]                                   range_cube_valid,
  input  sfr_range_out_t [1:0]                                   range_cube_beat,
  input  sfr_cfg_t       [NUM_HEADS-1:0][NUM_SLOTS-1:0]          sched_snap,
  input  logic           [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic           [NUM_HEADS-1:0]                         sched_head_purge,
  input  logic                                                   sched_range_valid,
  input  sfr_range_dispatch_t                                    sched_range_dispatch,
  output logic           [NUM_HEADS-1:0]                         cube_sched_room,
  output logic                                                   cube_sched_written_valid,
  output sfr_tag_t                                               cube_sched_written,
  output logic           [NUM_HEADS-1:0][NUM_SLOTS-1:0]          cube_sched_busy,
  output logic                                                   cube_fabric_req_valid,
  input  logic                                                   cube_fabric_req_ready,
  output sfr_mem_req_t                                           cube_fabric_req,
  output logic                                                   cube_fabric_wdat_valid,
  input  logic                                                   cube_fabric_wdat_ready,
  output sfr_mem_wdat_t                                          cube_fabric_wdat,
  input  logic                                                   fabric_cube_bresp_valid,
  input  sfr_mem_bresp_t                                         fabric_cube_bresp,
  input  logic           [NUM_HEADS-1:0]                         fabric_cube_stream_open,
  output logic           [NUM_HEADS-1:0]                         cube_fabric_stream_take,
  output logic           [NUM_HEADS-1:0][3:0]                    cube_fabric_stream_len,
  input  sfr_ecc_ctl_t                                           ctrl_cube_ecc,
  output sfr_ecc_evt_t   [1:0]                                   cube_ctrl_ecc
);

  localparam int BUFFER_ROWS = RANGE_FFT_SIZE * RX_NUM / CUBE_BANKS;
  localparam int BANK_ADDR_W = CUBE_SLOT_W + $clog2(BUFFER_ROWS / 2);
  localparam int QUEUE_DEPTH = 64;
  localparam int REQ_DEPTH = 16;
  localparam int OUTST_W = $clog2(AXI_OUTSTANDING + 1);
  localparam int PENDING_W = $clog2(REQ_DEPTH + 1);

  // Frame geometry of every slot from its snapshot
  sfr_cube_geom_t [NUM_HEADS-1:0][NUM_SLOTS-1:0] geom_q;

  always_ff @(posedge clk) begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        sfr_cfg_t   cfg;
        logic [3:0] tile_log2;
        logic [4:0] num_rx;
        cfg       = sched_snap[head][slot];
        tile_log2 = sfr_tile_log2(cfg, $clog2(TILE_SIZE));
        num_rx    = (cfg.num_rx == '0) ? 5'd1 : cfg.num_rx;
        geom_q[head][slot].range_log2  <= cfg.range_log2;
        geom_q[head][slot].num_rx      <= num_rx;
        geom_q[head][slot].wide        <= ((32'(num_rx) << cfg.range_log2) > (BUFFER_ROWS * CUBE_BANKS / 2));
        geom_q[head][slot].chirp_last  <= CHIRP_W'((10'd1 << cfg.chirp_log2) - 10'd1);
        geom_q[head][slot].quarter     <= CUBE_QUARTER_W'(num_rx) << (cfg.range_log2 - 4'd2);
        geom_q[head][slot].seg_samples <= CUBE_OFFSET_W'(num_rx) << tile_log2;
        geom_q[head][slot].seg_last    <= TILE_IDX_W'((11'd1 << (cfg.range_log2 - tile_log2))
                                                      - 11'd1);
        geom_q[head][slot].tile_stride <= 18'(num_rx) << (5'(tile_log2) + 5'(cfg.chirp_log2) + 5'd2);
        geom_q[head][slot].cube_base   <= cfg.cube_base[slot];
      end
    end
  end

  // Range beats to their heads, one pipe per head at a time
  logic           [NUM_HEADS-1:0] head_in_valid;
  sfr_range_out_t [NUM_HEADS-1:0] head_in_beat;
  logic           [NUM_HEADS-1:0] head_dispatch;

  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      head_in_valid[head] = 1'b0;
      head_in_beat[head]  = range_cube_beat[0];
      for (int pipe = 1; pipe >= 0; pipe--) begin
        if (range_cube_valid[pipe] && (range_cube_beat[pipe].hdr.tag.head == HEAD_W'(head))) begin
          head_in_valid[head] = 1'b1;
          head_in_beat[head]  = range_cube_beat[pipe];
        end
      end
      head_dispatch[head] = sched_range_valid && (sched_range_dispatch.tag.head == HEAD_W'(head));
    end
  end

  // Heads and their generators
  sfr_ecc_evt_t    [NUM_HEADS*CUBE_BANKS-1:0]        bank_ecc;
  sfr_ecc_evt_t    [0:0]                             wqueue_ecc;
  logic            [NUM_HEADS-1:0][CUBE_SLOTS-1:0]   buffer_ready;
  logic            [NUM_HEADS-1:0][CUBE_SLOT_W-1:0]  buffer_oldest;
  logic            [NUM_HEADS-1:0][CUBE_SLOTS-1:0]   buffer_stale;
  sfr_tag_t        [NUM_HEADS-1:0][CUBE_SLOTS-1:0]   buffer_tag;
  logic [NUM_HEADS-1:0][CUBE_SLOTS-1:0][CHIRP_W-1:0] buffer_chirp;
  logic            [NUM_HEADS-1:0]                   gen_take;
  logic            [NUM_HEADS-1:0][CUBE_SLOT_W-1:0]  gen_buffer;
  logic            [NUM_HEADS-1:0]                   gen_done;
  logic            [NUM_HEADS-1:0]                   gen_active;
  logic            [NUM_HEADS-1:0]                   burst_valid;
  logic            [NUM_HEADS-1:0]                   burst_ready;
  sfr_cube_burst_t [NUM_HEADS-1:0]                   burst;
  logic            [NUM_HEADS-1:0]                   burst_start;
  logic            [CUBE_SLOT_W-1:0]                 burst_start_buffer;
  logic            [NUM_HEADS-1:0]                   burst_end;
  logic            [CUBE_SLOT_W-1:0]                 burst_end_buffer;
  logic            [NUM_HEADS-1:0]                   rd_en;
  logic            [BANK_ADDR_W-1:0]                 rd_addr;
  logic [NUM_HEADS-1:0][CUBE_BANKS-1:0][CUBE_SAMPLE_W-1:0] rd_data;
  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]    head_busy;
  logic            [NUM_HEADS-1:0]                   head_conflict;

  for (genvar head = 0; head < NUM_HEADS; head++) begin : g_head
    sfr_cube_head #(
      .RANGE_FFT_SIZE (RANGE_FFT_SIZE),
      .RX_NUM         (RX_NUM),
      .HEAD           (head)
    ) u_head (
      .clk                (clk),
      .rst_n              (rst_n),
      .in_valid           (head_in_valid[head]),
      .in_beat            (head_in_beat[head]),
      .geom               (geom_q[head]),
      .slot_epoch         (sched_slot_epoch[head]),
      .purge              (sched_head_purge[head]),
      .dispatch           (head_dispatch[head]),
      .dispatch_tag       (sched_range_dispatch.tag),
      .buffer_ready       (buffer_ready[head]),
      .buffer_oldest      (buffer_oldest[head]),
      .buffer_stale       (buffer_stale[head]),
      .buffer_tag         (buffer_tag[head]),
      .buffer_chirp       (buffer_chirp[head]),
      .gen_take           (gen_take[head]),
      .gen_buffer         (gen_buffer[head]),
      .gen_done           (gen_done[head]),
      .gen_active         (gen_active[head]),
      .burst_start        (burst_start[head]),
      .burst_start_buffer (burst_start_buffer),
      .burst_end          (burst_end[head]),
      .burst_end_buffer   (burst_end_buffer),
      .rd_en              (rd_en[head]),
      .rd_addr            (rd_addr),
      .rd_data            (rd_data[head]),
      .head_sched_room    (cube_sched_room[head]),
      .head_sched_busy    (head_busy[head]),
      .head_conflict      (head_conflict[head]),
      .ctrl_head_ecc      (ctrl_cube_ecc),
      .head_ctrl_ecc      (bank_ecc[head*CUBE_BANKS +: CUBE_BANKS])
    );

    sfr_cube_segment u_segment (
      .clk           (clk),
      .rst_n         (rst_n),
      .buffer_ready  (buffer_ready[head]),
      .buffer_oldest (buffer_oldest[head]),
      .buffer_stale  (buffer_stale[head]),
      .buffer_tag    (buffer_tag[head]),
      .buffer_chirp  (buffer_chirp[head]),
      .geom          (geom_q[head]),
      .gen_take      (gen_take[head]),
      .gen_buffer    (gen_buffer[head]),
      .gen_done      (gen_done[head]),
      .gen_active    (gen_active[head]),
      .burst_valid   (burst_valid[head]),
      .burst_ready   (burst_ready[head] && fabric_cube_stream_open[head]),
      .burst         (burst[head])
    );
  end

  // A head's bursts enter the shared queue only while its stream bucket is open
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      cube_fabric_stream_take[head] = burst_valid[head] && burst_ready[head]
                                   && fabric_cube_stream_open[head];
      cube_fabric_stream_len[head]  = burst[head].len;
    end
  end

  // Reader and write queue
  logic                            wdat_push;
  logic [AXI_DATA_W-1:0]           wdat;
  logic                            req_push;
  sfr_cube_req_t                   req;
  logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_space;
  logic [$clog2(REQ_DEPTH+1)-1:0]   req_space;
  logic                            req_accept;
  logic                            req_retire;
  logic                            req_stale;
  logic [NUM_HEADS-1:0]            order_in_ready;
  sfr_cube_req_t                   req_accepted;
  logic                            discard_busy;
  sfr_tag_t                        discard_tag;

  // Slot of the request at the queue head changed its epoch or is purged
  always_comb begin
    int head;
    head      = (int'(req_accepted.req.tag.head) < NUM_HEADS) ? int'(req_accepted.req.tag.head) : 0;
    req_stale = sched_head_purge[head]
             || (sched_slot_epoch[head][req_accepted.req.tag.slot] != req_accepted.req.tag.epoch);
  end

  sfr_cube_reader #(
    .NUM_HEADS   (NUM_HEADS),
    .BANK_ADDR_W (BANK_ADDR_W),
    .QUEUE_DEPTH (QUEUE_DEPTH),
    .REQ_DEPTH   (REQ_DEPTH)
  ) u_reader (
    .clk                (clk),
    .rst_n              (rst_n),
    .burst_valid        (burst_valid & fabric_cube_stream_open),
    .burst_ready        (burst_ready),
    .burst              (burst),
    .burst_start        (burst_start),
    .burst_start_buffer (burst_start_buffer),
    .burst_end          (burst_end),
    .burst_end_buffer   (burst_end_buffer),
    .rd_en              (rd_en),
    .rd_addr            (rd_addr),
    .rd_data            (rd_data),
    .queue_space        (queue_space),
    .req_space          (req_space),
    .wdat_push          (wdat_push),
    .wdat               (wdat),
    .req_push           (req_push),
    .req                (req)
  );

  sfr_cube_wqueue #(
    .QUEUE_DEPTH (QUEUE_DEPTH),
    .REQ_DEPTH   (REQ_DEPTH)
  ) u_wqueue (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .wdat_push              (wdat_push),
    .wdat                   (wdat),
    .req_push               (req_push),
    .req                    (req),
    .queue_space            (queue_space),
    .req_space              (req_space),
    .cube_fabric_req_valid  (cube_fabric_req_valid),
    .cube_fabric_req_ready  (cube_fabric_req_ready),
    .req_allow              (order_in_ready[req_accepted.req.tag.head]),
    .req_stale              (req_stale),
    .cube_fabric_req        (cube_fabric_req),
    .cube_fabric_wdat_valid (cube_fabric_wdat_valid),
    .cube_fabric_wdat_ready (cube_fabric_wdat_ready),
    .cube_fabric_wdat       (cube_fabric_wdat),
    .req_accept             (req_accept),
    .req_retire             (req_retire),
    .req_accepted           (req_accepted),
    .discard_busy           (discard_busy),
    .discard_tag            (discard_tag),
    .ctrl_wqueue_ecc        (ctrl_cube_ecc),
    .wqueue_ctrl_ecc        (wqueue_ecc)
  );

  // Merge the RAM reports, one port per group
  sfr_ram_ecc_merge #(
    .NUM_INPUTS(NUM_HEADS * CUBE_BANKS)
  ) u_bank_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (bank_ecc),
    .merge_ctrl_event (cube_ctrl_ecc[0])
  );

  sfr_ram_ecc_merge #(
    .NUM_INPUTS(1)
  ) u_wqueue_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (wqueue_ecc),
    .merge_ctrl_event (cube_ctrl_ecc[1])
  );

  // Slot of every outstanding burst, per head in issue order
  logic [NUM_HEADS-1:0]         order_valid;
  logic [NUM_HEADS-1:0]         order_slot;
  logic [NUM_HEADS-1:0][OUTST_W-1:0] order_count;
  logic [NUM_HEADS-1:0]         order_pop;

  for (genvar head = 0; head < NUM_HEADS; head++) begin : g_order
    assign order_pop[head] = fabric_cube_bresp_valid && (fabric_cube_bresp.head == HEAD_W'(head));

    sfr_fifo #(
      .T     (logic),
      .DEPTH (AXI_OUTSTANDING)
    ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .in_valid  (req_accept && (req_accepted.req.tag.head == HEAD_W'(head))),
      .in_ready  (order_in_ready[head]),
      .in_data   (req_accepted.req.tag.slot),
      .out_valid (order_valid[head]),
      .out_ready (order_pop[head]),
      .out_data  (order_slot[head]),
      .count     (order_count[head])
    );
  end

  // Requests queued, bursts outstanding and chirps requested per slot
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][PENDING_W-1:0] queued_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][OUTST_W-1:0]   outstanding_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][CHIRP_W:0]     chirps_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0]   epoch_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]                complete;
  logic                                               written_valid;
  logic [HEAD_W-1:0]                                  written_head;
  logic                                               written_slot;

  always_comb begin
    written_valid = 1'b0;
    written_head  = '0;
    written_slot  = 1'b0;
    for (int head = NUM_HEADS - 1; head >= 0; head--) begin
      for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
        complete[head][slot] = (chirps_q[head][slot] == (CHIRP_W+1)'(geom_q[head][slot].chirp_last) + 1'b1)
                            && (outstanding_q[head][slot] == '0)
                            && (queued_q[head][slot] == '0)
                            && (epoch_q[head][slot] == sched_slot_epoch[head][slot])
                            && !sched_head_purge[head];
        if (complete[head][slot]) begin
          written_valid = 1'b1;
          written_head  = HEAD_W'(head);
          written_slot  = 1'(slot);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q      <= '0;
      outstanding_q <= '0;
      chirps_q      <= '0;
      epoch_q       <= '0;
    end else begin
      for (int head = 0; head < NUM_HEADS; head++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          logic pushed;
          logic accepted;
          logic retired;
          logic responded;
          pushed    = req_push && (req.req.tag.head == HEAD_W'(head))
                   && (req.req.tag.slot == 1'(slot));
          accepted  = req_accept && (req_accepted.req.tag.head == HEAD_W'(head))
                   && (req_accepted.req.tag.slot == 1'(slot));
          retired   = req_retire && (req_accepted.req.tag.head == HEAD_W'(head))
                   && (req_accepted.req.tag.slot == 1'(slot));
          responded = order_pop[head] && order_valid[head] && (order_slot[head] == 1'(slot));

          queued_q[head][slot]      <= queued_q[head][slot] + PENDING_W'(pushed)
                                     - PENDING_W'(accepted) - PENDING_W'(retired);
          outstanding_q[head][slot] <= outstanding_q[head][slot] + OUTST_W'(accepted)
                                     - OUTST_W'(responded);

          // Count whole chirps of the live frame
          epoch_q[head][slot] <= sched_slot_epoch[head][slot];
          if (sched_head_purge[head]
              || (epoch_q[head][slot] != sched_slot_epoch[head][slot])
              || (written_valid && (written_head == HEAD_W'(head))
                  && (written_slot == 1'(slot)))) begin
            chirps_q[head][slot] <= '0;
          end else if (accepted && req_accepted.chirp_last
                       && (req_accepted.req.tag.epoch == sched_slot_epoch[head][slot])) begin
            chirps_q[head][slot] <= chirps_q[head][slot] + 1'b1;
          end
        end
      end
    end
  end

  // Frame written once every burst of its last chirp has its response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cube_sched_written_valid <= 1'b0;
      cube_sched_written       <= '0;
    end else begin
      cube_sched_written_valid <= written_valid;
      if (written_valid) begin
        cube_sched_written.head  <= written_head;
        cube_sched_written.slot  <= written_slot;
        cube_sched_written.epoch <= sched_slot_epoch[written_head][written_slot];
      end
    end
  end

  // Slot busy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cube_sched_busy <= '0;
    end else begin
      for (int head = 0; head < NUM_HEADS; head++) begin
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          cube_sched_busy[head][slot] <= head_busy[head][slot]
                                      || (queued_q[head][slot] != '0)
                                      || (outstanding_q[head][slot] != '0)
                                      || (req_push && (req.req.tag.head == HEAD_W'(head))
                                          && (req.req.tag.slot == 1'(slot)))
                                      || (discard_busy && (discard_tag.head == HEAD_W'(head))
                                          && (discard_tag.slot == 1'(slot)))
                                      || complete[head][slot];
        end
      end
    end
  end

  logic unused_ok;
  assign unused_ok = ^{order_in_ready, order_count, head_conflict, fabric_cube_bresp.err,
                       sched_range_dispatch.pipe, discard_tag.epoch, req_accepted.first_lanes,
                       req_accepted.last_lanes};

endmodule
