// APB bridge reset proof harness

module sfr_apb_bridge_formal #(
  parameter integer RESPONSE_MIN  = 3,
  parameter integer RESPONSE_MAX  = 0,
  parameter integer LATE_EDGES    = 2,
  parameter integer RESET_CYCLES  = 4,
  parameter integer ACCESS_BOUND  = 0,
  parameter integer REFUSAL_BOUND = 8,
  parameter integer CLOCK_RATIO   = 0
) (
  input wire        pclk,
  input wire        clk,
  input wire        presetn,
  input wire        rst_n,
  input wire        host_start,
  input wire        host_write_in,
  input wire [14:0] host_addr_in,
  input wire [31:0] host_wdata_in,
  input wire [3:0]  host_strb_in,
  input wire        register_answer,
  input wire [31:0] register_rdata_in,
  input wire        register_err_in
);

  localparam [1:0] HOST_IDLE   = 2'd0;
  localparam [1:0] HOST_SETUP  = 2'd1;
  localparam [1:0] HOST_ACCESS = 2'd2;

  localparam integer AGE_W   = 6;
  localparam integer COUNT_W = 4;

  reg  [1:0]  host_state_q;
  reg         host_write_q;
  reg  [14:0] host_addr_q;
  reg  [31:0] host_wdata_q;
  reg  [3:0]  host_strb_q;
  wire        psel;
  wire        penable;
  wire        pready;
  wire [31:0] prdata;
  wire        pslverr;

  wire        bridge_regs_req;
  wire        bridge_regs_write;
  wire [14:0] bridge_regs_addr;
  wire [31:0] bridge_regs_wdata;
  wire [3:0]  bridge_regs_strb;
  reg         register_busy_q;
  reg  [COUNT_W-1:0] register_count_q;
  reg         register_done_q;
  reg  [31:0] register_rdata_q;
  reg         register_err_q;

  // APB host: setup, then access until PREADY, payload held throughout
  always @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      host_state_q <= HOST_IDLE;
    end else begin
      case (host_state_q)
        HOST_IDLE: begin
          if (host_start) begin
            host_state_q <= HOST_SETUP;
          end
        end
        HOST_SETUP: begin
          host_state_q <= HOST_ACCESS;
        end
        HOST_ACCESS: begin
          if (pready) begin
            host_state_q <= host_start ? HOST_SETUP : HOST_IDLE;
          end
        end
        default: host_state_q <= HOST_IDLE;
      endcase
    end
  end

  // Load the payload at each setup phase. It has no reset, so that a discarded access keeps its
  // payload for the ledger.
  wire host_load = host_start
                && ((host_state_q == HOST_IDLE) || ((host_state_q == HOST_ACCESS) && pready));

  always @(posedge pclk) begin
    if (host_load) begin
      host_write_q <= host_write_in;
      host_addr_q  <= host_addr_in;
      host_wdata_q <= host_wdata_in;
      host_strb_q  <= host_strb_in;
    end
  end

  assign psel    = (host_state_q != HOST_IDLE);
  assign penable = (host_state_q == HOST_ACCESS);

  sfr_apb_bridge u_bridge (
    .pclk              (pclk),
    .presetn           (presetn),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (host_write_q),
    .paddr             (host_addr_q),
    .pwdata            (host_wdata_q),
    .pstrb             (host_strb_q),
    .pready            (pready),
    .prdata            (prdata),
    .pslverr           (pslverr),
    .clk               (clk),
    .rst_n             (rst_n),
    .bridge_regs_req   (bridge_regs_req),
    .bridge_regs_write (bridge_regs_write),
    .bridge_regs_addr  (bridge_regs_addr),
    .bridge_regs_wdata (bridge_regs_wdata),
    .bridge_regs_strb  (bridge_regs_strb),
    .regs_bridge_done  (register_done_q),
    .regs_bridge_rdata (register_rdata_q),
    .regs_bridge_err   (register_err_q)
  );

  // Register side: the bridge takes the answer RESPONSE_MIN or more clk edges after it raised
  // the request, and at most RESPONSE_MAX when that is not zero
  wire register_ripe = (register_count_q >= RESPONSE_MIN - 3);
  wire register_due  = (RESPONSE_MAX != 0) && (register_count_q >= RESPONSE_MAX - 3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      register_busy_q  <= 1'b0;
      register_count_q <= '0;
      register_done_q  <= 1'b0;
    end else begin
      register_done_q <= 1'b0;
      if (bridge_regs_req) begin
        register_busy_q  <= 1'b1;
        register_count_q <= '0;
      end else if (register_busy_q) begin
        if (register_ripe && (register_answer || register_due)) begin
          register_busy_q <= 1'b0;
          register_done_q <= 1'b1;
        end else if (register_count_q != {COUNT_W{1'b1}}) begin
          register_count_q <= register_count_q + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (register_busy_q && register_ripe && (register_answer || register_due)) begin
      register_rdata_q <= register_rdata_in;
      register_err_q   <= register_err_in;
    end
  end

  // Previous global step
  reg pclk_last_q    = 1'b0;
  reg clk_last_q     = 1'b0;
  reg presetn_last_q = 1'b0;
  reg rst_n_last_q   = 1'b0;
  reg started_q      = 1'b0;

  always @($global_clock) begin
    pclk_last_q    <= pclk;
    clk_last_q     <= clk;
    presetn_last_q <= presetn;
    rst_n_last_q   <= rst_n;
    started_q      <= 1'b1;
  end

  wire pclk_edge = pclk && !pclk_last_q;
  wire clk_edge  = clk && !clk_last_q;

  // Start with both domains in reset
  always @* begin
    if (!started_q) begin
      assume (!presetn && !rst_n);
    end
  end

  // Hold each reset for RESET_CYCLES edges of both clocks
  reg [2:0] apb_reset_pclk_q  = 3'd0;
  reg [2:0] apb_reset_clk_q   = 3'd0;
  reg [2:0] core_reset_pclk_q = 3'd0;
  reg [2:0] core_reset_clk_q  = 3'd0;

  always @($global_clock) begin
    if (presetn) begin
      apb_reset_pclk_q <= 3'd0;
      apb_reset_clk_q  <= 3'd0;
    end else begin
      if (pclk_edge && (apb_reset_pclk_q != 3'd7)) apb_reset_pclk_q <= apb_reset_pclk_q + 3'd1;
      if (clk_edge && (apb_reset_clk_q != 3'd7)) apb_reset_clk_q <= apb_reset_clk_q + 3'd1;
    end
    if (rst_n) begin
      core_reset_pclk_q <= 3'd0;
      core_reset_clk_q  <= 3'd0;
    end else begin
      if (pclk_edge && (core_reset_pclk_q != 3'd7)) core_reset_pclk_q <= core_reset_pclk_q + 3'd1;
      if (clk_edge && (core_reset_clk_q != 3'd7)) core_reset_clk_q <= core_reset_clk_q + 3'd1;
    end
  end

  always @* begin
    if (presetn && !presetn_last_q) begin
      assume ((apb_reset_pclk_q >= RESET_CYCLES) && (apb_reset_clk_q >= RESET_CYCLES));
    end
    if (rst_n && !rst_n_last_q) begin
      assume ((core_reset_pclk_q >= RESET_CYCLES) && (core_reset_clk_q >= RESET_CYCLES));
    end
  end

  // Give every pclk cycle at least CLOCK_RATIO clk edges, none when it is zero
  reg [2:0] clk_seen_q = 3'd0;
  wire [2:0] clk_seen = clk_seen_q + {2'd0, clk_edge};

  always @($global_clock) begin
    if (pclk_edge) begin
      clk_seen_q <= 3'd0;
    end else if (clk_edge && (clk_seen_q != 3'd7)) begin
      clk_seen_q <= clk_seen;
    end
  end

  always @* begin
    if (started_q && pclk_edge) begin
      assume (clk_seen >= CLOCK_RATIO);
    end
  end

  // Events of this global step
  wire request_event  = clk_edge && bridge_regs_req;
  wire answer_event   = clk_edge && register_done_q;
  wire discard_event  = !presetn && presetn_last_q;
  wire start_event    = pclk_edge && (host_state_q == HOST_SETUP);

  reg  host_access_last_q = 1'b0;
  reg  pready_last_q      = 1'b0;

  always @($global_clock) begin
    host_access_last_q <= (host_state_q == HOST_ACCESS);
    pready_last_q      <= pready;
  end

  wire complete_event = pclk_edge && presetn && presetn_last_q && host_access_last_q
                      && pready_last_q;

  // Ledger of the open access and of the last one an APB reset discarded
  reg         current_open_q     = 1'b0;
  reg         current_served_q   = 1'b0;
  reg         current_answered_q = 1'b0;
  reg  [31:0] current_rdata_q;
  reg         current_err_q;
  reg         current_core_reset_q = 1'b0;
  reg         current_quiet_q      = 1'b0;
  reg         current_refusal_q    = 1'b0;
  reg  [AGE_W-1:0] current_age_q   = '0;
  reg         register_owner_q   = 1'b0;
  reg         late_open_q        = 1'b0;
  reg  [1:0]  late_edges_q       = 2'd0;
  reg         late_write_q;
  reg  [14:0] late_addr_q;
  reg  [31:0] late_wdata_q;
  reg  [3:0]  late_strb_q;
  reg  [2:0]  apb_awake_q       = 3'd0;
  reg  [2:0]  core_asleep_q     = 3'd0;

  wire late_allowed   = late_open_q && (late_edges_q < LATE_EDGES);
  wire request_late   = request_event && late_allowed;
  wire request_current = request_event && !late_allowed && current_open_q && !current_served_q;

  wire late_match    = (bridge_regs_write == late_write_q) && (bridge_regs_addr == late_addr_q)
                    && (bridge_regs_wdata == late_wdata_q) && (bridge_regs_strb == late_strb_q);
  wire current_match = (bridge_regs_write == host_write_q) && (bridge_regs_addr == host_addr_q)
                    && (bridge_regs_wdata == host_wdata_q) && (bridge_regs_strb == host_strb_q);

  always @($global_clock) begin
    // Track how long each side has been seen out of or in reset
    if (pclk_edge) begin
      apb_awake_q   <= {apb_awake_q[1:0], presetn};
      core_asleep_q <= {core_asleep_q[1:0], !rst_n};
    end
    if (!presetn) begin
      apb_awake_q <= 3'd0;
    end
    if (rst_n) begin
      core_asleep_q <= 3'd0;
    end

    // Take the request of the access it belongs to
    if (request_late) begin
      late_open_q <= 1'b0;
    end
    if (request_current) begin
      current_served_q <= 1'b1;
      register_owner_q <= 1'b1;
    end

    // Record the answer of the current access
    if (answer_event && register_owner_q && current_open_q) begin
      current_answered_q <= 1'b1;
      current_rdata_q    <= register_rdata_q;
      current_err_q      <= register_err_q;
      register_owner_q   <= 1'b0;
    end

    // Count clk edges while a discarded access may still reach the core
    if (late_open_q && clk_edge && (late_edges_q != 2'd3)) begin
      late_edges_q <= late_edges_q + 2'd1;
    end
    if (late_open_q && !late_allowed) begin
      late_open_q <= 1'b0;
    end

    // Age of the open access in pclk edges and the resets seen during it
    if (current_open_q) begin
      if (pclk_edge && (current_age_q != {AGE_W{1'b1}})) begin
        current_age_q <= current_age_q + 1'b1;
      end
      if (rst_n) current_core_reset_q <= 1'b0;
      if (!rst_n || !presetn) current_quiet_q <= 1'b0;
      if (rst_n) current_refusal_q <= 1'b0;
    end

    // Close the access on its completion or on an APB reset
    if (complete_event || discard_event) begin
      current_open_q   <= 1'b0;
      register_owner_q <= 1'b0;
    end
    if (discard_event && current_open_q && !current_served_q && !request_current) begin
      late_open_q  <= 1'b1;
      late_edges_q <= 2'd0;
      late_write_q <= host_write_q;
      late_addr_q  <= host_addr_q;
      late_wdata_q <= host_wdata_q;
      late_strb_q  <= host_strb_q;
    end

    // Open the next access at its setup phase
    if (start_event) begin
      current_open_q       <= 1'b1;
      current_served_q     <= 1'b0;
      current_answered_q   <= 1'b0;
      current_age_q        <= '0;
      current_core_reset_q <= !rst_n;
      current_quiet_q      <= rst_n && presetn;
      current_refusal_q    <= !rst_n && (&core_asleep_q) && (&apb_awake_q);
      register_owner_q     <= 1'b0;
    end
  end

  // Every core request belongs to exactly one APB access and carries its payload
  always @* begin
    if (started_q) begin
      a_request_known: assert (!request_event || request_late || request_current);
      a_request_late_payload: assert (!request_late || late_match);
      a_request_payload: assert (!request_current || current_match);
      a_request_idle: assert (!request_event || !register_busy_q);
    end
  end

  // PREADY only in the access phase of an open access
  always @* begin
    if (started_q) begin
      a_ready_in_access: assert (!pready || (psel && penable && current_open_q));
    end
  end

  // An OKAY answer carries the core's response to this access
  always @* begin
    if (started_q && pready) begin
      a_okay_from_core: assert (pslverr || (current_served_q && current_answered_q
                                && !current_err_q && (host_write_q || (prdata == current_rdata_q))));
      a_error_from_core: assert (pslverr || !current_answered_q || !current_err_q);
      a_error_in_core_reset: assert (pslverr || !current_core_reset_q);
    end
  end

  // Bounds: an access refused in core reset answers in the eighth pclk cycle from PSEL, and an
  // access with both resets high throughout completes within ACCESS_BOUND pclk cycles
  always @* begin
    if (started_q && current_open_q) begin
      a_refusal_bound: assert (!current_refusal_q || (current_age_q < REFUSAL_BOUND)
                               || (REFUSAL_BOUND == 0));
      a_access_bound: assert (!current_quiet_q || (current_age_q < ACCESS_BOUND)
                              || (ACCESS_BOUND == 0));
    end
  end

endmodule
