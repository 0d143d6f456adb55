// Memory fabric responses

module sfr_fabric_resp
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS   = NUM_HEADS_MAX,
  parameter int  LOCAL_DEPTH = 16,
  localparam int NUM_IDS     = 1 << AXI_ID_W,
  // A head holds at most its read cap, and at most its cube cap of writes of one ID
  localparam int READ_DEPTH  = HEAD_READ_CAP,
  localparam int WRITE_DEPTH = 8,
  localparam int RD_COUNT_W  = $clog2(READ_DEPTH + 1),
  localparam int WR_COUNT_W  = $clog2(WRITE_DEPTH + 1)
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic [RESP_LIMIT_W-1:0]       resp_limit,
  input  logic [NUM_HEADS-1:0]          head_stopped,

  // Granted requests, issued or refused
  input  logic                          arb_resp_rd_valid,
  input  logic                          arb_resp_rd_pass,
  input  logic [AXI_ID_W-1:0]           arb_resp_rd_id,
  input  logic                          arb_resp_rd_slot,
  input  logic [3:0]                    arb_resp_rd_len,
  input  logic                          arb_resp_wr_valid,
  input  logic                          arb_resp_wr_pass,
  input  logic [AXI_ID_W-1:0]           arb_resp_wr_id,
  input  logic                          arb_resp_wr_slot,
  input  logic [3:0]                    arb_resp_wr_len,
  input  logic [NUM_CLIENTS-1:0]        wdata_resp_drop_done,
  output logic                          resp_arb_rd_local_room,
  output logic                          resp_arb_wr_local_room,
  output logic [NUM_IDS-1:0]            resp_arb_rd_poison,
  output logic [NUM_IDS-1:0]            resp_arb_wr_poison,

  // AXI responses
  input  logic [AXI_ID_W-1:0]           m_axi_bid,
  input  logic [1:0]                    m_axi_bresp,
  input  logic                          m_axi_bvalid,
  input  logic                          m_axi_bready,
  input  logic [AXI_ID_W-1:0]           m_axi_rid,
  input  logic [AXI_DATA_W-1:0]         m_axi_rdata,
  input  logic [1:0]                    m_axi_rresp,
  input  logic                          m_axi_rlast,
  input  logic                          m_axi_rvalid,
  input  logic                          m_axi_rready,

  // Responses to the clients
  output logic [NUM_CLIENTS-1:0]        fabric_client_rdat_valid,
  output sfr_mem_rdat_t                 fabric_client_rdat,
  output logic [NUM_CLIENTS-1:0]        fabric_client_bresp_valid,
  output sfr_mem_bresp_t                fabric_client_bresp,

  // Completed transactions
  output logic                          resp_rd_retire,
  output logic [AXI_ID_W-1:0]           resp_rd_retire_id,
  output logic                          resp_wr_retire,
  output logic [AXI_ID_W-1:0]           resp_wr_retire_id,
  output logic                          resp_rd_done_valid,
  output logic [HEAD_W-1:0]             resp_rd_done_head,
  output logic                          resp_rd_done_slot,
  output logic                          resp_wr_done_valid,
  output logic [HEAD_W-1:0]             resp_wr_done_head,
  output logic                          resp_wr_done_slot,
  output logic [NUM_HEADS-1:0]          resp_bus_error,
  output logic [NUM_HEADS-1:0]          resp_late,
  output logic [NUM_HEADS-1:0]          resp_head_busy,

  // State seen by the bound checker
  output logic [NUM_IDS-1:0][RD_COUNT_W-1:0] resp_rd_outstanding,
  output logic [NUM_IDS-1:0][WR_COUNT_W-1:0] resp_wr_outstanding,
  output logic                          resp_r1_valid,
  output logic                          resp_r1_last,
  output logic                          resp_r1_known,
  output logic                          resp_b1_valid,
  output logic                          resp_b1_known
);

  // IDs in use per direction, by client in the upper ID bits
  localparam logic [NUM_IDS-1:0] READ_IDS = 16'h0FF0;
  localparam logic [NUM_IDS-1:0] WRITE_IDS = 16'hF0FF;

  logic                 rd_last;
  logic                 rd_err;
  logic [HEAD_W-1:0]    rd_head;
  logic [AXI_DATA_W-1:0] rd_data;
  logic [NUM_HEADS-1:0] rd_bus_error;
  logic [NUM_HEADS-1:0] rd_late;
  logic [NUM_HEADS-1:0] rd_busy;

  logic                 wr_data;
  logic                 wr_last;
  logic                 wr_err;
  logic [HEAD_W-1:0]    wr_head;
  logic [NUM_HEADS-1:0] wr_bus_error;
  logic [NUM_HEADS-1:0] wr_late;
  logic [NUM_HEADS-1:0] wr_busy;
  logic                 wr_capture_last;

  logic [NUM_HEADS-1:0] late_q;

  // Read data
  sfr_fabric_resp_dir #(
    .NUM_HEADS   (NUM_HEADS),
    .WRITE       (1'b0),
    .DATA_W      (AXI_DATA_W),
    .DEPTH       (READ_DEPTH),
    .LOCAL_DEPTH (LOCAL_DEPTH),
    .ID_USED     (READ_IDS)
  ) u_rd (
    .clk           (clk),
    .rst_n         (rst_n),
    .limit         (resp_limit),
    .stopped       (head_stopped),
    .grant_valid   (arb_resp_rd_valid),
    .grant_pass    (arb_resp_rd_pass),
    .grant_id      (arb_resp_rd_id),
    .grant_slot    (arb_resp_rd_slot),
    .grant_len     (arb_resp_rd_len),
    .drop_done     ('0),
    .local_room    (resp_arb_rd_local_room),
    .poison        (resp_arb_rd_poison),
    .axi_valid     (m_axi_rvalid && m_axi_rready),
    .axi_id        (m_axi_rid),
    .axi_data      (m_axi_rdata),
    .axi_resp      (m_axi_rresp),
    .axi_last      (m_axi_rlast),
    .deliver_valid (fabric_client_rdat_valid),
    .deliver_data  (rd_data),
    .deliver_last  (rd_last),
    .deliver_err   (rd_err),
    .deliver_head  (rd_head),
    .retire        (resp_rd_retire),
    .retire_id     (resp_rd_retire_id),
    .done_valid    (resp_rd_done_valid),
    .done_head     (resp_rd_done_head),
    .done_slot     (resp_rd_done_slot),
    .bus_error     (rd_bus_error),
    .late_fire     (rd_late),
    .head_busy     (rd_busy),
    .id_outstanding (resp_rd_outstanding),
    .capture_valid (resp_r1_valid),
    .capture_last  (resp_r1_last),
    .capture_known (resp_r1_known)
  );

  assign fabric_client_rdat.data = rd_data;
  assign fabric_client_rdat.last = rd_last;
  assign fabric_client_rdat.err  = rd_err;
  assign fabric_client_rdat.head = rd_head;

  // Write responses
  sfr_fabric_resp_dir #(
    .NUM_HEADS   (NUM_HEADS),
    .WRITE       (1'b1),
    .DATA_W      (1),
    .DEPTH       (WRITE_DEPTH),
    .LOCAL_DEPTH (LOCAL_DEPTH),
    .ID_USED     (WRITE_IDS)
  ) u_wr (
    .clk           (clk),
    .rst_n         (rst_n),
    .limit         (resp_limit),
    .stopped       (head_stopped),
    .grant_valid   (arb_resp_wr_valid),
    .grant_pass    (arb_resp_wr_pass),
    .grant_id      (arb_resp_wr_id),
    .grant_slot    (arb_resp_wr_slot),
    .grant_len     (arb_resp_wr_len),
    .drop_done     (wdata_resp_drop_done),
    .local_room    (resp_arb_wr_local_room),
    .poison        (resp_arb_wr_poison),
    .axi_valid     (m_axi_bvalid && m_axi_bready),
    .axi_id        (m_axi_bid),
    .axi_data      (1'b0),
    .axi_resp      (m_axi_bresp),
    .axi_last      (1'b1),
    .deliver_valid (fabric_client_bresp_valid),
    .deliver_data  (wr_data),
    .deliver_last  (wr_last),
    .deliver_err   (wr_err),
    .deliver_head  (wr_head),
    .retire        (resp_wr_retire),
    .retire_id     (resp_wr_retire_id),
    .done_valid    (resp_wr_done_valid),
    .done_head     (resp_wr_done_head),
    .done_slot     (resp_wr_done_slot),
    .bus_error     (wr_bus_error),
    .late_fire     (wr_late),
    .head_busy     (wr_busy),
    .id_outstanding (resp_wr_outstanding),
    .capture_valid (resp_b1_valid),
    .capture_last  (wr_capture_last),
    .capture_known (resp_b1_known)
  );

  assign fabric_client_bresp.err  = wr_err;
  assign fabric_client_bresp.head = wr_head;

  // Events and state per head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      late_q <= '0;
    end else begin
      late_q <= rd_late | wr_late;
    end
  end

  assign resp_bus_error = rd_bus_error | wr_bus_error;
  assign resp_late      = late_q;
  assign resp_head_busy = rd_busy | wr_busy;

  logic unused_ok;
  assign unused_ok = ^{wr_data, wr_last, wr_capture_last};

endmodule
