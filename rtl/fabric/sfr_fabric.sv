// Memory fabric

module sfr_fabric
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                                          clk,
  input  logic                                          rst_n,
  input  sfr_sup_cfg_t                                  ctrl_sup,
  input  logic          [NUM_CLIENTS-1:0]               client_fabric_req_valid,
  output logic          [NUM_CLIENTS-1:0]               client_fabric_req_ready,
  input  logic          [NUM_CLIENTS-1:0]               client_fabric_req_write,
  input  sfr_mem_req_t  [NUM_CLIENTS-1:0]               client_fabric_req,
  input  logic          [NUM_CLIENTS-1:0]               client_fabric_wdat_valid,
  output logic          [NUM_CLIENTS-1:0]               client_fabric_wdat_ready,
  input  sfr_mem_wdat_t [NUM_CLIENTS-1:0]               client_fabric_wdat,
  output logic          [NUM_CLIENTS-1:0]               fabric_client_rdat_valid,
  output sfr_mem_rdat_t                                 fabric_client_rdat,
  output logic          [NUM_CLIENTS-1:0]               fabric_client_bresp_valid,
  output sfr_mem_bresp_t                                fabric_client_bresp,
  output logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0]  fabric_sched_busy,
  output sfr_head_evt_t [NUM_HEADS-1:0]                 fabric_ctrl_evt,
  output logic [AXI_ID_W-1:0]                           m_axi_awid,
  output logic [AXI_ADDR_W-1:0]                         m_axi_awaddr,
  output logic [AXI_LEN_W-1:0]                          m_axi_awlen,
  output logic [2:0]                                    m_axi_awsize,
  output logic [1:0]                                    m_axi_awburst,
  output logic [3:0]                                    m_axi_awcache,
  output logic [2:0]                                    m_axi_awprot,
  output logic                                          m_axi_awvalid,
  input  logic                                          m_axi_awready,
  output logic [AXI_DATA_W-1:0]                         m_axi_wdata,
  output logic [AXI_STRB_W-1:0]                         m_axi_wstrb,
  output logic                                          m_axi_wlast,
  output logic                                          m_axi_wvalid,
  input  logic                                          m_axi_wready,
  input  logic [AXI_ID_W-1:0]                           m_axi_bid,
  input  logic [1:0]                                    m_axi_bresp,
  input  logic                                          m_axi_bvalid,
  output logic                                          m_axi_bready,
  output logic [AXI_ID_W-1:0]                           m_axi_arid,
  output logic [AXI_ADDR_W-1:0]                         m_axi_araddr,
  output logic [AXI_LEN_W-1:0]                          m_axi_arlen,
  output logic [2:0]                                    m_axi_arsize,
  output logic [1:0]                                    m_axi_arburst,
  output logic [3:0]                                    m_axi_arcache,
  output logic [2:0]                                    m_axi_arprot,
  output logic                                          m_axi_arvalid,
  input  logic                                          m_axi_arready,
  input  logic [AXI_ID_W-1:0]                           m_axi_rid,
  input  logic [AXI_DATA_W-1:0]                         m_axi_rdata,
  input  logic [1:0]                                    m_axi_rresp,
  input  logic                                          m_axi_rlast,
  input  logic                                          m_axi_rvalid,
  output logic                                          m_axi_rready
);
  assign client_fabric_req_ready = '0; assign client_fabric_wdat_ready = '0; assign fabric_client_rdat_valid = '0;
  assign fabric_client_rdat = '0; assign fabric_client_bresp_valid = '0; assign fabric_client_bresp = '0;
  assign fabric_sched_busy = '0; assign fabric_ctrl_evt = '0;
  assign m_axi_awid = '0; assign m_axi_awaddr = '0; assign m_axi_awlen = '0; assign m_axi_awsize = '0;
  assign m_axi_awburst = '0; assign m_axi_awcache = '0; assign m_axi_awprot = '0; assign m_axi_awvalid = 1'b0;
  assign m_axi_wdata = '0; assign m_axi_wstrb = '0; assign m_axi_wlast = 1'b0; assign m_axi_wvalid = 1'b0;
  assign m_axi_bready = 1'b1; assign m_axi_arid = '0; assign m_axi_araddr = '0; assign m_axi_arlen = '0;
  assign m_axi_arsize = '0; assign m_axi_arburst = '0; assign m_axi_arcache = '0; assign m_axi_arprot = '0;
  assign m_axi_arvalid = 1'b0; assign m_axi_rready = 1'b1;
endmodule
