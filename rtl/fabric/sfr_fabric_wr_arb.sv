// Write arbiter with beat credit

module sfr_fabric_wr_arb
  import sfr_pkg::*;
(
  input  logic                        clk,
  input  logic                        rst_n,

  input  logic [NUM_CLIENTS-1:0]      port_arb_valid,
  input  logic [NUM_CLIENTS-1:0]      port_arb_pass,
  input  logic [NUM_CLIENTS-1:0][3:0] port_arb_len,
  input  logic                        cube_data_queued,

  input  logic                        issue_ok,
  input  logic                        others_ok,
  input  logic                        local_ok,

  output logic                        arb_grant_valid,
  output logic [1:0]                  arb_grant_client,
  output logic                        arb_grant_pass
);

  // Another client's burst costs four credits per beat plus one extra beat, so the
  // cube writer keeps its 80 % with margin over a window that starts with credit banked
  localparam int CREDIT_W = 7;
  localparam int OTHER_SHIFT = 2;
  localparam int CREDIT_MAX = (BURST_BEATS_MAX + 1) << OTHER_SHIFT;

  logic [CREDIT_W-1:0] credit_q;
  logic [1:0]          last_other_q;

  logic [NUM_CLIENTS-1:0] fail_valid;
  logic [NUM_CLIENTS-1:0] other_valid;
  logic                   fail_found;
  logic [1:0]             fail_client;
  logic                   other_found;
  logic [1:0]             other_client;
  logic [CREDIT_W-1:0]    other_cost;
  logic [CREDIT_W-1:0]    cube_beats;
  logic                   cube_request;
  logic                   cube_waiting;
  logic                   cube_eligible;
  logic                   other_affordable;
  logic                   grant_cube;
  logic                   grant_other;

  // Sort the candidates
  always_comb begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      fail_valid[client]  = port_arb_valid[client] && !port_arb_pass[client] && local_ok;
      other_valid[client] = port_arb_valid[client] && port_arb_pass[client] && issue_ok && others_ok
                          && (client != int'(CLIENT_CUBE));
    end
  end

  // Pick the lowest failing request
  always_comb begin
    fail_found  = 1'b0;
    fail_client = '0;
    for (int client = NUM_CLIENTS - 1; client >= 0; client--) begin
      if (fail_valid[client]) begin
        fail_found  = 1'b1;
        fail_client = 2'(client);
      end
    end
  end

  // Rotate among the other clients
  always_comb begin
    logic [1:0] index;
    other_found  = 1'b0;
    other_client = last_other_q;
    for (int step = NUM_CLIENTS; step >= 1; step--) begin
      index = last_other_q + 2'(step);
      if (other_valid[index]) begin
        other_found  = 1'b1;
        other_client = index;
      end
    end
  end

  // The cube writer also waits while its granted data queues behind other clients'
  // data, because its next request needs room in its own write queue
  assign cube_request     = port_arb_valid[CLIENT_CUBE] && port_arb_pass[CLIENT_CUBE];
  assign cube_waiting     = cube_request || cube_data_queued;
  assign cube_eligible    = cube_request && issue_ok;
  assign cube_beats       = CREDIT_W'(port_arb_len[CLIENT_CUBE]) + 1'b1;
  assign other_cost       = (CREDIT_W'(port_arb_len[other_client]) + CREDIT_W'(2)) << OTHER_SHIFT;
  assign other_affordable = !cube_waiting || (credit_q >= other_cost);

  assign grant_other = !fail_found && other_found && other_affordable;
  assign grant_cube  = !fail_found && !grant_other && cube_eligible;

  assign arb_grant_valid  = fail_found || grant_other || grant_cube;
  assign arb_grant_pass   = !fail_found;
  assign arb_grant_client = fail_found ? fail_client
                          : (grant_other ? other_client : 2'(CLIENT_CUBE));

  // Credit earned by cube-writer beats while it waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q     <= '0;
      last_other_q <= '0;
    end else begin
      if (!cube_waiting) begin
        credit_q <= '0;
      end else if (grant_cube) begin
        credit_q <= ((credit_q + cube_beats) > CREDIT_W'(CREDIT_MAX))
                  ? CREDIT_W'(CREDIT_MAX) : (credit_q + cube_beats);
      end else if (grant_other) begin
        credit_q <= credit_q - other_cost;
      end
      if (grant_other) begin
        last_other_q <= other_client;
      end
    end
  end

endmodule
