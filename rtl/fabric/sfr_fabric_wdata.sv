// Memory fabric write data

module sfr_fabric_wdata
  import sfr_pkg::*;
#(
  parameter int  LOCAL_DEPTH = 16,
  localparam int ORDER_DEPTH = AXI_OUTSTANDING + 1,
  localparam int CLIENT_DEPTH = ORDER_DEPTH + LOCAL_DEPTH,
  localparam int QUEUED_W = $clog2(CLIENT_DEPTH + 1)
) (
  input  logic                                    clk,
  input  logic                                    rst_n,

  // Granted writes
  input  logic                                    arb_wdata_grant_valid,
  input  logic [1:0]                              arb_wdata_grant_client,
  input  logic                                    arb_wdata_grant_pass,
  input  logic [3:0]                              arb_wdata_grant_len,
  output logic                                    wdata_arb_order_ready,
  output logic                                    wdata_arb_cube_queued,

  // Client write data
  input  logic          [NUM_CLIENTS-1:0]         client_wdata_valid,
  output logic          [NUM_CLIENTS-1:0]         wdata_client_ready,
  input  sfr_mem_wdat_t [NUM_CLIENTS-1:0]         client_wdata,

  // Beats of refused writes, dropped on their client's path
  output logic          [NUM_CLIENTS-1:0]         wdata_local_drop_done,

  // W channel
  output logic [AXI_DATA_W-1:0]                   m_axi_wdata,
  output logic [AXI_STRB_W-1:0]                   m_axi_wstrb,
  output logic                                    m_axi_wlast,
  output logic                                    m_axi_wvalid,
  input  logic                                    m_axi_wready,

  // State seen by the bound checker
  output logic          [NUM_CLIENTS-1:0]         wdata_client_room,
  output logic          [NUM_CLIENTS-1:0]         wdata_drop_take,
  output logic          [NUM_CLIENTS-1:0]         wdata_drop_last,
  output logic                                    wdata_w_take,
  output logic                                    wdata_w_last,
  output logic [1:0]                              wdata_front_client
);

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wr_beat_t;

  typedef struct packed {
    logic [1:0] client;
    logic [3:0] len;
  } wr_order_t;

  typedef struct packed {
    logic       drop;
    logic [3:0] len;
  } client_wr_t;

  logic                                 order_in_ready;
  wr_order_t                            order_in;
  logic                                 order_valid;
  logic                                 order_pop;
  logic [$clog2(ORDER_DEPTH+1)-1:0]     order_count;
  wr_order_t                            order_front;
  logic [NUM_CLIENTS-1:0]               client_wr_valid;
  logic [NUM_CLIENTS-1:0]               client_wr_pop;
  client_wr_t [NUM_CLIENTS-1:0]         client_wr_front;
  logic [NUM_CLIENTS-1:0][3:0]          client_beat_q;
  logic [NUM_CLIENTS-1:0]               drop_take;
  logic [NUM_CLIENTS-1:0]               drop_last;
  logic [NUM_CLIENTS-1:0]               drop_done;
  logic                                 w_take_ok;
  logic                                 w_take;
  logic                                 w_last;
  logic                                 w_in_ready;
  wr_beat_t                             w_in;
  wr_beat_t                             w_out;
  logic [QUEUED_W-1:0]                  cube_queued_q;

  // Write data order of the issued writes
  assign order_in.client = arb_wdata_grant_client;
  assign order_in.len    = arb_wdata_grant_len;

  sfr_fifo #(
    .T     (wr_order_t),
    .DEPTH (ORDER_DEPTH)
  ) u_order_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (arb_wdata_grant_valid && arb_wdata_grant_pass),
    .in_ready  (order_in_ready),
    .in_data   (order_in),
    .out_valid (order_valid),
    .out_ready (order_pop),
    .out_data  (order_front),
    .count     (order_count)
  );

  assign wdata_arb_order_ready = order_in_ready;

  // Each client's writes in grant order. A refused write's beats are dropped on the client's
  // own path, so they never hold the write data of another client.
  for (genvar client = 0; client < NUM_CLIENTS; client++) begin : g_client_wr
    client_wr_t client_wr_in;
    logic [$clog2(CLIENT_DEPTH+1)-1:0] client_wr_count;

    assign client_wr_in.drop = !arb_wdata_grant_pass;
    assign client_wr_in.len  = arb_wdata_grant_len;

    sfr_fifo #(
      .T     (client_wr_t),
      .DEPTH (CLIENT_DEPTH)
    ) u_client_wr (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .in_valid  (arb_wdata_grant_valid && (arb_wdata_grant_client == 2'(client))),
      .in_ready  (wdata_client_room[client]),
      .in_data   (client_wr_in),
      .out_valid (client_wr_valid[client]),
      .out_ready (client_wr_pop[client]),
      .out_data  (client_wr_front[client]),
      .count     (client_wr_count)
    );

    assign drop_take[client] = client_wr_valid[client] && client_wr_front[client].drop
                            && client_wdata_valid[client];
    assign drop_last[client] = (client_beat_q[client] == client_wr_front[client].len);
    assign drop_done[client] = drop_take[client] && drop_last[client];
    assign client_wr_pop[client] = drop_done[client]
                                || (w_take && w_last && (order_front.client == 2'(client)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        client_beat_q[client] <= '0;
      end else if (client_wr_pop[client]) begin
        client_beat_q[client] <= '0;
      end else if (drop_take[client] || (w_take && (order_front.client == 2'(client)))) begin
        client_beat_q[client] <= client_beat_q[client] + 1'b1;
      end
    end

    logic unused_client_ok;
    assign unused_client_ok = ^client_wr_count;
  end

  // Count the cube writer's issued bursts whose beats are still queued
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cube_queued_q <= '0;
    end else begin
      cube_queued_q <= cube_queued_q
                     + QUEUED_W'(arb_wdata_grant_valid && arb_wdata_grant_pass
                                 && (arb_wdata_grant_client == CLIENT_CUBE))
                     - QUEUED_W'(client_wr_pop[CLIENT_CUBE] && !client_wr_front[CLIENT_CUBE].drop);
    end
  end

  assign wdata_arb_cube_queued = (cube_queued_q != '0);

  // Pull issued write beats in grant order, once the client's earlier drops are done
  assign w_take_ok = order_valid && w_in_ready && client_wr_valid[order_front.client]
                  && !client_wr_front[order_front.client].drop;
  assign w_take    = w_take_ok && client_wdata_valid[order_front.client];
  assign w_last    = (client_beat_q[order_front.client] == order_front.len);
  assign order_pop = w_take && w_last;

  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      wdata_client_ready[client] = (client_wr_valid[client] && client_wr_front[client].drop)
                                || (w_take_ok && (order_front.client == 2'(client)));
    end
  end

  assign w_in.data = client_wdata[order_front.client].data;
  assign w_in.strb = client_wdata[order_front.client].strb;
  assign w_in.last = w_last;

  sfr_fabric_skid #(
    .T(wr_beat_t)
  ) u_w_skid (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (w_take),
    .in_ready  (w_in_ready),
    .in_data   (w_in),
    .out_valid (m_axi_wvalid),
    .out_ready (m_axi_wready),
    .out_data  (w_out)
  );

  assign m_axi_wdata = w_out.data;
  assign m_axi_wstrb = w_out.strb;
  assign m_axi_wlast = w_out.last;

  assign wdata_local_drop_done = drop_done;
  assign wdata_drop_take       = drop_take;
  assign wdata_drop_last       = drop_last;
  assign wdata_w_take          = w_take;
  assign wdata_w_last          = w_last;
  assign wdata_front_client    = order_front.client;

  logic unused_ok;
  assign unused_ok = ^order_count;

endmodule
