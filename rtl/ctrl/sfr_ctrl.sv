// Control and safety

module sfr_ctrl
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS        = NUM_HEADS_MAX,
  parameter int RANGE_FFT_SIZE   = RANGE_FFT_MAX,
  parameter int DOPPLER_FFT_SIZE = DOPPLER_FFT_MAX,
  parameter int RX_NUM           = RX_MAX,
  parameter int TX_NUM           = TX_MAX,
  parameter int POINTS_NUM       = POINTS_MAX,
  parameter int TILE_SIZE        = TILE_SAMPLES,
  parameter int ECC_PORTS        = 1
) (
  input  logic                                               clk,
  input  logic                                               rst_n,
  input  logic                                               pclk,
  input  logic                                               presetn,
  input  logic                                               psel,
  input  logic                                               penable,
  input  logic                                               pwrite,
  input  logic [APB_ADDR_W-1:0]                              paddr,
  input  logic [APB_DATA_W-1:0]                              pwdata,
  input  logic [3:0]                                         pstrb,
  input  logic [2:0]                                         pprot,
  output logic                                               pready,
  output logic [APB_DATA_W-1:0]                              prdata,
  output logic                                               pslverr,
  output sfr_cfg_t        [NUM_HEADS-1:0]                    ctrl_cfg_next,
  output sfr_sup_cfg_t                                       ctrl_sup,
  output sfr_ring_cfg_t   [NUM_HEADS-1:0]                    ctrl_ring,
  output logic            [NUM_HEADS-1:0]                    ctrl_head_run,
  output logic            [NUM_HEADS-1:0]                    ctrl_sched_member,
  output logic            [NUM_HEADS-1:0]                    ctrl_sched_abort,
  output logic                                               ctrl_tbl_wr_valid,
  output sfr_tbl_wr_t                                        ctrl_tbl_wr,
  input  logic            [NUM_HEADS-1:0]                    ingest_frame_start,
  input  logic            [NUM_HEADS-1:0]                    ingest_frame_accept,
  input  sfr_cfg_t        [NUM_HEADS-1:0][NUM_SLOTS-1:0]     sched_snap,
  input  sfr_slot_state_e [NUM_HEADS-1:0][NUM_SLOTS-1:0]     sched_slot_state,
  input  logic            [NUM_HEADS-1:0]                    sched_ctrl_drained,
  input  sfr_sched_stat_t [NUM_HEADS-1:0]                    sched_ctrl_stat,
  input  logic            [1:0]                              range_sat_valid,
  input  sfr_sat_evt_t    [1:0]                              range_sat,
  input  logic                                               doppler_sat_valid,
  input  sfr_sat_evt_t                                       doppler_sat,
  input  logic                                               angle_sat_valid,
  input  sfr_sat_evt_t                                       angle_sat,
  input  logic            [NUM_HEADS-1:0][31:0]              output_ctrl_wr_ptr,
  input  sfr_head_evt_t   [NUM_HEADS-1:0]                    unit_ctrl_evt,
  input  sfr_ecc_evt_t    [ECC_PORTS-1:0]                    ram_ctrl_ecc,
  output sfr_ecc_ctl_t                                       ctrl_ram_ecc,
  output logic            [NUM_HEADS-1:0]                    irq_head,
  output logic                                               irq_safety
);

  localparam logic [31:0] ID_VALUE = 32'h5346_5201;

  localparam logic [11:0] OFS_ID = 12'h000;
  localparam logic [11:0] OFS_BUILD = 12'h004;
  localparam logic [11:0] OFS_HEAD_ENABLE = 12'h008;
  localparam logic [11:0] OFS_WINDOW_LOCK = 12'h00C;
  localparam logic [11:0] OFS_HEAD_STATE = 12'h010;
  localparam logic [11:0] OFS_SAFETY_STATUS = 12'h014;
  localparam logic [11:0] OFS_SAFETY_ENABLE = 12'h018;
  localparam logic [11:0] OFS_ECC_STATUS = 12'h01C;
  localparam logic [11:0] OFS_WEIGHT = 12'h020;
  localparam logic [11:0] OFS_WINDOW = 12'h040;
  localparam logic [11:0] OFS_BUCKET = 12'h080;
  localparam logic [11:0] OFS_ECC_FIRST = 12'h0C0;
  localparam logic [11:0] OFS_ECC_COUNT = 12'h0C4;
  localparam logic [11:0] OFS_ECC_INJECT = 12'h0C8;
  localparam logic [11:0] OFS_RESP_LIMIT = 12'h0CC;

  localparam int SAFETY_W = 14;
  localparam int SAFETY_ECC_UNC = 12;
  localparam int SAFETY_ECC_COR = 13;

  localparam int ECC_COUNT_W = 16;
  localparam int SPAN_W = AXI_ADDR_W + 1;

  // Bridge
  logic                  regs_req;
  logic                  regs_write;
  logic [APB_ADDR_W-1:0] regs_addr;
  logic [APB_DATA_W-1:0] regs_wdata;
  logic [3:0]            regs_strb;
  logic                  regs_done_q;
  logic [APB_DATA_W-1:0] regs_rdata_q;
  logic                  regs_err_q;
  logic                  access_q;
  logic [2:0]            page_q;

  // Supervisor registers
  logic [NUM_HEADS-1:0][23:0]            weight_q;
  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0]  window_base_q;
  logic [NUM_HEADS-1:0][AXI_ADDR_W-1:0]  window_size_q;
  logic [NUM_HEADS-1:0][3:0][31:0]       bucket_q;
  logic                                  window_lock_q;
  logic [RESP_LIMIT_W-1:0]               resp_limit_q;
  logic [SAFETY_W-1:0]                   safety_status_q;
  logic [SAFETY_W-1:0]                   safety_enable_q;
  logic [SAFETY_W-1:0]                   safety_set;
  logic [NUM_HEADS-1:0][NUM_HEADS-1:0]   overlap_q;
  logic [NUM_HEADS-1:0]                  nonempty_q;
  logic [NUM_HEADS-1:0]                  window_ok;
  logic                                  irq_safety_q;

  // SECDED status
  logic                                  ecc_status_wr;
  logic                                  ecc_inject_wr;
  logic [3:0]                            ecc_status;
  logic [31:0]                           ecc_first;
  logic [ECC_COUNT_W-1:0]                ecc_corrected;
  logic [ECC_COUNT_W-1:0]                ecc_uncorrected;
  logic                                  ecc_corrected_set;
  logic [NUM_HEADS-1:0]                  ecc_head_fatal;
  logic                                  ecc_shared_fatal;

  // Head pages
  logic [NUM_HEADS-1:0]                  head_req;
  logic [NUM_HEADS-1:0][APB_DATA_W-1:0]  head_rdata;
  logic [NUM_HEADS-1:0]                  head_err;
  logic [NUM_HEADS-1:0]                  enable_set;
  logic [NUM_HEADS-1:0]                  enable_clear;
  logic [NUM_HEADS-1:0]                  head_start;
  logic [NUM_HEADS-1:0]                  head_stop;
  logic [NUM_HEADS-1:0]                  head_disable;
  logic [NUM_HEADS-1:0]                  member_q;
  logic [NUM_HEADS-1:0]                  head_enable_refused;
  logic [NUM_HEADS-1:0]                  head_fatal;
  logic [NUM_HEADS-1:0]                  head_drain_timeout;
  sfr_head_state_e [NUM_HEADS-1:0]       head_state;
  logic [NUM_HEADS-1:0]                  head_tbl_valid;
  sfr_tbl_wr_t [NUM_HEADS-1:0]           head_tbl_wr;
  logic [NUM_HEADS-1:0]                  range_hit;
  logic [NUM_HEADS-1:0][10:0]            range_stages;
  logic [NUM_HEADS-1:0]                  doppler_hit;
  logic [NUM_HEADS-1:0]                  angle_hit;

  // Supervisor access decode
  logic                  sup_req;
  logic                  sup_wr;
  logic [11:0]           sup_offset;
  logic [31:0]           wmask;
  logic [31:0]           sup_rdata;
  logic                  sup_known;
  logic                  sup_wr_err;
  logic [SPAN_W-1:0]     window_end [NUM_HEADS];

  sfr_apb_bridge u_bridge (
    .pclk              (pclk),
    .presetn           (presetn),
    .psel              (psel),
    .penable           (penable),
    .pwrite            (pwrite),
    .paddr             (paddr),
    .pwdata            (pwdata),
    .pstrb             (pstrb),
    .pready            (pready),
    .prdata            (prdata),
    .pslverr           (pslverr),
    .clk               (clk),
    .rst_n             (rst_n),
    .bridge_regs_req   (regs_req),
    .bridge_regs_write (regs_write),
    .bridge_regs_addr  (regs_addr),
    .bridge_regs_wdata (regs_wdata),
    .bridge_regs_strb  (regs_strb),
    .regs_bridge_done  (regs_done_q),
    .regs_bridge_rdata (regs_rdata_q),
    .regs_bridge_err   (regs_err_q)
  );

  assign sup_req    = regs_req && (regs_addr[14:12] == 3'd0);
  assign sup_wr     = sup_req && regs_write;
  assign sup_offset = regs_addr[11:0];
  assign wmask      = {{8{regs_strb[3]}}, {8{regs_strb[2]}}, {8{regs_strb[1]}}, {8{regs_strb[0]}}};

  // Return a register word with the written bytes replaced
  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Supervisor decode
  always_comb begin
    logic [HEAD_W-1:0] head;
    sup_rdata  = '0;
    sup_known  = 1'b0;
    sup_wr_err = 1'b0;
    unique case (sup_offset)
      OFS_ID: begin
        sup_known = 1'b1;
        sup_rdata = ID_VALUE;
      end
      OFS_BUILD: begin
        sup_known = 1'b1;
        sup_rdata = 32'({4'(TX_NUM), 5'(RX_NUM), 4'($clog2(DOPPLER_FFT_SIZE)),
                         4'($clog2(RANGE_FFT_SIZE)), 4'(NUM_HEADS)});
      end
      OFS_HEAD_ENABLE: begin
        sup_known = 1'b1;
        for (int h = 0; h < NUM_HEADS; h++) begin
          sup_rdata[h] = (head_state[h] == HEAD_RUN);
        end
      end
      OFS_WINDOW_LOCK: begin
        sup_known = 1'b1;
        sup_rdata = 32'(window_lock_q);
      end
      OFS_HEAD_STATE: begin
        sup_known = 1'b1;
        for (int h = 0; h < NUM_HEADS; h++) begin
          sup_rdata[2*h +: 2] = 2'(head_state[h]);
        end
      end
      OFS_SAFETY_STATUS: begin
        sup_known = 1'b1;
        sup_rdata = 32'(safety_status_q);
      end
      OFS_SAFETY_ENABLE: begin
        sup_known = 1'b1;
        sup_rdata = 32'(safety_enable_q);
      end
      OFS_ECC_STATUS: begin
        sup_known = 1'b1;
        sup_rdata = 32'(ecc_status);
      end
      OFS_ECC_FIRST: begin
        sup_known = 1'b1;
        sup_rdata = ecc_first;
      end
      OFS_ECC_COUNT: begin
        sup_known = 1'b1;
        sup_rdata = {ecc_uncorrected, ecc_corrected};
      end
      OFS_ECC_INJECT: begin
        sup_known = 1'b1;
      end
      OFS_RESP_LIMIT: begin
        sup_known = 1'b1;
        sup_rdata = 32'(resp_limit_q);
      end
      default: begin
        if (sup_offset >= OFS_WEIGHT && sup_offset < OFS_WEIGHT + 12'(4 * NUM_HEADS)
            && sup_offset[1:0] == 2'b00) begin
          head      = HEAD_W'((sup_offset - OFS_WEIGHT) >> 2);
          sup_known = 1'b1;
          sup_rdata = 32'(weight_q[head]);
        end else if (sup_offset >= OFS_WINDOW && sup_offset < OFS_WINDOW + 12'(16 * NUM_HEADS)
                     && sup_offset[1:0] == 2'b00) begin
          head       = HEAD_W'((sup_offset - OFS_WINDOW) >> 4);
          sup_known  = 1'b1;
          sup_wr_err = window_lock_q || !((head_state[head] == HEAD_IDLE)
                                          || (head_state[head] == HEAD_HALTED));
          unique case (sup_offset[3:2])
            2'd0: sup_rdata = window_base_q[head][31:0];
            2'd1: sup_rdata = 32'(window_base_q[head][AXI_ADDR_W-1:32]);
            2'd2: sup_rdata = window_size_q[head][31:0];
            default: sup_rdata = 32'(window_size_q[head][AXI_ADDR_W-1:32]);
          endcase
        end else if (sup_offset >= OFS_BUCKET && sup_offset < OFS_BUCKET + 12'(16 * NUM_HEADS)
                     && sup_offset[1:0] == 2'b00) begin
          head      = HEAD_W'((sup_offset - OFS_BUCKET) >> 4);
          sup_known = 1'b1;
          sup_rdata = bucket_q[head][sup_offset[3:2]];
        end
      end
    endcase
  end

  // Start, stop and disable requests from HEAD_ENABLE
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      enable_set[h]   = sup_wr && (sup_offset == OFS_HEAD_ENABLE) && regs_strb[0] && regs_wdata[h];
      enable_clear[h] = sup_wr && (sup_offset == OFS_HEAD_ENABLE) && regs_strb[0] && !regs_wdata[h];
      head_start[h]   = enable_set[h] && (head_state[h] == HEAD_IDLE);
      head_stop[h]    = enable_clear[h] && (head_state[h] == HEAD_RUN);
      head_disable[h] = enable_clear[h] && (head_state[h] != HEAD_HALTED);
    end
  end

  // Supervisor registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      weight_q        <= {NUM_HEADS{24'h010101}};
      window_base_q   <= '0;
      window_size_q   <= '0;
      bucket_q        <= '0;
      window_lock_q   <= 1'b0;
      safety_enable_q <= '0;
      resp_limit_q    <= RESP_LIMIT_W'(RESP_LIMIT_RESET);
    end else if (sup_wr && sup_known && !sup_wr_err) begin
      if (sup_offset == OFS_WINDOW_LOCK && regs_strb[0] && regs_wdata[0]) begin
        window_lock_q <= 1'b1;
      end
      if (sup_offset == OFS_SAFETY_ENABLE) begin
        safety_enable_q <= SAFETY_W'(merge(32'(safety_enable_q), regs_wdata, wmask));
      end
      if (sup_offset == OFS_RESP_LIMIT) begin
        resp_limit_q <= RESP_LIMIT_W'(merge(32'(resp_limit_q), regs_wdata, wmask));
      end
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (sup_offset == OFS_WEIGHT + 12'(4 * h)) begin
          weight_q[h] <= 24'(merge(32'(weight_q[h]), regs_wdata, wmask));
        end
        if (sup_offset == OFS_WINDOW + 12'(16 * h)) begin
          window_base_q[h][31:0] <= merge(window_base_q[h][31:0], regs_wdata, wmask);
        end
        if (sup_offset == OFS_WINDOW + 12'(16 * h + 4) && regs_strb[0]) begin
          window_base_q[h][AXI_ADDR_W-1:32] <= regs_wdata[7:0];
        end
        if (sup_offset == OFS_WINDOW + 12'(16 * h + 8)) begin
          window_size_q[h][31:0] <= merge(window_size_q[h][31:0], regs_wdata, wmask);
        end
        if (sup_offset == OFS_WINDOW + 12'(16 * h + 12) && regs_strb[0]) begin
          window_size_q[h][AXI_ADDR_W-1:32] <= regs_wdata[7:0];
        end
        for (int b = 0; b < 4; b++) begin
          if (sup_offset == OFS_BUCKET + 12'(16 * h + 4 * b)) begin
            bucket_q[h][b] <= merge(bucket_q[h][b], regs_wdata, wmask);
          end
        end
      end
    end
  end

  // Window checks: not empty, and disjoint from every head that is not idle
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      window_end[h] = SPAN_W'(window_base_q[h]) + SPAN_W'(window_size_q[h]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      overlap_q  <= '0;
      nonempty_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        nonempty_q[h] <= (window_size_q[h] != '0);
        for (int g = 0; g < NUM_HEADS; g++) begin
          overlap_q[h][g] <= (g != h) && (window_end[h] > SPAN_W'(window_base_q[g]))
                          && (window_end[g] > SPAN_W'(window_base_q[h]));
        end
      end
    end
  end

  // A head may start only clear of every head that runs, drains, halts or starts with it
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      window_ok[h] = nonempty_q[h];
      for (int g = 0; g < NUM_HEADS; g++) begin
        if (overlap_q[h][g] && ((head_state[g] != HEAD_IDLE) || head_start[g])) begin
          window_ok[h] = 1'b0;
        end
      end
    end
  end

  // Safety status and interrupt
  always_comb begin
    safety_set = '0;
    for (int h = 0; h < NUM_HEADS; h++) begin
      safety_set[h]     = head_fatal[h];
      safety_set[4 + h] = head_drain_timeout[h];
      safety_set[8 + h] = head_enable_refused[h];
    end
    safety_set[SAFETY_ECC_UNC] = ecc_shared_fatal;
    safety_set[SAFETY_ECC_COR] = ecc_corrected_set;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      safety_status_q <= '0;
      irq_safety_q    <= 1'b0;
    end else begin
      safety_status_q <= (safety_status_q
                          & ~((sup_wr && sup_offset == OFS_SAFETY_STATUS) ? SAFETY_W'(regs_wdata & wmask) : '0))
                       | safety_set;
      irq_safety_q    <= |(safety_status_q & safety_enable_q);
    end
  end

  assign irq_safety = irq_safety_q;

  // Saturation events per head
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      range_hit[h]    = 1'b0;
      range_stages[h] = '0;
      for (int p = 0; p < 2; p++) begin
        if (range_sat_valid[p] && range_sat[p].tag.head == HEAD_W'(h)) begin
          range_hit[h]    = 1'b1;
          range_stages[h] = range_stages[h] | range_sat[p].stages;
        end
      end
      doppler_hit[h] = doppler_sat_valid && (doppler_sat.tag.head == HEAD_W'(h));
      angle_hit[h]   = angle_sat_valid && (angle_sat.tag.head == HEAD_W'(h));
    end
  end

  // SECDED status and injection
  assign ecc_status_wr = sup_wr && (sup_offset == OFS_ECC_STATUS);
  assign ecc_inject_wr = sup_wr && (sup_offset == OFS_ECC_INJECT);

  sfr_ctrl_ecc #(
    .NUM_HEADS   (NUM_HEADS),
    .ECC_PORTS   (ECC_PORTS),
    .ECC_COUNT_W (ECC_COUNT_W)
  ) u_ecc (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ram_ctrl_ecc          (ram_ctrl_ecc),
    .sup_ecc_status_wr     (ecc_status_wr),
    .sup_ecc_inject_wr     (ecc_inject_wr),
    .sup_ecc_wdata         (regs_wdata),
    .sup_ecc_strb          (regs_strb),
    .ecc_sup_status        (ecc_status),
    .ecc_sup_first         (ecc_first),
    .ecc_sup_corrected     (ecc_corrected),
    .ecc_sup_uncorrected   (ecc_uncorrected),
    .ecc_sup_corrected_set (ecc_corrected_set),
    .ecc_head_fatal        (ecc_head_fatal),
    .ecc_shared_fatal      (ecc_shared_fatal),
    .ctrl_ram_ecc          (ctrl_ram_ecc)
  );

  // Head pages
  for (genvar h = 0; h < NUM_HEADS; h++) begin : g_head
    assign head_req[h] = regs_req && (regs_addr[14:12] == 3'(h + 1));

    sfr_ctrl_head #(
      .RANGE_LOG2_MAX   ($clog2(RANGE_FFT_SIZE)),
      .DOPPLER_LOG2_MAX ($clog2(DOPPLER_FFT_SIZE)),
      .RX_NUM           (RX_NUM),
      .TX_NUM           (TX_NUM),
      .POINTS_NUM       (POINTS_NUM),
      .TILE_SIZE        (TILE_SIZE),
      .HEAD             (h)
    ) u_head (
      .clk                 (clk),
      .rst_n               (rst_n),
      .reg_req             (head_req[h]),
      .reg_write           (regs_write),
      .reg_offset          (regs_addr[11:0]),
      .reg_wdata           (regs_wdata),
      .reg_strb            (regs_strb),
      .reg_rdata           (head_rdata[h]),
      .reg_err             (head_err[h]),
      .sup_start           (head_start[h]),
      .sup_stop            (head_stop[h]),
      .sup_window_ok       (window_ok[h]),
      .sup_window_base     (window_base_q[h]),
      .sup_window_size     (window_size_q[h]),
      .sup_job_bucket_enable (bucket_q[h][2][31]),
      .sup_job_bucket_depth  (bucket_q[h][3][23:0]),
      .head_enable_refused (head_enable_refused[h]),
      .head_fatal          (head_fatal[h]),
      .head_drain_timeout  (head_drain_timeout[h]),
      .head_state          (head_state[h]),
      .head_cfg_next       (ctrl_cfg_next[h]),
      .head_ring           (ctrl_ring[h]),
      .head_run            (ctrl_head_run[h]),
      .head_abort          (ctrl_sched_abort[h]),
      .head_tbl_wr_valid   (head_tbl_valid[h]),
      .head_tbl_wr         (head_tbl_wr[h]),
      .ingest_frame_start  (ingest_frame_start[h]),
      .ingest_frame_accept (ingest_frame_accept[h]),
      .sched_snap          (sched_snap[h]),
      .sched_slot_state    (sched_slot_state[h]),
      .sched_drained       (sched_ctrl_drained[h]),
      .sched_stat          (sched_ctrl_stat[h]),
      .range_sat_valid     (range_hit[h]),
      .range_sat_stages    (range_stages[h]),
      .doppler_sat_valid   (doppler_hit[h]),
      .doppler_sat_stages  (doppler_sat.stages),
      .angle_sat_valid     (angle_hit[h]),
      .angle_sat_stages    (angle_sat.stages),
      .output_wr_ptr       (output_ctrl_wr_ptr[h]),
      .unit_evt            (unit_ctrl_evt[h]),
      .ecc_fatal           (ecc_head_fatal[h]),
      .irq                 (irq_head[h])
    );
  end

  // Table writes, at most one per access
  always_comb begin
    ctrl_tbl_wr_valid = 1'b0;
    ctrl_tbl_wr       = '0;
    for (int h = 0; h < NUM_HEADS; h++) begin
      if (head_tbl_valid[h]) begin
        ctrl_tbl_wr_valid = 1'b1;
        ctrl_tbl_wr       = head_tbl_wr[h];
      end
    end
  end

  // Response, two cycles after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q    <= 1'b0;
      page_q       <= '0;
      regs_done_q  <= 1'b0;
      regs_rdata_q <= '0;
      regs_err_q   <= 1'b0;
    end else begin
      regs_done_q <= 1'b0;
      if (regs_req) begin
        access_q    <= 1'b1;
        page_q       <= regs_addr[14:12];
        regs_rdata_q <= regs_write ? '0 : sup_rdata;
        regs_err_q   <= !sup_known || (regs_write && sup_wr_err);
      end
      if (access_q) begin
        access_q   <= 1'b0;
        regs_done_q <= 1'b1;
        if (page_q != 3'd0) begin
          if (int'(page_q) <= NUM_HEADS) begin
            regs_rdata_q <= head_rdata[page_q-1];
            regs_err_q   <= head_err[page_q-1];
          end else begin
            regs_rdata_q <= '0;
            regs_err_q   <= 1'b1;
          end
        end
      end
    end
  end

  // Member flags from the enable bits software wrote
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      member_q <= '0;
    end else begin
      for (int h = 0; h < NUM_HEADS; h++) begin
        if (head_start[h] && !head_enable_refused[h]) begin
          member_q[h] <= 1'b1;
        end else if (head_disable[h]) begin
          member_q[h] <= 1'b0;
        end
      end
    end
  end

  // Round membership, kept through a soft reset until software clears the enable bit
  always_comb begin
    for (int h = 0; h < NUM_HEADS; h++) begin
      ctrl_sched_member[h] = member_q[h] || (head_state[h] != HEAD_IDLE);
    end
  end

  // Supervisor settings
  always_comb begin
    ctrl_sup = '0;
    ctrl_sup.resp_limit = resp_limit_q;
    for (int h = 0; h < NUM_HEADS; h++) begin
      ctrl_sup.head_enable[h]         = (head_state[h] == HEAD_RUN);
      ctrl_sup.weight_range[h]        = weight_q[h][7:0];
      ctrl_sup.weight_doppler[h]      = weight_q[h][15:8];
      ctrl_sup.weight_angle[h]        = weight_q[h][23:16];
      ctrl_sup.window_base[h]         = window_base_q[h];
      ctrl_sup.window_size[h]         = window_size_q[h];
      ctrl_sup.stream_bucket_rate[h]  = bucket_q[h][0][15:0];
      ctrl_sup.stream_bucket_depth[h] = bucket_q[h][1][23:0];
      ctrl_sup.job_bucket_rate[h]     = bucket_q[h][2][15:0];
      ctrl_sup.job_bucket_depth[h]    = bucket_q[h][3][23:0];
      ctrl_sup.stream_bucket_enable[h] = bucket_q[h][0][31];
      ctrl_sup.job_bucket_enable[h]    = bucket_q[h][2][31];
    end
  end

  logic unused_ok;
  assign unused_ok = ^pprot;

endmodule
