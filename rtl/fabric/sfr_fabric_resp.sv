// Memory fabric responses

module sfr_fabric_resp
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS   = NUM_HEADS_MAX,
  parameter int  LOCAL_DEPTH = 16,
  localparam int NUM_IDS     = 1 << AXI_ID_W,
  localparam int COUNT_W     = $clog2(AXI_OUTSTANDING + 1)
) (
  input  logic                          clk,
  input  logic                          rst_n,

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
  output logic                          resp_wr_retire,
  output logic                          resp_wr_retire_other,
  output logic                          resp_rd_done_valid,
  output logic [HEAD_W-1:0]             resp_rd_done_head,
  output logic                          resp_rd_done_slot,
  output logic                          resp_wr_done_valid,
  output logic [HEAD_W-1:0]             resp_wr_done_head,
  output logic                          resp_wr_done_slot,
  output logic [NUM_HEADS-1:0]          resp_bus_error,

  // State seen by the bound checker
  output logic                          resp_r1_valid,
  output logic                          resp_r1_last,
  output logic                          resp_r1_known,
  output logic                          resp_b1_valid,
  output logic                          resp_b1_known
);

  // IDs in use per direction, by client in the upper ID bits
  localparam logic [NUM_IDS-1:0] READ_IDS = 16'h0FF0;
  localparam logic [NUM_IDS-1:0] WRITE_IDS = 16'hF0FF;

  logic [NUM_IDS-1:0]              rd_front_slot;
  logic [NUM_IDS-1:0][COUNT_W-1:0] rd_id_count;
  logic [NUM_IDS-1:0]              wr_front_slot;
  logic [NUM_IDS-1:0][COUNT_W-1:0] wr_id_count;
  logic [NUM_IDS-1:0]              rd_id_idle;
  logic [NUM_IDS-1:0]              wr_id_idle;

  logic                    r1_valid_q;
  logic [AXI_ID_W-1:0]     r1_id_q;
  logic [AXI_DATA_W-1:0]   r1_data_q;
  logic [1:0]              r1_resp_q;
  logic                    r1_last_q;
  logic                    r1_known;
  logic [NUM_CLIENTS-1:0]  rdat_valid_q;
  sfr_mem_rdat_t           rdat_q;
  logic                    local_rd_emit;
  logic [AXI_ID_W-1:0]     local_rd_id;
  logic                    local_rd_slot;
  logic                    local_rd_last;

  logic                    b1_valid_q;
  logic [AXI_ID_W-1:0]     b1_id_q;
  logic [1:0]              b1_resp_q;
  logic                    b1_known;
  logic [NUM_CLIENTS-1:0]  bresp_valid_q;
  sfr_mem_bresp_t          bresp_q;
  logic                    local_wr_emit;
  logic [AXI_ID_W-1:0]     local_wr_id;
  logic                    local_wr_slot;
  logic                    local_wr_last;

  // Slot of every outstanding transaction, per ID in issue order
  sfr_fabric_order #(
    .NUM_IDS (NUM_IDS),
    .DEPTH   (AXI_OUTSTANDING),
    .ID_USED (READ_IDS)
  ) u_rd_order (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_valid (arb_resp_rd_valid && arb_resp_rd_pass),
    .push_id    (arb_resp_rd_id),
    .push_slot  (arb_resp_rd_slot),
    .pop_valid  (r1_valid_q && r1_last_q),
    .pop_id     (r1_id_q),
    .front_slot (rd_front_slot),
    .count      (rd_id_count)
  );

  sfr_fabric_order #(
    .NUM_IDS (NUM_IDS),
    .DEPTH   (AXI_OUTSTANDING),
    .ID_USED (WRITE_IDS)
  ) u_wr_order (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_valid (arb_resp_wr_valid && arb_resp_wr_pass),
    .push_id    (arb_resp_wr_id),
    .push_slot  (arb_resp_wr_slot),
    .pop_valid  (b1_valid_q),
    .pop_id     (b1_id_q),
    .front_slot (wr_front_slot),
    .count      (wr_id_count)
  );

  always_comb begin
    for (int id = 0; id < NUM_IDS; id++) begin
      rd_id_idle[id] = (rd_id_count[id] == '0);
      wr_id_idle[id] = (wr_id_count[id] == '0);
    end
  end

  // Capture read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= m_axi_rvalid && m_axi_rready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid) begin
      r1_id_q   <= m_axi_rid;
      r1_data_q <= m_axi_rdata;
      r1_resp_q <= m_axi_rresp;
      r1_last_q <= m_axi_rlast;
    end
  end

  assign r1_known = (rd_id_count[r1_id_q] != '0);

  // Local read completions wait for their ID to drain, then fill free cycles
  sfr_fabric_local #(
    .NUM_IDS (NUM_IDS),
    .DEPTH   (LOCAL_DEPTH),
    .WRITE   (1'b0)
  ) u_rd_local (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_valid (arb_resp_rd_valid && !arb_resp_rd_pass),
    .push_ready (resp_arb_rd_local_room),
    .push_id    (arb_resp_rd_id),
    .push_slot  (arb_resp_rd_slot),
    .push_len   (arb_resp_rd_len),
    .drop_done  ('0),
    .id_idle    (rd_id_idle),
    .emit_allow (!r1_valid_q),
    .id_poison  (resp_arb_rd_poison),
    .emit_valid (local_rd_emit),
    .emit_id    (local_rd_id),
    .emit_slot  (local_rd_slot),
    .emit_last  (local_rd_last)
  );

  // Deliver read data
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdat_valid_q <= '0;
    end else begin
      rdat_valid_q <= '0;
      if (r1_valid_q) begin
        rdat_valid_q[r1_id_q[AXI_ID_W-1 -: 2]] <= 1'b1;
      end else if (local_rd_emit) begin
        rdat_valid_q[local_rd_id[AXI_ID_W-1 -: 2]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r1_valid_q) begin
      rdat_q.data <= r1_data_q;
      rdat_q.last <= r1_last_q;
      rdat_q.err  <= r1_resp_q[1];
      rdat_q.head <= r1_id_q[HEAD_W-1:0];
    end else if (local_rd_emit) begin
      rdat_q.data <= '0;
      rdat_q.last <= local_rd_last;
      rdat_q.err  <= 1'b1;
      rdat_q.head <= local_rd_id[HEAD_W-1:0];
    end
  end

  assign fabric_client_rdat_valid = rdat_valid_q;
  assign fabric_client_rdat       = rdat_q;

  // Capture write responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b1_valid_q <= 1'b0;
    end else begin
      b1_valid_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_bvalid) begin
      b1_id_q   <= m_axi_bid;
      b1_resp_q <= m_axi_bresp;
    end
  end

  assign b1_known = (wr_id_count[b1_id_q] != '0);

  // Local write responses after their beats, once their ID has drained
  sfr_fabric_local #(
    .NUM_IDS (NUM_IDS),
    .DEPTH   (LOCAL_DEPTH),
    .WRITE   (1'b1)
  ) u_wr_local (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_valid (arb_resp_wr_valid && !arb_resp_wr_pass),
    .push_ready (resp_arb_wr_local_room),
    .push_id    (arb_resp_wr_id),
    .push_slot  (arb_resp_wr_slot),
    .push_len   (arb_resp_wr_len),
    .drop_done  (wdata_resp_drop_done),
    .id_idle    (wr_id_idle),
    .emit_allow (!b1_valid_q),
    .id_poison  (resp_arb_wr_poison),
    .emit_valid (local_wr_emit),
    .emit_id    (local_wr_id),
    .emit_slot  (local_wr_slot),
    .emit_last  (local_wr_last)
  );

  // Deliver write responses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bresp_valid_q <= '0;
    end else begin
      bresp_valid_q <= '0;
      if (b1_valid_q) begin
        bresp_valid_q[b1_id_q[AXI_ID_W-1 -: 2]] <= 1'b1;
      end else if (local_wr_emit) begin
        bresp_valid_q[local_wr_id[AXI_ID_W-1 -: 2]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b1_valid_q) begin
      bresp_q.err  <= b1_resp_q[1];
      bresp_q.head <= b1_id_q[HEAD_W-1:0];
    end else if (local_wr_emit) begin
      bresp_q.err  <= 1'b1;
      bresp_q.head <= local_wr_id[HEAD_W-1:0];
    end
  end

  assign fabric_client_bresp_valid = bresp_valid_q;
  assign fabric_client_bresp       = bresp_q;

  // Retire issued transactions and report completions per head and slot
  assign resp_rd_retire       = r1_valid_q && r1_last_q && r1_known;
  assign resp_wr_retire       = b1_valid_q && b1_known;
  assign resp_wr_retire_other = b1_valid_q && b1_known && (b1_id_q[AXI_ID_W-1 -: 2] != CLIENT_CUBE);
  assign resp_rd_done_valid   = resp_rd_retire || (local_rd_emit && local_rd_last);
  assign resp_rd_done_head    = r1_valid_q ? r1_id_q[HEAD_W-1:0] : local_rd_id[HEAD_W-1:0];
  assign resp_rd_done_slot    = r1_valid_q ? rd_front_slot[r1_id_q] : local_rd_slot;
  assign resp_wr_done_valid   = resp_wr_retire || local_wr_emit;
  assign resp_wr_done_head    = b1_valid_q ? b1_id_q[HEAD_W-1:0] : local_wr_id[HEAD_W-1:0];
  assign resp_wr_done_slot    = b1_valid_q ? wr_front_slot[b1_id_q] : local_wr_slot;

  // Error responses per head
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      resp_bus_error[head] = (r1_valid_q && r1_resp_q[1] && (r1_id_q[HEAD_W-1:0] == HEAD_W'(head)))
                          || (b1_valid_q && b1_resp_q[1] && (b1_id_q[HEAD_W-1:0] == HEAD_W'(head)));
    end
  end

  assign resp_r1_valid = r1_valid_q;
  assign resp_r1_last  = r1_last_q;
  assign resp_r1_known = r1_known;
  assign resp_b1_valid = b1_valid_q;
  assign resp_b1_known = b1_known;

  logic unused_ok;
  assign unused_ok = ^{rd_front_slot[0], local_wr_last, r1_resp_q[0], b1_resp_q[0]};

endmodule
