// Testbench APB host

module sfr_tb_apb_host
  import sfr_pkg::*;
(
  input  logic                  pclk,
  input  logic                  presetn,
  output logic                  psel,
  output logic                  penable,
  output logic                  pwrite,
  output logic [APB_ADDR_W-1:0] paddr,
  output logic [APB_DATA_W-1:0] pwdata,
  output logic [3:0]            pstrb,
  output logic [2:0]            pprot,
  input  logic                  pready,
  input  logic [APB_DATA_W-1:0] prdata,
  input  logic                  pslverr
);

  localparam int READY_TIMEOUT = 4000;

  int unsigned error_count;
  int unsigned access_count;
  int unsigned aborted_count;
  int unsigned wait_states;
  bit          start_now;
  semaphore    bus_lock;

  initial begin
    psel         = 1'b0;
    penable      = 1'b0;
    pwrite       = 1'b0;
    paddr        = '0;
    pwdata       = '0;
    pstrb        = 4'hf;
    pprot        = 3'b000;
    error_count  = 0;
    access_count = 0;
    aborted_count = 0;
    wait_states  = 0;
    start_now    = 1'b0;
    bus_lock     = new(1);
  end

  // Run one access and return its response
  task automatic access(input logic write, input logic [APB_ADDR_W-1:0] addr,
                        input logic [31:0] wdata, output logic [31:0] rdata,
                        output logic slverr, output logic timed_out);
    int waited;

    // An access right after a reset release starts in the release's own cycle
    if (start_now) start_now = 1'b0;
    else @(posedge pclk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= wdata;
    pstrb   <= 4'hf;
    @(posedge pclk);
    penable <= 1'b1;
    waited = 0;
    timed_out = 1'b0;
    do begin
      @(posedge pclk);
      waited++;
      if (!presetn) begin
        aborted_count++;
        break;
      end
      if (waited > READY_TIMEOUT) begin
        timed_out = 1'b1;
        break;
      end
    end while (!pready);
    wait_states = waited - 1;
    rdata   = prdata;
    slverr  = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    access_count++;
  endtask

  // Write and check the response
  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic expect_error);
    logic [31:0] unused;
    logic        slverr;
    logic        timed_out;
    access(1'b1, addr, data, unused, slverr, timed_out);
    if (timed_out) begin
      error_count++;
      $display("%t APB ERROR: write %h timed out waiting for PREADY", $time, addr);
    end else if (slverr !== expect_error) begin
      error_count++;
      $display("%t APB ERROR: write %h data %h PSLVERR=%b, expected %b", $time, addr, data,
               slverr, expect_error);
    end
  endtask

  // Read and check the response, data compared under mask
  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                      input logic expect_error);
    logic slverr;
    logic timed_out;
    access(1'b0, addr, '0, data, slverr, timed_out);
    if (timed_out) begin
      error_count++;
      $display("%t APB ERROR: read %h timed out waiting for PREADY", $time, addr);
    end else if (!presetn) begin
      $display("%t APB: read %h cut short by the APB reset", $time, addr);
    end else if (slverr !== expect_error) begin
      error_count++;
      $display("%t APB ERROR: read %h PSLVERR=%b, expected %b", $time, addr, slverr,
               expect_error);
    end
  endtask

  // Read with any response, as an access that a reset may cut
  task automatic read_any(input logic [APB_ADDR_W-1:0] addr);
    logic [31:0] data;
    logic slverr;
    logic timed_out;
    access(1'b0, addr, '0, data, slverr, timed_out);
    if (timed_out) begin
      error_count++;
      $display("%t APB ERROR: read %h timed out waiting for PREADY", $time, addr);
    end else begin
      $display("%t APB: read %h ended with PSLVERR=%b data %h", $time, addr, slverr, data);
    end
  endtask

  task automatic read_check(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask);
    logic [31:0] data;
    read(addr, data, 1'b0);
    if ((data & mask) !== (expected & mask)) begin
      error_count++;
      $display("%t APB ERROR: read %h gave %h, expected %h under mask %h", $time, addr, data,
               expected, mask);
    end
  endtask

  // Run one access and check its response, its read data under mask and its wait states
  task automatic access_check(input logic write, input logic [APB_ADDR_W-1:0] addr,
                              input logic [31:0] data, input logic [31:0] mask,
                              input logic expect_error, input int unsigned max_wait);
    logic [31:0] rdata;
    logic        slverr;
    logic        timed_out;
    access(write, addr, write ? data : '0, rdata, slverr, timed_out);
    if (timed_out) begin
      error_count++;
      $display("%t APB ERROR: %s %h timed out waiting for PREADY", $time,
               write ? "write" : "read", addr);
      return;
    end
    $display("%t APB: %s %h ended after %0d wait states with PSLVERR=%b data %h", $time,
             write ? "write" : "read", addr, wait_states, slverr, write ? data : rdata);
    if (slverr !== expect_error) begin
      error_count++;
      $display("%t APB ERROR: %s %h PSLVERR=%b, expected %b", $time, write ? "write" : "read",
               addr, slverr, expect_error);
    end
    if (wait_states > max_wait) begin
      error_count++;
      $display("%t APB ERROR: %s %h took %0d wait states, at most %0d allowed", $time,
               write ? "write" : "read", addr, wait_states, max_wait);
    end
    if (!write && !expect_error && (rdata & mask) !== (data & mask)) begin
      error_count++;
      $display("%t APB ERROR: read %h gave %h, expected %h under mask %h", $time, addr, rdata,
               data, mask);
    end
  endtask

endmodule
