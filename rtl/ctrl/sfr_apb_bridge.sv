// APB to core register bridge

module sfr_apb_bridge
  import sfr_pkg::*;
#(
  parameter int INIT_CYCLES = 8
) (
  // APB side
  input  logic                  pclk,
  input  logic                  presetn,
  input  logic                  psel,
  input  logic                  penable,
  input  logic                  pwrite,
  input  logic [APB_ADDR_W-1:0] paddr,
  input  logic [APB_DATA_W-1:0] pwdata,
  input  logic [3:0]            pstrb,
  output logic                  pready,
  output logic [APB_DATA_W-1:0] prdata,
  output logic                  pslverr,

  // Core side
  input  logic                  clk,
  input  logic                  rst_n,
  output logic                  bridge_regs_req,
  output logic                  bridge_regs_write,
  output logic [APB_ADDR_W-1:0] bridge_regs_addr,
  output logic [APB_DATA_W-1:0] bridge_regs_wdata,
  output logic [3:0]            bridge_regs_strb,
  input  logic                  regs_bridge_done,
  input  logic [APB_DATA_W-1:0] regs_bridge_rdata,
  input  logic                  regs_bridge_err
);

  typedef enum logic [1:0] {
    APB_IDLE   = 2'd0,
    APB_SETTLE = 2'd1,
    APB_WAIT   = 2'd2,
    APB_DONE   = 2'd3
  } apb_state_e;

  typedef enum logic [1:0] {
    CORE_INIT = 2'd0,
    CORE_RUN  = 2'd1,
    CORE_BUSY = 2'd2
  } core_state_e;

  // APB-side state
  logic                  apb_rst_n;
  apb_state_e            apb_state_q;
  logic                  req_tgl_p_q;
  logic                  apb_ready_p_q;
  logic                  payload_write_q;
  logic [APB_ADDR_W-1:0] payload_addr_q;
  logic [APB_DATA_W-1:0] payload_wdata_q;
  logic [3:0]            payload_strb_q;
  logic                  pready_q;
  logic [2:0]            settle_count_q;
  logic                  pslverr_q;
  logic [APB_DATA_W-1:0] prdata_q;
  logic                  core_alive_p;
  logic                  core_ready_p;
  logic                  ack_tgl_p;
  logic                  core_seen_ready;
  logic                  request_issue;

  // Core-side state
  core_state_e           core_state_q;
  logic [$clog2(INIT_CYCLES+1)-1:0] init_count_q;
  logic                  ack_tgl_c_q;
  logic                  core_alive_c_q;
  logic                  core_ready_c_q;
  logic                  req_tgl_c;
  logic                  apb_ready_c;
  logic                  req_c_q;
  logic                  core_write_q;
  logic [APB_ADDR_W-1:0] core_addr_q;
  logic [APB_DATA_W-1:0] core_wdata_q;
  logic [3:0]            core_strb_q;
  logic [APB_DATA_W-1:0] rsp_rdata_c_q;
  logic                  rsp_err_c_q;
  logic                  response_load;

  // Release the APB reset
  sfr_reset_sync u_apb_reset_sync (
    .clk       (pclk),
    .rst_n_in  (presetn),
    .rst_n_out (apb_rst_n)
  );

  // Each side reads the other's reset level from a flop of the other side that its reset
  // clears, through a synchronizer that its own reset clears. The request toggle takes two
  // stages more than the APB reset level, and the acknowledge toggle one more than the core's
  // level, which APB_WAIT checks first. A toggle that a reset changed is then never acted on
  // before the reset itself.
  sfr_sync #(
    .WIDTH  (1),
    .STAGES (2)
  ) u_core_alive_to_apb (
    .clk   (pclk),
    .rst_n (apb_rst_n),
    .d     (core_alive_c_q),
    .q     (core_alive_p)
  );

  sfr_sync #(
    .WIDTH  (1),
    .STAGES (4)
  ) u_core_ready_to_apb (
    .clk   (pclk),
    .rst_n (apb_rst_n),
    .d     (core_ready_c_q),
    .q     (core_ready_p)
  );

  sfr_sync #(
    .WIDTH  (1),
    .STAGES (3)
  ) u_ack_to_apb (
    .clk   (pclk),
    .rst_n (apb_rst_n),
    .d     (ack_tgl_c_q),
    .q     (ack_tgl_p)
  );

  sfr_sync #(
    .WIDTH  (1),
    .STAGES (2)
  ) u_apb_ready_to_core (
    .clk   (clk),
    .rst_n (rst_n),
    .d     (apb_ready_p_q),
    .q     (apb_ready_c)
  );

  sfr_sync #(
    .WIDTH  (1),
    .STAGES (4)
  ) u_req_to_core (
    .clk   (clk),
    .rst_n (rst_n),
    .d     (req_tgl_p_q),
    .q     (req_tgl_c)
  );

  // Issue a request once the core is seen ready with no request of its own open
  assign core_seen_ready = core_alive_p && core_ready_p && (ack_tgl_p == req_tgl_p_q);
  assign request_issue   = psel && core_seen_ready
                         && ((apb_state_q == APB_IDLE) || (apb_state_q == APB_SETTLE));

  // APB side: one access at a time, answered from the core's response bundle
  always_ff @(posedge pclk or negedge apb_rst_n) begin
    if (!apb_rst_n) begin
      apb_state_q    <= APB_IDLE;
      req_tgl_p_q    <= 1'b0;
      apb_ready_p_q  <= 1'b0;
      pready_q       <= 1'b0;
      settle_count_q <= '0;
      pslverr_q      <= 1'b0;
      prdata_q       <= '0;
    end else begin
      apb_ready_p_q <= 1'b1;
      pready_q      <= 1'b0;
      pslverr_q     <= 1'b0;
      if (request_issue) begin
        req_tgl_p_q <= !req_tgl_p_q;
      end
      unique case (apb_state_q)
        // An access phase counts as a start too, because the setup phase can fall in the
        // cycles in which the APB reset release is still being synchronized
        APB_IDLE: begin
          if (psel) begin
            settle_count_q <= '0;
            apb_state_q    <= request_issue ? APB_WAIT : APB_SETTLE;
          end
        end

        // Wait for the two sides to agree after a reset of either. The core's
        // reset release reaches this side a few cycles late, so an access is
        // refused only when the core is still seen in reset after six cycles.
        APB_SETTLE: begin
          if (!core_alive_p) begin
            if (settle_count_q == 3'd5) begin
              pready_q    <= 1'b1;
              pslverr_q   <= 1'b1;
              prdata_q    <= '0;
              apb_state_q <= APB_DONE;
            end else begin
              settle_count_q <= settle_count_q + 1'b1;
            end
          end else if (request_issue) begin
            apb_state_q <= APB_WAIT;
          end
        end

        // The core's reset level is checked first, because a core reset also clears the
        // acknowledge toggle
        APB_WAIT: begin
          if (!core_alive_p || !core_ready_p) begin
            pready_q    <= 1'b1;
            pslverr_q   <= 1'b1;
            prdata_q    <= '0;
            apb_state_q <= APB_DONE;
          end else if (ack_tgl_p == req_tgl_p_q) begin
            pready_q    <= 1'b1;
            pslverr_q   <= rsp_err_c_q;
            prdata_q    <= rsp_rdata_c_q;
            apb_state_q <= APB_DONE;
          end
        end

        APB_DONE: begin
          apb_state_q <= APB_IDLE;
        end

        default: apb_state_q <= APB_IDLE;
      endcase
    end
  end

  // Hold the payload from the request until the next one. It has no reset, so that an APB
  // reset cannot change it while the core may be taking it.
  always_ff @(posedge pclk) begin
    if (request_issue) begin
      payload_write_q <= pwrite;
      payload_addr_q  <= paddr;
      payload_wdata_q <= pwdata;
      payload_strb_q  <= pstrb;
    end
  end

  assign pready  = pready_q;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  // PSEL alone starts an access, so the phase bit is not needed
  logic unused_ok;
  assign unused_ok = penable;

  // Core side: take the reference from the request toggle after reset, follow
  // it while the APB side is in reset, and serve a change otherwise
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_state_q   <= CORE_INIT;
      init_count_q   <= '0;
      ack_tgl_c_q    <= 1'b0;
      core_alive_c_q <= 1'b0;
      core_ready_c_q <= 1'b0;
      req_c_q        <= 1'b0;
      core_write_q   <= 1'b0;
      core_addr_q    <= '0;
      core_wdata_q   <= '0;
      core_strb_q    <= '0;
    end else begin
      core_alive_c_q <= 1'b1;
      req_c_q        <= 1'b0;
      unique case (core_state_q)
        CORE_INIT: begin
          ack_tgl_c_q <= req_tgl_c;
          if (init_count_q == INIT_CYCLES[$bits(init_count_q)-1:0]) begin
            core_ready_c_q <= 1'b1;
            core_state_q   <= CORE_RUN;
          end else begin
            init_count_q <= init_count_q + 1'b1;
          end
        end

        CORE_RUN: begin
          if (!apb_ready_c) begin
            ack_tgl_c_q <= req_tgl_c;
          end else if (req_tgl_c != ack_tgl_c_q) begin
            // Capture the payload, which has been stable since the toggle changed
            req_c_q      <= 1'b1;
            core_write_q <= payload_write_q;
            core_addr_q  <= payload_addr_q;
            core_wdata_q <= payload_wdata_q;
            core_strb_q  <= payload_strb_q;
            core_state_q <= CORE_BUSY;
          end
        end

        CORE_BUSY: begin
          if (regs_bridge_done) begin
            ack_tgl_c_q  <= req_tgl_c;
            core_state_q <= CORE_RUN;
          end
        end

        default: core_state_q <= CORE_INIT;
      endcase
    end
  end

  // Hold the response until the next one. It has no reset, so that a core reset cannot
  // change it while the APB side may be taking it.
  assign response_load = (core_state_q == CORE_BUSY) && regs_bridge_done;

  always_ff @(posedge clk) begin
    if (response_load) begin
      rsp_rdata_c_q <= regs_bridge_rdata;
      rsp_err_c_q   <= regs_bridge_err;
    end
  end

  // Register request
  assign bridge_regs_req   = req_c_q;
  assign bridge_regs_write = core_write_q;
  assign bridge_regs_addr  = core_addr_q;
  assign bridge_regs_wdata = core_wdata_q;
  assign bridge_regs_strb  = core_strb_q;

endmodule
