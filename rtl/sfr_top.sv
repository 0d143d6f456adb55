// Silverfish-RSP top level

module sfr_top
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS       = NUM_HEADS_MAX,
  parameter int RANGE_FFT_SIZE  = RANGE_FFT_MAX,
  parameter int DOPPLER_FFT_SIZE = DOPPLER_FFT_MAX,
  parameter int RX_NUM          = RX_MAX,
  parameter int TX_NUM          = TX_MAX,
  parameter int TILE_SIZE       = TILE_SAMPLES,
  parameter int POINTS_NUM      = POINTS_MAX
) (
  input  logic                                  clk,
  input  logic                                  rst_n,
  input  logic                                  pclk,
  input  logic                                  presetn,

  // Sensor streams
  input  logic [NUM_HEADS-1:0][127:0]           s_axis_tdata,
  input  logic [NUM_HEADS-1:0][3:0]             s_axis_tuser,
  input  logic [NUM_HEADS-1:0]                  s_axis_tlast,
  input  logic [NUM_HEADS-1:0]                  s_axis_tvalid,
  output logic [NUM_HEADS-1:0]                  s_axis_tready,

  // APB4 slave
  input  logic                                  psel,
  input  logic                                  penable,
  input  logic                                  pwrite,
  input  logic [APB_ADDR_W-1:0]                 paddr,
  input  logic [APB_DATA_W-1:0]                 pwdata,
  input  logic [3:0]                            pstrb,
  input  logic [2:0]                            pprot,
  output logic                                  pready,
  output logic [APB_DATA_W-1:0]                 prdata,
  output logic                                  pslverr,

  // AXI4 master
  output logic [AXI_ID_W-1:0]                   m_axi_awid,
  output logic [AXI_ADDR_W-1:0]                 m_axi_awaddr,
  output logic [AXI_LEN_W-1:0]                  m_axi_awlen,
  output logic [2:0]                            m_axi_awsize,
  output logic [1:0]                            m_axi_awburst,
  output logic [3:0]                            m_axi_awcache,
  output logic [2:0]                            m_axi_awprot,
  output logic                                  m_axi_awvalid,
  input  logic                                  m_axi_awready,
  output logic [AXI_DATA_W-1:0]                 m_axi_wdata,
  output logic [AXI_STRB_W-1:0]                 m_axi_wstrb,
  output logic                                  m_axi_wlast,
  output logic                                  m_axi_wvalid,
  input  logic                                  m_axi_wready,
  input  logic [AXI_ID_W-1:0]                   m_axi_bid,
  input  logic [1:0]                            m_axi_bresp,
  input  logic                                  m_axi_bvalid,
  output logic                                  m_axi_bready,
  output logic [AXI_ID_W-1:0]                   m_axi_arid,
  output logic [AXI_ADDR_W-1:0]                 m_axi_araddr,
  output logic [AXI_LEN_W-1:0]                  m_axi_arlen,
  output logic [2:0]                            m_axi_arsize,
  output logic [1:0]                            m_axi_arburst,
  output logic [3:0]                            m_axi_arcache,
  output logic [2:0]                            m_axi_arprot,
  output logic                                  m_axi_arvalid,
  input  logic                                  m_axi_arready,
  input  logic [AXI_ID_W-1:0]                   m_axi_rid,
  input  logic [AXI_DATA_W-1:0]                 m_axi_rdata,
  input  logic [1:0]                            m_axi_rresp,
  input  logic                                  m_axi_rlast,
  input  logic                                  m_axi_rvalid,
  output logic                                  m_axi_rready,

  // Interrupts
  output logic [NUM_HEADS-1:0]                  irq_head,
  output logic                                  irq_safety
);

  logic core_rst_n;

  // Control outputs
  sfr_cfg_t      [NUM_HEADS-1:0]                 ctrl_cfg_next;
  sfr_sup_cfg_t                                  ctrl_sup;
  sfr_ring_cfg_t [NUM_HEADS-1:0]                 ctrl_ring;
  logic          [NUM_HEADS-1:0]                 ctrl_head_run;
  logic          [NUM_HEADS-1:0]                 ctrl_sched_member;
  logic          [NUM_HEADS-1:0]                 ctrl_sched_abort;
  logic                                          ctrl_tbl_wr_valid;
  sfr_tbl_wr_t                                   ctrl_tbl_wr;

  // Scheduler state views
  sfr_cfg_t        [NUM_HEADS-1:0][NUM_SLOTS-1:0]               sched_snap;
  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0]  sched_slot_epoch;
  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0][FRAME_W-1:0]  sched_slot_frame;
  sfr_slot_state_e [NUM_HEADS-1:0][NUM_SLOTS-1:0]               sched_slot_state;
  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]               sched_slot_sat;
  logic            [NUM_HEADS-1:0][NUM_SLOTS-1:0]               sched_slot_late;
  logic            [NUM_HEADS-1:0]                              sched_head_purge;
  logic            [NUM_HEADS-1:0]                              sched_ctrl_drained;
  sfr_sched_stat_t [NUM_HEADS-1:0]                              sched_ctrl_stat;
  sfr_head_evt_t   [NUM_HEADS-1:0]                              sched_ctrl_evt;

  // Frame boundaries from ingest
  logic [NUM_HEADS-1:0]                          sched_ingest_slot_free;
  logic [NUM_HEADS-1:0]                          sched_ingest_slot;
  logic [NUM_HEADS-1:0]                          ingest_sched_frame_start;
  logic [NUM_HEADS-1:0]                          ingest_sched_frame_accept;
  logic [NUM_HEADS-1:0]                          ingest_sched_frame_end;
  logic [NUM_HEADS-1:0]                          ingest_sched_frame_drop;
  sfr_head_evt_t [NUM_HEADS-1:0]                 ingest_ctrl_evt;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][13:0]     ingest_slot_wide;

  // Range dispatch
  logic [NUM_HEADS-1:0]                          ingest_sched_cc_ready;
  logic [1:0]                                    ingest_sched_pipe_ready;
  logic [NUM_HEADS-1:0]                          ingest_sched_input_done;
  logic                                          sched_range_valid;
  sfr_range_dispatch_t                           sched_range_dispatch;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]           ingest_sched_busy;

  // Ingest to range pipelines
  logic [1:0]                                    ingest_range_valid;
  sfr_range_in_t [1:0]                           ingest_range_beat;

  // Range pipelines to cube writer
  logic [1:0]                                    range_cube_valid;
  sfr_range_out_t [1:0]                          range_cube_beat;
  logic [1:0]                                    range_sched_done_valid;
  logic [1:0][HEAD_W-1:0]                        range_sched_done_head;
  logic [1:0]                                    range_sat_valid;
  sfr_sat_evt_t [1:0]                            range_sat;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]           range_sched_busy;

  // Cube writer
  logic [NUM_HEADS-1:0]                          cube_sched_room;
  logic                                          cube_sched_written_valid;
  sfr_tag_t                                      cube_sched_written;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]           cube_sched_busy;

  // Doppler engine
  logic                                          sched_doppler_valid;
  sfr_doppler_job_t                              sched_doppler_job;
  logic                                          doppler_sched_ready;
  logic                                          doppler_sched_fence_valid;
  sfr_doppler_job_t                              doppler_sched_fence;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]           doppler_sched_busy;
  logic                                          doppler_sched_hold_valid;
  sfr_doppler_hold_t                             doppler_sched_hold;
  logic                                          doppler_sat_valid;
  sfr_sat_evt_t                                  doppler_sat;
  logic                                          doppler_detect_valid;
  logic                                          doppler_detect_ready;
  sfr_nci_t                                      doppler_detect_nci;

  // Detection
  logic [NUM_HEADS-1:0]                          detect_sched_line_room;
  logic [NUM_HEADS-1:0]                          detect_sched_cell_valid;
  sfr_cell_t [NUM_HEADS-1:0]                     detect_sched_cell;
  logic                                          sched_detect_pop_valid;
  logic [HEAD_W-1:0]                             sched_detect_pop_head;
  logic                                          detect_angle_valid;
  sfr_cell_t                                     detect_angle_cell;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]           detect_sched_busy;
  sfr_head_evt_t [NUM_HEADS-1:0]                 detect_ctrl_evt;

  // Angle engine
  logic                                          angle_sched_ready;
  logic                                          angle_sched_frame_done_valid;
  sfr_tag_t                                      angle_sched_frame_done;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]           angle_sched_busy;
  logic                                          angle_sched_hold_valid;
  sfr_angle_hold_t                               angle_sched_hold;
  logic                                          angle_sat_valid;
  sfr_sat_evt_t                                  angle_sat;
  logic                                          angle_output_valid;
  logic                                          angle_output_ready;
  sfr_rec_msg_t                                  angle_output_msg;

  // Point output
  logic [NUM_HEADS-1:0]                          output_sched_room;
  logic                                          output_sched_summary_valid;
  sfr_tag_t                                      output_sched_summary;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]           output_sched_busy;
  logic [NUM_HEADS-1:0][31:0]                    output_ctrl_wr_ptr;
  sfr_head_evt_t [NUM_HEADS-1:0]                 output_ctrl_evt;

  // Memory clients
  logic [NUM_CLIENTS-1:0]                        client_fabric_req_valid;
  logic [NUM_CLIENTS-1:0]                        client_fabric_req_ready;
  logic [NUM_CLIENTS-1:0]                        client_fabric_req_write;
  sfr_mem_req_t [NUM_CLIENTS-1:0]                client_fabric_req;
  logic [NUM_CLIENTS-1:0]                        client_fabric_wdat_valid;
  logic [NUM_CLIENTS-1:0]                        client_fabric_wdat_ready;
  sfr_mem_wdat_t [NUM_CLIENTS-1:0]               client_fabric_wdat;
  logic [NUM_CLIENTS-1:0]                        fabric_client_rdat_valid;
  sfr_mem_rdat_t                                 fabric_client_rdat;
  logic [NUM_CLIENTS-1:0]                        fabric_client_bresp_valid;
  sfr_mem_bresp_t                                fabric_client_bresp;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]           fabric_sched_busy;
  sfr_head_evt_t [NUM_HEADS-1:0]                 fabric_ctrl_evt;
  logic [NUM_HEADS-1:0]                          fabric_cube_stream_open;
  logic [NUM_HEADS-1:0]                          fabric_doppler_rd_room;
  logic [NUM_HEADS-1:0]                          fabric_doppler_wr_room;
  logic [NUM_HEADS-1:0]                          cube_fabric_stream_take;
  logic [NUM_HEADS-1:0][3:0]                     cube_fabric_stream_len;

  sfr_head_evt_t [NUM_HEADS-1:0]                 unit_ctrl_evt;

  // SECDED reports in RAM group order, and the injection request
  localparam int ECC_PORT_RANGE_FFT = ECC_RAM_FFT_DELAY;
  localparam int ECC_PORT_DOPPLER_FFT = ECC_RAM_FFT_DELAY + 1;
  localparam int ECC_PORT_ANGLE_FFT = ECC_RAM_FFT_DELAY + 2;
  localparam int ECC_PORTS = ECC_RAM_FFT_DELAY + 3;

  sfr_ecc_evt_t [ECC_PORTS-1:0]                  ram_ctrl_ecc;
  sfr_ecc_ctl_t                                  ctrl_ram_ecc;

  sfr_top_glue #(
    .NUM_HEADS(NUM_HEADS)
  ) u_glue (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .core_rst_n               (core_rst_n),
    .ingest_ctrl_evt          (ingest_ctrl_evt),
    .detect_ctrl_evt          (detect_ctrl_evt),
    .output_ctrl_evt          (output_ctrl_evt),
    .fabric_ctrl_evt          (fabric_ctrl_evt),
    .sched_ctrl_evt           (sched_ctrl_evt),
    .unit_ctrl_evt            (unit_ctrl_evt),
    .cube_fabric_req_write    (client_fabric_req_write[CLIENT_CUBE]),
    .output_fabric_req_write  (client_fabric_req_write[CLIENT_OUTPUT]),
    .angle_fabric_req_write   (client_fabric_req_write[CLIENT_ANGLE]),
    .angle_fabric_wdat_valid  (client_fabric_wdat_valid[CLIENT_ANGLE]),
    .angle_fabric_wdat        (client_fabric_wdat[CLIENT_ANGLE]),
    .fabric_cube_rdat_valid   (fabric_client_rdat_valid[CLIENT_CUBE]),
    .fabric_output_rdat_valid (fabric_client_rdat_valid[CLIENT_OUTPUT]),
    .fabric_angle_bresp_valid (fabric_client_bresp_valid[CLIENT_ANGLE]),
    .angle_fabric_wdat_ready  (client_fabric_wdat_ready[CLIENT_ANGLE])
  );

  sfr_ctrl #(
    .NUM_HEADS        (NUM_HEADS),
    .RANGE_FFT_SIZE   (RANGE_FFT_SIZE),
    .DOPPLER_FFT_SIZE (DOPPLER_FFT_SIZE),
    .RX_NUM           (RX_NUM),
    .TX_NUM           (TX_NUM),
    .POINTS_NUM       (POINTS_NUM),
    .TILE_SIZE        (TILE_SIZE),
    .ECC_PORTS        (ECC_PORTS)
  ) u_ctrl (
    .clk                (clk),
    .rst_n              (core_rst_n),
    .pclk               (pclk),
    .presetn            (presetn),
    .psel               (psel),
    .penable            (penable),
    .pwrite             (pwrite),
    .paddr              (paddr),
    .pwdata             (pwdata),
    .pstrb              (pstrb),
    .pprot              (pprot),
    .pready             (pready),
    .prdata             (prdata),
    .pslverr            (pslverr),
    .ctrl_cfg_next      (ctrl_cfg_next),
    .ctrl_sup           (ctrl_sup),
    .ctrl_ring          (ctrl_ring),
    .ctrl_head_run      (ctrl_head_run),
    .ctrl_sched_member  (ctrl_sched_member),
    .ctrl_sched_abort   (ctrl_sched_abort),
    .ctrl_tbl_wr_valid  (ctrl_tbl_wr_valid),
    .ctrl_tbl_wr        (ctrl_tbl_wr),
    .ingest_frame_start (ingest_sched_frame_start),
    .ingest_frame_accept(ingest_sched_frame_accept),
    .sched_snap         (sched_snap),
    .sched_slot_state   (sched_slot_state),
    .sched_ctrl_drained (sched_ctrl_drained),
    .sched_ctrl_stat    (sched_ctrl_stat),
    .range_sat_valid    (range_sat_valid),
    .range_sat          (range_sat),
    .doppler_sat_valid  (doppler_sat_valid),
    .doppler_sat        (doppler_sat),
    .angle_sat_valid    (angle_sat_valid),
    .angle_sat          (angle_sat),
    .output_ctrl_wr_ptr (output_ctrl_wr_ptr),
    .unit_ctrl_evt      (unit_ctrl_evt),
    .ram_ctrl_ecc       (ram_ctrl_ecc),
    .ctrl_ram_ecc       (ctrl_ram_ecc),
    .irq_head           (irq_head),
    .irq_safety         (irq_safety)
  );

  sfr_sched #(
    .NUM_HEADS (NUM_HEADS),
    .TILE_SIZE (TILE_SIZE)
  ) u_sched (
    .clk                          (clk),
    .rst_n                        (core_rst_n),
    .ctrl_cfg_next                (ctrl_cfg_next),
    .ctrl_sup                     (ctrl_sup),
    .ctrl_head_run                (ctrl_head_run),
    .ctrl_sched_member            (ctrl_sched_member),
    .ctrl_sched_abort             (ctrl_sched_abort),
    .sched_snap                   (sched_snap),
    .sched_slot_epoch             (sched_slot_epoch),
    .sched_slot_frame             (sched_slot_frame),
    .sched_slot_state             (sched_slot_state),
    .sched_slot_sat               (sched_slot_sat),
    .sched_slot_late              (sched_slot_late),
    .sched_head_purge             (sched_head_purge),
    .sched_ctrl_drained           (sched_ctrl_drained),
    .sched_ctrl_stat              (sched_ctrl_stat),
    .sched_ctrl_evt               (sched_ctrl_evt),
    .sched_ingest_slot_free       (sched_ingest_slot_free),
    .sched_ingest_slot            (sched_ingest_slot),
    .ingest_sched_frame_start     (ingest_sched_frame_start),
    .ingest_sched_frame_accept    (ingest_sched_frame_accept),
    .ingest_sched_frame_end       (ingest_sched_frame_end),
    .ingest_sched_frame_drop      (ingest_sched_frame_drop),
    .ingest_sched_cc_ready        (ingest_sched_cc_ready),
    .ingest_sched_pipe_ready      (ingest_sched_pipe_ready),
    .ingest_sched_input_done      (ingest_sched_input_done),
    .ingest_sched_busy            (ingest_sched_busy),
    .sched_range_valid            (sched_range_valid),
    .sched_range_dispatch         (sched_range_dispatch),
    .range_sched_done_valid       (range_sched_done_valid),
    .range_sched_done_head        (range_sched_done_head),
    .range_sat_valid              (range_sat_valid),
    .range_sat                    (range_sat),
    .range_sched_busy             (range_sched_busy),
    .cube_sched_room              (cube_sched_room),
    .cube_sched_written_valid     (cube_sched_written_valid),
    .cube_sched_written           (cube_sched_written),
    .cube_sched_busy              (cube_sched_busy),
    .sched_doppler_valid          (sched_doppler_valid),
    .sched_doppler_job            (sched_doppler_job),
    .doppler_sched_ready          (doppler_sched_ready),
    .doppler_sched_fence_valid    (doppler_sched_fence_valid),
    .doppler_sched_fence          (doppler_sched_fence),
    .doppler_sched_busy           (doppler_sched_busy),
    .doppler_sched_hold_valid     (doppler_sched_hold_valid),
    .doppler_sched_hold           (doppler_sched_hold),
    .doppler_sat_valid            (doppler_sat_valid),
    .doppler_sat                  (doppler_sat),
    .detect_sched_line_room       (detect_sched_line_room),
    .detect_sched_cell_valid      (detect_sched_cell_valid),
    .detect_sched_cell            (detect_sched_cell),
    .sched_detect_pop_valid       (sched_detect_pop_valid),
    .sched_detect_pop_head        (sched_detect_pop_head),
    .detect_sched_busy            (detect_sched_busy),
    .angle_sched_ready            (angle_sched_ready),
    .angle_sched_frame_done_valid (angle_sched_frame_done_valid),
    .angle_sched_frame_done       (angle_sched_frame_done),
    .angle_sched_busy             (angle_sched_busy),
    .angle_sched_hold_valid       (angle_sched_hold_valid),
    .angle_sched_hold             (angle_sched_hold),
    .angle_sat_valid              (angle_sat_valid),
    .angle_sat                    (angle_sat),
    .output_sched_room            (output_sched_room),
    .output_sched_summary_valid   (output_sched_summary_valid),
    .output_sched_summary         (output_sched_summary),
    .output_sched_busy            (output_sched_busy),
    .fabric_sched_busy            (fabric_sched_busy)
  );

  sfr_ingest #(
    .NUM_HEADS      (NUM_HEADS),
    .RANGE_FFT_SIZE (RANGE_FFT_SIZE)
  ) u_ingest (
    .clk                       (clk),
    .rst_n                     (core_rst_n),
    .s_axis_tdata              (s_axis_tdata),
    .s_axis_tuser              (s_axis_tuser),
    .s_axis_tlast              (s_axis_tlast),
    .s_axis_tvalid             (s_axis_tvalid),
    .s_axis_tready             (s_axis_tready),
    .ctrl_cfg_next             (ctrl_cfg_next),
    .ctrl_head_run             (ctrl_head_run),
    .ctrl_tbl_wr_valid         (ctrl_tbl_wr_valid),
    .ctrl_tbl_wr               (ctrl_tbl_wr),
    .sched_snap                (sched_snap),
    .sched_slot_epoch          (sched_slot_epoch),
    .sched_head_purge          (sched_head_purge),
    .sched_ingest_slot_free    (sched_ingest_slot_free),
    .sched_ingest_slot         (sched_ingest_slot),
    .ingest_sched_frame_start  (ingest_sched_frame_start),
    .ingest_sched_frame_accept (ingest_sched_frame_accept),
    .ingest_sched_frame_end    (ingest_sched_frame_end),
    .ingest_sched_frame_drop   (ingest_sched_frame_drop),
    .ingest_sched_cc_ready     (ingest_sched_cc_ready),
    .ingest_sched_pipe_ready   (ingest_sched_pipe_ready),
    .ingest_sched_input_done   (ingest_sched_input_done),
    .ingest_sched_busy         (ingest_sched_busy),
    .sched_range_valid         (sched_range_valid),
    .sched_range_dispatch      (sched_range_dispatch),
    .ingest_range_valid        (ingest_range_valid),
    .ingest_range_beat         (ingest_range_beat),
    .ingest_ctrl_evt           (ingest_ctrl_evt),
    .ingest_slot_wide          (ingest_slot_wide),
    .ctrl_ingest_ecc           (ctrl_ram_ecc),
    .ingest_ctrl_ecc           (ram_ctrl_ecc[ECC_RAM_INGEST_WINDOW:ECC_RAM_INGEST_BUFFER])
  );

  sfr_range #(
    .NUM_HEADS      (NUM_HEADS),
    .RANGE_FFT_SIZE (RANGE_FFT_SIZE)
  ) u_range (
    .clk                    (clk),
    .rst_n                  (core_rst_n),
    .ingest_range_valid     (ingest_range_valid),
    .ingest_range_beat      (ingest_range_beat),
    .range_cube_valid       (range_cube_valid),
    .range_cube_beat        (range_cube_beat),
    .range_sched_done_valid (range_sched_done_valid),
    .range_sched_done_head  (range_sched_done_head),
    .range_sat_valid        (range_sat_valid),
    .range_sat              (range_sat),
    .range_sched_busy       (range_sched_busy),
    .ctrl_range_ecc         (ctrl_ram_ecc),
    .range_ctrl_ecc         (ram_ctrl_ecc[ECC_PORT_RANGE_FFT])
  );

  sfr_cube_writer #(
    .NUM_HEADS      (NUM_HEADS),
    .RANGE_FFT_SIZE (RANGE_FFT_SIZE),
    .RX_NUM         (RX_NUM),
    .TILE_SIZE      (TILE_SIZE)
  ) u_cube_writer (
    .clk                      (clk),
    .rst_n                    (core_rst_n),
    .range_cube_valid         (range_cube_valid),
    .range_cube_beat          (range_cube_beat),
    .sched_snap               (sched_snap),
    .sched_slot_epoch         (sched_slot_epoch),
    .sched_head_purge         (sched_head_purge),
    .sched_range_valid        (sched_range_valid),
    .sched_range_dispatch     (sched_range_dispatch),
    .cube_sched_room          (cube_sched_room),
    .cube_sched_written_valid (cube_sched_written_valid),
    .cube_sched_written       (cube_sched_written),
    .cube_sched_busy          (cube_sched_busy),
    .cube_fabric_req_valid    (client_fabric_req_valid[CLIENT_CUBE]),
    .cube_fabric_req_ready    (client_fabric_req_ready[CLIENT_CUBE]),
    .cube_fabric_req          (client_fabric_req[CLIENT_CUBE]),
    .cube_fabric_wdat_valid   (client_fabric_wdat_valid[CLIENT_CUBE]),
    .cube_fabric_wdat_ready   (client_fabric_wdat_ready[CLIENT_CUBE]),
    .cube_fabric_wdat         (client_fabric_wdat[CLIENT_CUBE]),
    .fabric_cube_bresp_valid  (fabric_client_bresp_valid[CLIENT_CUBE]),
    .fabric_cube_bresp        (fabric_client_bresp),
    .fabric_cube_stream_open  (fabric_cube_stream_open),
    .cube_fabric_stream_take  (cube_fabric_stream_take),
    .cube_fabric_stream_len   (cube_fabric_stream_len),
    .ctrl_cube_ecc            (ctrl_ram_ecc),
    .cube_ctrl_ecc            (ram_ctrl_ecc[ECC_RAM_CUBE_QUEUE:ECC_RAM_CUBE_CHIRP])
  );

  sfr_doppler #(
    .NUM_HEADS        (NUM_HEADS),
    .DOPPLER_FFT_SIZE (DOPPLER_FFT_SIZE),
    .TILE_SIZE        (TILE_SIZE)
  ) u_doppler (
    .clk                        (clk),
    .rst_n                      (core_rst_n),
    .ctrl_tbl_wr_valid          (ctrl_tbl_wr_valid),
    .ctrl_tbl_wr                (ctrl_tbl_wr),
    .sched_snap                 (sched_snap),
    .sched_slot_epoch           (sched_slot_epoch),
    .sched_head_purge           (sched_head_purge),
    .sched_doppler_valid        (sched_doppler_valid),
    .sched_doppler_job          (sched_doppler_job),
    .doppler_sched_ready        (doppler_sched_ready),
    .doppler_sched_fence_valid  (doppler_sched_fence_valid),
    .doppler_sched_fence        (doppler_sched_fence),
    .doppler_sched_busy         (doppler_sched_busy),
    .doppler_sched_hold_valid   (doppler_sched_hold_valid),
    .doppler_sched_hold         (doppler_sched_hold),
    .doppler_sat_valid          (doppler_sat_valid),
    .doppler_sat                (doppler_sat),
    .doppler_detect_valid       (doppler_detect_valid),
    .doppler_detect_ready       (doppler_detect_ready),
    .doppler_detect_nci         (doppler_detect_nci),
    .doppler_fabric_req_valid   (client_fabric_req_valid[CLIENT_DOPPLER]),
    .doppler_fabric_req_ready   (client_fabric_req_ready[CLIENT_DOPPLER]),
    .doppler_fabric_req_write   (client_fabric_req_write[CLIENT_DOPPLER]),
    .doppler_fabric_req         (client_fabric_req[CLIENT_DOPPLER]),
    .doppler_fabric_wdat_valid  (client_fabric_wdat_valid[CLIENT_DOPPLER]),
    .doppler_fabric_wdat_ready  (client_fabric_wdat_ready[CLIENT_DOPPLER]),
    .doppler_fabric_wdat        (client_fabric_wdat[CLIENT_DOPPLER]),
    .fabric_doppler_rdat_valid  (fabric_client_rdat_valid[CLIENT_DOPPLER]),
    .fabric_doppler_rdat        (fabric_client_rdat),
    .fabric_doppler_bresp_valid (fabric_client_bresp_valid[CLIENT_DOPPLER]),
    .fabric_doppler_bresp       (fabric_client_bresp),
    .fabric_doppler_rd_room     (fabric_doppler_rd_room),
    .fabric_doppler_wr_room     (fabric_doppler_wr_room),
    .ctrl_doppler_ecc           (ctrl_ram_ecc),
    .doppler_ctrl_ecc           (ram_ctrl_ecc[ECC_RAM_DOPPLER_RING:ECC_RAM_DOPPLER_TILE]),
    .doppler_ctrl_fft_ecc       (ram_ctrl_ecc[ECC_PORT_DOPPLER_FFT])
  );

  sfr_detect #(
    .NUM_HEADS  (NUM_HEADS),
    .POINTS_NUM (POINTS_NUM),
    .TILE_SIZE  (TILE_SIZE)
  ) u_detect (
    .clk                     (clk),
    .rst_n                   (core_rst_n),
    .sched_snap              (sched_snap),
    .sched_slot_epoch        (sched_slot_epoch),
    .sched_head_purge        (sched_head_purge),
    .sched_doppler_valid     (sched_doppler_valid),
    .sched_doppler_job       (sched_doppler_job),
    .doppler_detect_valid    (doppler_detect_valid),
    .doppler_detect_ready    (doppler_detect_ready),
    .doppler_detect_nci      (doppler_detect_nci),
    .detect_sched_line_room  (detect_sched_line_room),
    .detect_sched_cell_valid (detect_sched_cell_valid),
    .detect_sched_cell       (detect_sched_cell),
    .sched_detect_pop_valid  (sched_detect_pop_valid),
    .sched_detect_pop_head   (sched_detect_pop_head),
    .detect_angle_valid      (detect_angle_valid),
    .detect_angle_cell       (detect_angle_cell),
    .detect_sched_busy       (detect_sched_busy),
    .detect_ctrl_evt         (detect_ctrl_evt),
    .ctrl_detect_ecc         (ctrl_ram_ecc),
    .detect_ctrl_ecc         (ram_ctrl_ecc[ECC_RAM_DETECT_QUEUE:ECC_RAM_DETECT_LINE])
  );

  sfr_angle #(
    .NUM_HEADS (NUM_HEADS),
    .TILE_SIZE (TILE_SIZE)
  ) u_angle (
    .clk                          (clk),
    .rst_n                        (core_rst_n),
    .ctrl_tbl_wr_valid            (ctrl_tbl_wr_valid),
    .ctrl_tbl_wr                  (ctrl_tbl_wr),
    .sched_snap                   (sched_snap),
    .sched_slot_epoch             (sched_slot_epoch),
    .sched_slot_frame             (sched_slot_frame),
    .sched_head_purge             (sched_head_purge),
    .detect_angle_valid           (detect_angle_valid),
    .detect_angle_cell            (detect_angle_cell),
    .angle_sched_ready            (angle_sched_ready),
    .angle_sched_frame_done_valid (angle_sched_frame_done_valid),
    .angle_sched_frame_done       (angle_sched_frame_done),
    .angle_sched_busy             (angle_sched_busy),
    .angle_sched_hold_valid       (angle_sched_hold_valid),
    .angle_sched_hold             (angle_sched_hold),
    .angle_sat_valid              (angle_sat_valid),
    .angle_sat                    (angle_sat),
    .angle_output_valid           (angle_output_valid),
    .angle_output_ready           (angle_output_ready),
    .angle_output_msg             (angle_output_msg),
    .angle_fabric_req_valid       (client_fabric_req_valid[CLIENT_ANGLE]),
    .angle_fabric_req_ready       (client_fabric_req_ready[CLIENT_ANGLE]),
    .angle_fabric_req             (client_fabric_req[CLIENT_ANGLE]),
    .fabric_angle_rdat_valid      (fabric_client_rdat_valid[CLIENT_ANGLE]),
    .fabric_angle_rdat            (fabric_client_rdat),
    .ctrl_angle_ecc               (ctrl_ram_ecc),
    .angle_ctrl_ecc               (ram_ctrl_ecc[ECC_RAM_ANGLE_GRID:ECC_RAM_ANGLE_GATHER]),
    .angle_ctrl_fft_ecc           (ram_ctrl_ecc[ECC_PORT_ANGLE_FFT])
  );

  sfr_output #(
    .NUM_HEADS(NUM_HEADS)
  ) u_output (
    .clk                        (clk),
    .rst_n                      (core_rst_n),
    .ctrl_ring                  (ctrl_ring),
    .sched_slot_epoch           (sched_slot_epoch),
    .sched_slot_sat             (sched_slot_sat),
    .sched_slot_late            (sched_slot_late),
    .ingest_slot_wide           (ingest_slot_wide),
    .sched_head_purge           (sched_head_purge),
    .sched_detect_pop_valid     (sched_detect_pop_valid),
    .sched_detect_pop_head      (sched_detect_pop_head),
    .angle_output_valid         (angle_output_valid),
    .angle_output_ready         (angle_output_ready),
    .angle_output_msg           (angle_output_msg),
    .output_sched_room          (output_sched_room),
    .output_sched_summary_valid (output_sched_summary_valid),
    .output_sched_summary       (output_sched_summary),
    .output_sched_busy          (output_sched_busy),
    .output_ctrl_wr_ptr         (output_ctrl_wr_ptr),
    .output_ctrl_evt            (output_ctrl_evt),
    .output_fabric_req_valid    (client_fabric_req_valid[CLIENT_OUTPUT]),
    .output_fabric_req_ready    (client_fabric_req_ready[CLIENT_OUTPUT]),
    .output_fabric_req          (client_fabric_req[CLIENT_OUTPUT]),
    .output_fabric_wdat_valid   (client_fabric_wdat_valid[CLIENT_OUTPUT]),
    .output_fabric_wdat_ready   (client_fabric_wdat_ready[CLIENT_OUTPUT]),
    .output_fabric_wdat         (client_fabric_wdat[CLIENT_OUTPUT]),
    .fabric_output_bresp_valid  (fabric_client_bresp_valid[CLIENT_OUTPUT]),
    .fabric_output_bresp        (fabric_client_bresp),
    .ctrl_output_ecc            (ctrl_ram_ecc),
    .output_ctrl_ecc            (ram_ctrl_ecc[ECC_RAM_OUTPUT_BEAT:ECC_RAM_OUTPUT_STAGE])
  );

  sfr_fabric #(
    .NUM_HEADS(NUM_HEADS)
  ) u_fabric (
    .clk                       (clk),
    .rst_n                     (core_rst_n),
    .ctrl_sup                  (ctrl_sup),
    .client_fabric_req_valid   (client_fabric_req_valid),
    .client_fabric_req_ready   (client_fabric_req_ready),
    .client_fabric_req_write   (client_fabric_req_write),
    .client_fabric_req         (client_fabric_req),
    .client_fabric_wdat_valid  (client_fabric_wdat_valid),
    .client_fabric_wdat_ready  (client_fabric_wdat_ready),
    .client_fabric_wdat        (client_fabric_wdat),
    .fabric_client_rdat_valid  (fabric_client_rdat_valid),
    .fabric_client_rdat        (fabric_client_rdat),
    .fabric_client_bresp_valid (fabric_client_bresp_valid),
    .fabric_client_bresp       (fabric_client_bresp),
    .fabric_sched_busy         (fabric_sched_busy),
    .fabric_ctrl_evt           (fabric_ctrl_evt),
    .cube_fabric_stream_take   (cube_fabric_stream_take),
    .cube_fabric_stream_len    (cube_fabric_stream_len),
    .fabric_cube_stream_open   (fabric_cube_stream_open),
    .fabric_doppler_rd_room    (fabric_doppler_rd_room),
    .fabric_doppler_wr_room    (fabric_doppler_wr_room),
    .m_axi_awid                (m_axi_awid),
    .m_axi_awaddr              (m_axi_awaddr),
    .m_axi_awlen               (m_axi_awlen),
    .m_axi_awsize              (m_axi_awsize),
    .m_axi_awburst             (m_axi_awburst),
    .m_axi_awcache             (m_axi_awcache),
    .m_axi_awprot              (m_axi_awprot),
    .m_axi_awvalid             (m_axi_awvalid),
    .m_axi_awready             (m_axi_awready),
    .m_axi_wdata               (m_axi_wdata),
    .m_axi_wstrb               (m_axi_wstrb),
    .m_axi_wlast               (m_axi_wlast),
    .m_axi_wvalid              (m_axi_wvalid),
    .m_axi_wready              (m_axi_wready),
    .m_axi_bid                 (m_axi_bid),
    .m_axi_bresp               (m_axi_bresp),
    .m_axi_bvalid              (m_axi_bvalid),
    .m_axi_bready              (m_axi_bready),
    .m_axi_arid                (m_axi_arid),
    .m_axi_araddr              (m_axi_araddr),
    .m_axi_arlen               (m_axi_arlen),
    .m_axi_arsize              (m_axi_arsize),
    .m_axi_arburst             (m_axi_arburst),
    .m_axi_arcache             (m_axi_arcache),
    .m_axi_arprot              (m_axi_arprot),
    .m_axi_arvalid             (m_axi_arvalid),
    .m_axi_arready             (m_axi_arready),
    .m_axi_rid                 (m_axi_rid),
    .m_axi_rdata               (m_axi_rdata),
    .m_axi_rresp               (m_axi_rresp),
    .m_axi_rlast               (m_axi_rlast),
    .m_axi_rvalid              (m_axi_rvalid),
    .m_axi_rready              (m_axi_rready)
  );

endmodule
