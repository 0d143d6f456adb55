// APB bridge handshake assertions

module sfr_apb_bridge_checker
  import sfr_pkg::*;
(
  input logic                  pclk,
  input logic                  presetn,
  input logic                  psel,
  input logic                  penable,
  input logic                  pwrite,
  input logic                  pready,
  input logic [APB_DATA_W-1:0] prdata,
  input logic                  pslverr,
  input logic                  clk,
  input logic                  rst_n,
  input logic                  bridge_regs_req,
  input logic                  regs_bridge_done,
  input logic [APB_DATA_W-1:0] regs_bridge_rdata,
  input logic                  regs_bridge_err
);

  // A core request may follow an APB reset by this many clk edges, because the core takes a
  // request that it saw before it saw the reset
  localparam int LATE_REQUEST_EDGES = 4;

  // Rising edges of each clock that an APB reset must span, and the clk cycles of a register
  // access counted from its request cycle
  localparam int APB_RESET_EDGES = 4;
  localparam int ACCESS_CYCLES = 3;

  // The checker's counts start when both domains are in reset together, as at power-on
  logic                  power_on;

  // Accesses of the host, seen on pclk
  logic                  access_start;
  logic                  access_open_q;
  int unsigned           access_count_q;
  logic                  core_reset_all_q;
  logic [2:0]            core_reset_p_q;
  logic [2:0]            apb_awake_q;

  // Core requests and responses, seen on clk
  logic                  request_any_q;
  int unsigned           request_access_q;
  logic                  request_open_q;
  logic                  open_before_reset_q;
  logic [2:0]            apb_reset_edges_q;
  logic                  response_valid_q;
  int unsigned           response_access_q;
  logic [APB_DATA_W-1:0] response_rdata_q;
  logic                  response_err_q;
  logic                  request_again;
  logic                  request_allowed;
  logic                  response_own;
  int unsigned           request_cycles_q;

  // APB reset pulses, timed on both clocks. The timing state starts from declared values,
  // because the testbench randomizes the initial value of every other variable.
  /* verilator lint_off PROCASSINIT */
  int unsigned           apb_reset_pulse = 0;
  realtime               apb_reset_fall_time = 0;
  realtime               apb_reset_rise_time = 0;
  int unsigned           pclk_edges = 0;
  int unsigned           pclk_pulse = 0;
  int unsigned           pclk_fall_edges = 0;
  realtime               pclk_fall_time = 0;
  logic                  pclk_timing = 1'b0;
  int unsigned           clk_edges = 0;
  int unsigned           clk_pulse = 0;
  int unsigned           clk_fall_edges = 0;
  realtime               clk_fall_time = 0;
  logic                  clk_timing = 1'b0;
  /* verilator lint_on PROCASSINIT */

  assign power_on     = !presetn && !rst_n;
  assign access_start = psel && !access_open_q;

  // Track the host's access and whether the core stayed in reset through it
  always_ff @(posedge pclk) begin
    core_reset_p_q <= {core_reset_p_q[1:0], !rst_n};
    apb_awake_q    <= {apb_awake_q[1:0], presetn};
    if (power_on) begin
      access_open_q    <= 1'b0;
      access_count_q   <= 0;
      core_reset_all_q <= 1'b0;
    end else if (!presetn) begin
      access_open_q <= 1'b0;
    end else begin
      if (access_start) begin
        access_count_q   <= access_count_q + 1;
        core_reset_all_q <= !rst_n;
      end else if (rst_n) begin
        core_reset_all_q <= 1'b0;
      end
      if (psel && penable && pready) begin
        access_open_q <= 1'b0;
      end else if (psel) begin
        access_open_q <= 1'b1;
      end
    end
  end

  // Record each core request and the response to it
  always_ff @(posedge clk) begin
    if (power_on) begin
      request_any_q       <= 1'b0;
      request_access_q    <= 0;
      request_open_q      <= 1'b0;
      request_cycles_q    <= 0;
      open_before_reset_q <= 1'b0;
      apb_reset_edges_q   <= '0;
      response_valid_q    <= 1'b0;
      response_access_q   <= 0;
      response_rdata_q    <= '0;
      response_err_q      <= 1'b0;
    end else begin
      if (presetn) begin
        open_before_reset_q <= access_open_q;
        apb_reset_edges_q   <= '0;
      end else if (apb_reset_edges_q != 3'd7) begin
        apb_reset_edges_q <= apb_reset_edges_q + 3'd1;
      end
      if (!rst_n) begin
        request_open_q <= 1'b0;
      end else if (bridge_regs_req) begin
        request_any_q    <= 1'b1;
        request_access_q <= access_count_q;
        request_open_q   <= 1'b1;
        request_cycles_q <= 1;
      end else if (regs_bridge_done && request_open_q) begin
        request_open_q    <= 1'b0;
        response_valid_q  <= 1'b1;
        response_access_q <= request_access_q;
        response_rdata_q  <= regs_bridge_rdata;
        response_err_q    <= regs_bridge_err;
      end else if (request_open_q) begin
        request_cycles_q <= request_cycles_q + 1;
      end
    end
  end

  // Record each edge of presetn
  always @(negedge presetn) begin
    apb_reset_pulse     <= apb_reset_pulse + 1;
    apb_reset_fall_time <= $realtime;
  end

  always @(posedge presetn) begin
    apb_reset_rise_time <= $realtime;
  end

  // Count the edges of each clock inside an APB reset pulse. An edge at the instant of the
  // release counts and one at the instant of the fall does not. Each count is judged at the
  // first edge after the release, so that no event of the release instant is still pending.
  always @(posedge pclk) begin
    if (pclk_timing && (apb_reset_rise_time > pclk_fall_time)
        && ($realtime > apb_reset_rise_time)) begin
      a_apb_reset_pclk_edges: assert (pclk_edges - pclk_fall_edges >= APB_RESET_EDGES)
        else $error("APB reset spanned %0d pclk edges", pclk_edges - pclk_fall_edges);
      pclk_timing <= 1'b0;
    end
    if ((pclk_pulse != apb_reset_pulse) && ($realtime > apb_reset_fall_time)) begin
      pclk_pulse      <= apb_reset_pulse;
      pclk_fall_edges <= pclk_edges;
      pclk_fall_time  <= apb_reset_fall_time;
      pclk_timing     <= 1'b1;
    end
    pclk_edges <= pclk_edges + 1;
  end

  always @(posedge clk) begin
    if (clk_timing && (apb_reset_rise_time > clk_fall_time)
        && ($realtime > apb_reset_rise_time)) begin
      a_apb_reset_clk_edges: assert (clk_edges - clk_fall_edges >= APB_RESET_EDGES)
        else $error("APB reset spanned %0d clk edges", clk_edges - clk_fall_edges);
      clk_timing <= 1'b0;
    end
    if ((clk_pulse != apb_reset_pulse) && ($realtime > apb_reset_fall_time)) begin
      clk_pulse      <= apb_reset_pulse;
      clk_fall_edges <= clk_edges;
      clk_fall_time  <= apb_reset_fall_time;
      clk_timing     <= 1'b1;
    end
    clk_edges <= clk_edges + 1;
  end

  assign request_again   = request_any_q && (request_access_q == access_count_q);
  assign request_allowed = access_open_q
                         || (open_before_reset_q && (apb_reset_edges_q < 3'(LATE_REQUEST_EDGES)));
  assign response_own    = response_valid_q && (response_access_q == access_count_q);

  // PREADY for one cycle, in an access phase
  a_ready_in_access: assert property (@(posedge pclk) disable iff (!presetn)
    pready |-> psel && penable)
    else $error("PREADY outside an APB access phase");
  a_ready_one_cycle: assert property (@(posedge pclk) disable iff (!presetn)
    pready |=> !pready)
    else $error("PREADY high for more than one cycle");

  // At most one core request per access, and none without one
  a_request_once: assert property (@(posedge clk) disable iff (!rst_n)
    bridge_regs_req |-> !request_again)
    else $error("second core request for APB access %0d", access_count_q);
  a_request_in_access: assert property (@(posedge clk) disable iff (!rst_n)
    bridge_regs_req |-> request_allowed)
    else $error("core request without an APB access");

  // A register access ends in its third cycle, counting the request cycle. A request that
  // the core took just before it saw an APB reset must end before that reset is over.
  a_access_not_short: assert property (@(posedge clk) disable iff (!rst_n)
    (bridge_regs_req || (request_open_q && (request_cycles_q < ACCESS_CYCLES - 1)))
      |-> !regs_bridge_done)
    else $error("register response %0d cycles after its request",
                bridge_regs_req ? 0 : request_cycles_q);
  a_access_not_long: assert property (@(posedge clk) disable iff (!rst_n)
    request_open_q && request_cycles_q == ACCESS_CYCLES - 1 |-> regs_bridge_done)
    else $error("register response later than %0d cycles after its request",
                ACCESS_CYCLES - 1);

  // An OKAY answer carries the response of the core to this access
  a_okay_from_core: assert property (@(posedge pclk) disable iff (!presetn)
    psel && penable && pready && !pslverr |->
      response_own && !response_err_q && (pwrite || (prdata == response_rdata_q)))
    else $error("APB access %0d answered OKAY without its own core response", access_count_q);
  a_error_from_core: assert property (@(posedge pclk) disable iff (!presetn)
    psel && penable && pready && response_own && response_err_q |-> pslverr)
    else $error("core error of APB access %0d answered OKAY", access_count_q);

  // An access with the core in reset throughout ends with PSLVERR, within six wait states once
  // both sides have been out of reset long enough to see each other
  a_error_in_core_reset: assert property (@(posedge pclk) disable iff (!presetn)
    psel && penable && pready && core_reset_all_q && !rst_n |-> pslverr)
    else $error("APB access answered OKAY with the core in reset");
  a_error_bound_in_core_reset: assert property (@(posedge pclk) disable iff (!presetn)
    access_start && (&core_reset_p_q) && (&apb_awake_q) && !rst_n |-> ##[1:7] (pready || rst_n))
    else $error("APB access in core reset not answered within six wait states");

  // Accesses that start at the APB reset release and during a core reset
  c_access_at_apb_release: cover property (@(posedge pclk)
    presetn && access_start && !(&apb_awake_q[1:0]));
  c_access_in_core_reset: cover property (@(posedge pclk) disable iff (!presetn)
    psel && penable && pready && pslverr && core_reset_all_q);

endmodule

bind sfr_apb_bridge sfr_apb_bridge_checker u_sfr_apb_bridge_checker (
  .pclk              (pclk),
  .presetn           (presetn),
  .psel              (psel),
  .penable           (penable),
  .pwrite            (pwrite),
  .pready            (pready),
  .prdata            (prdata),
  .pslverr           (pslverr),
  .clk               (clk),
  .rst_n             (rst_n),
  .bridge_regs_req   (bridge_regs_req),
  .regs_bridge_done  (regs_bridge_done),
  .regs_bridge_rdata (regs_bridge_rdata),
  .regs_bridge_err   (regs_bridge_err)
);
