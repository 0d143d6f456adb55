// Cube writer write queue

module sfr_cube_wqueue
  import sfr_pkg::*;
  import sfr_cube_pkg::*;
#(
  parameter int  QUEUE_DEPTH = 64,
  parameter int  REQ_DEPTH   = 16,
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH),
  localparam int QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1),
  localparam int REQ_CNT_W   = $clog2(REQ_DEPTH + 1)
) (
  input  logic                    clk,
  input  logic                    rst_n,

  // From the reader
  input  logic                    wdat_push,
  input  logic [AXI_DATA_W-1:0]   wdat,
  input  logic                    req_push,
  input  sfr_cube_req_t           req,
  output logic [QUEUE_CNT_W-1:0]  queue_space,
  output logic [REQ_CNT_W-1:0]    req_space,

  // Fabric client port
  output logic                    cube_fabric_req_valid,
  input  logic                    cube_fabric_req_ready,
  input  logic                    req_allow,
  input  logic                    req_stale,
  output sfr_mem_req_t            cube_fabric_req,
  output logic                    cube_fabric_wdat_valid,
  input  logic                    cube_fabric_wdat_ready,
  output sfr_mem_wdat_t           cube_fabric_wdat,

  // Accepted or retired request at the queue head
  output logic                    req_accept,
  output logic                    req_retire,
  output sfr_cube_req_t           req_accepted,
  output logic                    discard_busy,
  output sfr_tag_t                discard_tag,

  // SECDED
  input  sfr_ecc_ctl_t            ctrl_wqueue_ecc,
  output sfr_ecc_evt_t            wqueue_ctrl_ecc
);

  localparam int PREFETCH_DEPTH = 4;
  localparam int BURST_DEPTH = 16;
  localparam int LANE_BYTES = AXI_STRB_W / CUBE_BANKS;

  // The RAM holds data only. The last flag and the strobes come from the burst's
  // length and lane masks in flip-flops, so a double error never changes them.
  typedef logic [AXI_DATA_W-1:0] stored_t;

  typedef struct packed {
    logic [CUBE_BANKS-1:0] first_lanes;
    logic [CUBE_BANKS-1:0] last_lanes;
    logic [3:0]            len;
  } burst_t;

  // Requests wait here until the fabric takes them
  logic                    offered_q;
  logic [4:0]              discard_q;
  sfr_tag_t                discard_tag_q;
  logic                    offer;
  logic                    retire;
  logic [8:0]              granted_q;
  logic                    req_in_ready;
  logic                    req_valid;
  sfr_cube_req_t           req_head;
  logic [REQ_CNT_W-1:0]    req_count;
  logic                    burst_room;

  sfr_fifo #(
    .T     (sfr_cube_req_t),
    .DEPTH (REQ_DEPTH)
  ) u_req_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (req_push),
    .in_ready  (req_in_ready),
    .in_data   (req),
    .out_valid (req_valid),
    .out_ready (req_accept || retire),
    .out_data  (req_head),
    .count     (req_count)
  );

  // Requests and their data leave in order. A request whose slot went stale
  // before it was offered is retired unissued once the data of every earlier
  // burst has left, and its beats are then discarded from the queue head.
  assign offer  = req_valid && req_allow && (discard_q == '0) && (offered_q || !req_stale)
               && burst_room;
  assign retire = req_valid && !offered_q && req_stale && (granted_q == '0) && (discard_q == '0);

  // A request waits while its head's response-order queue is full
  assign cube_fabric_req_valid = offer;
  assign cube_fabric_req       = req_head.req;
  assign req_accept            = offer && cube_fabric_req_ready;
  assign req_retire            = retire;
  assign req_accepted          = req_head;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered_q <= 1'b0;
    end else begin
      offered_q <= offer && !cube_fabric_req_ready;
    end
  end

  // Write data in a RAM with a small prefetch queue in front of the port
  logic [QUEUE_PTR_W-1:0]  wr_ptr_q;
  logic [QUEUE_PTR_W-1:0]  rd_ptr_q;
  logic [QUEUE_CNT_W-1:0]  stored_q;
  logic [1:0]              read_pipe_q;
  logic                    read_issue;
  stored_t                 read_data;
  logic                    prefetch_in_ready;
  logic                    prefetch_valid;
  stored_t                 prefetch_head;
  logic [2:0]              prefetch_count;
  logic                    wdat_pop;
  logic                    discard_pop;
  sfr_ecc_flip_t           ram_inject;
  logic                    ram_corrected;
  logic                    ram_uncorrected;

  assign read_issue = (stored_q != '0)
                   && ((32'(prefetch_count) + 32'(read_pipe_q[0]) + 32'(read_pipe_q[1]))
                       < PREFETCH_DEPTH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q    <= '0;
      rd_ptr_q    <= '0;
      stored_q    <= '0;
      read_pipe_q <= '0;
    end else begin
      wr_ptr_q    <= wr_ptr_q + QUEUE_PTR_W'(wdat_push);
      rd_ptr_q    <= rd_ptr_q + QUEUE_PTR_W'(read_issue);
      stored_q    <= stored_q + QUEUE_CNT_W'(wdat_push) - QUEUE_CNT_W'(read_issue);
      read_pipe_q <= {read_pipe_q[0], read_issue};
    end
  end

  // Keep one entry spare so a slot is never read and written in one cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_space <= '0;
      req_space   <= '0;
    end else begin
      queue_space <= QUEUE_CNT_W'(QUEUE_DEPTH - 1) - stored_q
                   - QUEUE_CNT_W'(wdat_push) + QUEUE_CNT_W'(read_issue);
      req_space   <= REQ_CNT_W'(REQ_DEPTH) - req_count
                   - REQ_CNT_W'(req_push) + REQ_CNT_W'(req_accept);
    end
  end

  sfr_ram_1r1w #(
    .WIDTH        ($bits(stored_t)),
    .DEPTH        (QUEUE_DEPTH),
    .READ_LATENCY (2)
  ) u_data (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (wdat_push),
    .wr_addr         (wr_ptr_q),
    .wr_data         (wdat),
    .rd_en           (read_issue),
    .rd_addr         (rd_ptr_q),
    .rd_data         (read_data),
    .ecc_inject      (ram_inject),
    .ecc_corrected   (ram_corrected),
    .ecc_uncorrected (ram_uncorrected)
  );

  sfr_ram_ecc_tap #(
    .DEPTH        (QUEUE_DEPTH),
    .READ_LATENCY (2),
    .RAM_INDEX    (ECC_RAM_CUBE_QUEUE)
  ) u_data_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_wqueue_ecc),
    .wr_en               (wdat_push),
    .wr_addr             (wr_ptr_q),
    .rd_en               (read_issue),
    .rd_addr             (rd_ptr_q),
    .rd_written          (1'b1),
    .tap_ram_inject      (ram_inject),
    .ram_tap_corrected   (ram_corrected),
    .ram_tap_uncorrected (ram_uncorrected),
    .tap_ctrl_event      (wqueue_ctrl_ecc)
  );

  sfr_fifo #(
    .T     (stored_t),
    .DEPTH (PREFETCH_DEPTH)
  ) u_prefetch (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (read_pipe_q[1]),
    .in_ready  (prefetch_in_ready),
    .in_data   (read_data),
    .out_valid (prefetch_valid),
    .out_ready (wdat_pop || discard_pop),
    .out_data  (prefetch_head),
    .count     (prefetch_count)
  );

  // Present data only for bursts the fabric has accepted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else begin
      granted_q <= granted_q + (req_accept ? 9'(req_head.req.len) + 9'd1 : 9'd0) - 9'(wdat_pop);
    end
  end

  // Lengths and lane masks of the accepted bursts in data order
  logic                          burst_valid;
  burst_t                        burst_in;
  burst_t                        burst_out;
  logic [3:0]                    beat_q;
  logic                          beat_last;
  logic [CUBE_BANKS-1:0]         beat_lanes;
  logic [$clog2(BURST_DEPTH+1)-1:0] burst_count;

  assign burst_in.first_lanes = req_head.first_lanes;
  assign burst_in.last_lanes  = req_head.last_lanes;
  assign burst_in.len         = req_head.req.len;

  sfr_fifo #(
    .T     (burst_t),
    .DEPTH (BURST_DEPTH)
  ) u_burst (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (req_accept),
    .in_ready  (burst_room),
    .in_data   (burst_in),
    .out_valid (burst_valid),
    .out_ready (wdat_pop && beat_last),
    .out_data  (burst_out),
    .count     (burst_count)
  );

  assign beat_last = (beat_q == burst_out.len);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (wdat_pop) begin
      beat_q <= beat_last ? '0 : beat_q + 1'b1;
    end
  end

  // Mask the first and last beats, a beat of one burst takes both
  always_comb begin
    beat_lanes = '1;
    if (beat_q == '0) begin
      beat_lanes = beat_lanes & burst_out.first_lanes;
    end
    if (beat_last) begin
      beat_lanes = beat_lanes & burst_out.last_lanes;
    end
  end

  assign cube_fabric_wdat_valid = prefetch_valid && (granted_q != '0);
  assign cube_fabric_wdat.data  = prefetch_head;
  assign cube_fabric_wdat.last  = beat_last;
  assign wdat_pop               = cube_fabric_wdat_valid && cube_fabric_wdat_ready;

  for (genvar lane = 0; lane < CUBE_BANKS; lane++) begin : g_strb
    assign cube_fabric_wdat.strb[LANE_BYTES*lane+:LANE_BYTES] = {LANE_BYTES{beat_lanes[lane]}};
  end

  // Discard the beats of a retired request
  assign discard_pop = prefetch_valid && (discard_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q     <= '0;
      discard_tag_q <= '0;
    end else if (retire) begin
      discard_q     <= 5'(req_head.req.len) + 5'd1;
      discard_tag_q <= req_head.req.tag;
    end else if (discard_pop) begin
      discard_q <= discard_q - 5'd1;
    end
  end

  assign discard_busy = (discard_q != '0);
  assign discard_tag  = discard_tag_q;

  logic unused_ok;
  assign unused_ok = ^{prefetch_in_ready, req_in_ready, burst_valid, burst_count};

endmodule
