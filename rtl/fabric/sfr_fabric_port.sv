// Memory fabric request port with firewall

module sfr_fabric_port
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic                                  port_active,
  input  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0]  window_base,
  input  logic [NUM_HEADS-1:0][AXI_ADDR_W:0]    window_end,

  input  logic                                  client_port_req_valid,
  output logic                                  client_port_req_ready,
  input  logic                                  client_port_req_write,
  input  sfr_mem_req_t                          client_port_req,

  output logic                                  port_arb_valid_s3,
  output logic                                  port_arb_write_s3,
  output logic                                  port_arb_pass_s3,
  output sfr_mem_req_t                          port_arb_req_s3,
  output logic                                  port_arb_firewall_s3,
  input  logic                                  arb_port_pop
);

  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int HEAD_IDX_W = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1;

  logic         valid_s1_q;
  logic         write_s1_q;
  sfr_mem_req_t req_s1_q;

  logic                  valid_s2_q;
  logic                  write_s2_q;
  sfr_mem_req_t          req_s2_q;
  logic [AXI_ADDR_W:0]   end_s2_q;
  logic                  low_ok_s2_q;
  logic                  page_ok_s2_q;

  logic         valid_s3_q;
  logic         write_s3_q;
  logic         pass_s3_q;
  logic         firewall_s3_q;
  sfr_mem_req_t req_s3_q;

  logic         advance_s1;
  logic         advance_s2;
  logic         accept;

  logic                  head_ok_s1;
  logic [AXI_ADDR_W:0]   end_s1;
  logic [AXI_ADDR_W:0]   burst_bytes_s1;
  logic [HEAD_IDX_W-1:0] head_s1;
  logic [HEAD_IDX_W-1:0] head_s2;
  logic                  low_ok_s1;
  logic [7:0]            page_last_s1;
  logic                  unused_ok;
  logic                  head_ok_s2;
  logic                  pass_s2;

  // Stage hand-over
  assign advance_s2            = valid_s2_q && (!valid_s3_q || arb_port_pop);
  assign advance_s1            = valid_s1_q && (!valid_s2_q || advance_s2);
  assign client_port_req_ready = port_active && (!valid_s1_q || advance_s1);
  assign accept                = client_port_req_valid && client_port_req_ready;

  // Burst end and lower bound
  assign head_s1        = req_s1_q.tag.head[HEAD_IDX_W-1:0];
  assign burst_bytes_s1 = ((AXI_ADDR_W + 1)'(req_s1_q.len) + 1'b1) << BEAT_SHIFT;
  assign head_ok_s1   = (32'(req_s1_q.tag.head) < 32'(NUM_HEADS));
  assign end_s1       = {1'b0, req_s1_q.addr} + burst_bytes_s1;
  assign low_ok_s1    = head_ok_s1
                      && (req_s1_q.addr >= window_base[head_s1]);
  assign page_last_s1 = {1'b0, req_s1_q.addr[11:BEAT_SHIFT]} + 8'(req_s1_q.len);

  // Upper bound
  assign head_s2    = req_s2_q.tag.head[HEAD_IDX_W-1:0];
  assign head_ok_s2 = (32'(req_s2_q.tag.head) < 32'(NUM_HEADS));
  assign pass_s2    = head_ok_s2 && low_ok_s2_q && page_ok_s2_q
                    && (end_s2_q <= window_end[head_s2]);

  // Stage valid flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q    <= 1'b0;
      valid_s2_q    <= 1'b0;
      valid_s3_q    <= 1'b0;
      firewall_s3_q <= 1'b0;
    end else begin
      if (accept || advance_s1) begin
        valid_s1_q <= accept;
      end
      if (advance_s1 || advance_s2) begin
        valid_s2_q <= advance_s1;
      end
      if (advance_s2 || arb_port_pop) begin
        valid_s3_q <= advance_s2;
      end
      firewall_s3_q <= advance_s2 && !pass_s2;
    end
  end

  // Stage payloads
  always_ff @(posedge clk) begin
    if (accept) begin
      write_s1_q <= client_port_req_write;
      req_s1_q   <= client_port_req;
    end
    if (advance_s1) begin
      write_s2_q   <= write_s1_q;
      req_s2_q     <= req_s1_q;
      end_s2_q     <= end_s1;
      low_ok_s2_q  <= low_ok_s1;
      page_ok_s2_q <= !page_last_s1[7] && (req_s1_q.addr[BEAT_SHIFT-1:0] == '0);
    end
    if (advance_s2) begin
      write_s3_q <= write_s2_q;
      req_s3_q   <= req_s2_q;
      pass_s3_q  <= pass_s2;
    end
  end

  assign unused_ok = ^page_last_s1[6:0];

  assign port_arb_valid_s3    = valid_s3_q;
  assign port_arb_write_s3    = write_s3_q;
  assign port_arb_pass_s3     = pass_s3_q;
  assign port_arb_req_s3      = req_s3_q;
  assign port_arb_firewall_s3 = firewall_s3_q;

endmodule
