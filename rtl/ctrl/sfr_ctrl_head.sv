// Head register page and error domain

module sfr_ctrl_head
  import sfr_pkg::*;
#(
  parameter int RANGE_LOG2_MAX   = 10,
  parameter int DOPPLER_LOG2_MAX = 9,
  parameter int RX_NUM           = RX_MAX,
  parameter int TX_NUM           = TX_MAX,
  parameter int POINTS_NUM       = POINTS_MAX,
  parameter int TILE_SIZE        = TILE_SAMPLES,
  parameter int HEAD             = 0
) (
  input  logic                             clk,
  input  logic                             rst_n,

  // Register access, answered one cycle later
  input  logic                             reg_req,
  input  logic                             reg_write,
  input  logic [11:0]                      reg_offset,
  input  logic [APB_DATA_W-1:0]            reg_wdata,
  input  logic [3:0]                       reg_strb,
  output logic [APB_DATA_W-1:0]            reg_rdata,
  output logic                             reg_err,

  // Supervisor
  input  logic                             sup_start,
  input  logic                             sup_stop,
  input  logic                             sup_window_ok,
  input  logic [AXI_ADDR_W-1:0]            sup_window_base,
  input  logic [AXI_ADDR_W-1:0]            sup_window_size,
  input  logic                             sup_job_bucket_enable,
  input  logic [23:0]                      sup_job_bucket_depth,
  output logic                             head_enable_refused,
  output logic                             head_fatal,
  output logic                             head_drain_timeout,
  output sfr_head_state_e                  head_state,

  // Core
  output sfr_cfg_t                         head_cfg_next,
  output sfr_ring_cfg_t                    head_ring,
  output logic                             head_run,
  output logic                             head_abort,
  output logic                             head_tbl_wr_valid,
  output sfr_tbl_wr_t                      head_tbl_wr,
  input  logic                             ingest_frame_start,
  input  logic                             ingest_frame_accept,
  input  sfr_cfg_t [NUM_SLOTS-1:0]         sched_snap,
  input  sfr_slot_state_e [NUM_SLOTS-1:0]  sched_slot_state,
  input  logic                             sched_drained,
  input  sfr_sched_stat_t                  sched_stat,
  input  logic                             range_sat_valid,
  input  logic [10:0]                      range_sat_stages,
  input  logic                             doppler_sat_valid,
  input  logic [10:0]                      doppler_sat_stages,
  input  logic                             angle_sat_valid,
  input  logic [10:0]                      angle_sat_stages,
  input  logic [31:0]                      output_wr_ptr,
  input  sfr_head_evt_t                    unit_evt,
  input  logic                             ecc_fatal,
  output logic                             irq
);

  // Register offsets
  localparam logic [11:0] OFS_GEOMETRY = 12'h000;
  localparam logic [11:0] OFS_TX_BAND_LO = 12'h004;
  localparam logic [11:0] OFS_TX_BAND_HI = 12'h008;
  localparam logic [11:0] OFS_FRONT = 12'h00C;
  localparam logic [11:0] OFS_INTF = 12'h010;
  localparam logic [11:0] OFS_SCALE_RD = 12'h014;
  localparam logic [11:0] OFS_SCALE_ANGLE = 12'h018;
  localparam logic [11:0] OFS_CFAR = 12'h01C;
  localparam logic [11:0] OFS_CFAR_ALPHA = 12'h020;
  localparam logic [11:0] OFS_ANGLE = 12'h024;
  localparam logic [11:0] OFS_POINT_LIMIT = 12'h028;
  localparam logic [11:0] OFS_DEADLINE = 12'h02C;
  localparam logic [11:0] OFS_CUBE0_LO = 12'h030;
  localparam logic [11:0] OFS_CUBE0_HI = 12'h034;
  localparam logic [11:0] OFS_CUBE1_LO = 12'h038;
  localparam logic [11:0] OFS_CUBE1_HI = 12'h03C;
  localparam logic [11:0] OFS_COMMIT = 12'h040;
  localparam logic [11:0] OFS_CONTROL = 12'h044;
  localparam logic [11:0] OFS_STATUS = 12'h048;
  localparam logic [11:0] OFS_IRQ_ENABLE = 12'h04C;
  localparam logic [11:0] OFS_STATE = 12'h050;
  localparam logic [11:0] OFS_RANGE_SAT = 12'h054;
  localparam logic [11:0] OFS_DOPPLER_SAT = 12'h058;
  localparam logic [11:0] OFS_ANGLE_SAT = 12'h05C;
  localparam logic [11:0] OFS_DROP_COUNT = 12'h060;
  localparam logic [11:0] OFS_COUNTERS = 12'h080;
  localparam logic [11:0] OFS_TIMES = 12'h0A0;
  localparam logic [11:0] OFS_RING_LO = 12'h0C0;
  localparam logic [11:0] OFS_RING_HI = 12'h0C4;
  localparam logic [11:0] OFS_RING_SIZE = 12'h0C8;
  localparam logic [11:0] OFS_RING_WR = 12'h0CC;
  localparam logic [11:0] OFS_RING_RD = 12'h0D0;
  localparam logic [11:0] OFS_TBL_SEL = 12'h0E0;
  localparam logic [11:0] OFS_TBL_DATA = 12'h0E4;
  localparam logic [11:0] OFS_TBL_STATE = 12'h0E8;

  localparam int NUM_PENDING = 16;
  localparam int NUM_COUNTERS = 8;
  localparam int NUM_TABLES = 4;

  // Status bits
  localparam int ST_FRAME_DONE = 0;
  localparam int ST_FRAME_DROP = 1;
  localparam int ST_CONFIG_ERROR = 2;
  localparam int ST_DEADLINE = 3;
  localparam int ST_RANGE_SAT = 4;
  localparam int ST_DOPPLER_SAT = 5;
  localparam int ST_ANGLE_SAT = 6;
  localparam int ST_RING_DROP = 7;
  localparam int ST_POINT_EXCESS = 8;
  localparam int ST_DRAIN_DONE = 9;
  localparam int ST_FATAL = 10;
  localparam int ST_DRAIN_TIMEOUT = 11;
  localparam int ST_SUMMARY_DROP = 12;
  localparam int ST_INTF_WIDE = 13;
  localparam int ST_ECC_FATAL = 14;
  localparam int ST_RESP_LATE = 15;
  localparam int STATUS_W = 16;

  // Status bits this build sets
  localparam logic [STATUS_W-1:0] STATUS_BITS = STATUS_W'(16'hFFFF);

  // Pending set, active set and commit
  logic [NUM_PENDING-1:0][31:0]          pending_q;
  sfr_cfg_t                              pending_cfg;
  sfr_cfg_t                              active_q;
  logic                                  active_valid_q;
  logic                                  commit_q;
  logic [NUM_TABLES-1:0]                 swap_q;
  logic [2:0]                            commit_age_q;
  logic                                  commit_armed;
  logic                                  pending_ok;
  sfr_cfg_t                              cfg_next_q;
  logic                                  take_q;
  logic                                  refuse_q;
  logic                                  frame_taken;
  logic                                  stopped_refused;
  logic                                  enable_take;
  logic                                  config_error;

  // Head state
  sfr_head_state_e                       state_q;
  sfr_head_state_e                       drain_target_q;
  logic                                  abort_q;
  logic                                  fatal_event;
  logic                                  soft_reset;

  // Status, counters and tables
  logic [STATUS_W-1:0]                   status_q;
  logic [STATUS_W-1:0]                   irq_enable_q;
  logic [STATUS_W-1:0]                   status_set;
  logic [10:0]                           range_sat_q;
  logic [10:0]                           doppler_sat_q;
  logic [10:0]                           angle_sat_q;
  logic [NUM_DROP_CAUSES-1:0][31:0]      drop_count_q;
  logic [NUM_COUNTERS-1:0][31:0]         counter_q;
  logic [NUM_COUNTERS-1:0]               counter_inc;
  logic [AXI_ADDR_W-1:0]                 ring_base_q;
  logic [4:0]                            ring_size_log2_q;
  logic [31:0]                           ring_rd_ptr_q;
  logic [1:0]                            tbl_table_q;
  logic                                  tbl_bank_q;
  logic [TBL_ADDR_W-1:0]                 tbl_addr_q;
  logic [NUM_TABLES-1:0]                 active_bank;
  logic [NUM_TABLES-1:0][NUM_SLOTS-1:0]  slot_bank;
  logic [1:0][NUM_TABLES-1:0]            bank_busy;
  logic                                  tbl_wr_valid_q;
  sfr_tbl_wr_t                           tbl_wr_q;

  // Access decode
  logic                                  wr;
  logic                                  rd_err;
  logic                                  wr_err;
  logic                                  idle_like;
  logic [31:0]                           wmask;
  logic [31:0]                           rdata;
  logic                                  known;
  logic [APB_DATA_W-1:0]                 rdata_q;
  logic                                  err_q;

  assign wr        = reg_req && reg_write;
  assign wmask     = {{8{reg_strb[3]}}, {8{reg_strb[2]}}, {8{reg_strb[1]}}, {8{reg_strb[0]}}};
  assign idle_like = (state_q == HEAD_IDLE) || (state_q == HEAD_HALTED);

  // Return a register word with the written bytes replaced
  function automatic logic [31:0] merge(input logic [31:0] old_value, input logic [31:0] new_value,
                                        input logic [31:0] mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  // Pending set from the pending registers
  always_comb begin
    pending_cfg                    = '0;
    pending_cfg.range_log2         = pending_q[0][3:0];
    pending_cfg.chirp_log2         = pending_q[0][7:4];
    pending_cfg.num_rx             = pending_q[0][12:8];
    pending_cfg.num_tx             = pending_q[0][19:16];
    pending_cfg.band_log2          = pending_q[0][22:20];
    for (int t = 0; t < 8; t++) begin
      pending_cfg.tx_band[t] = pending_q[1][4*t +: 4];
    end
    for (int t = 0; t < TX_MAX - 8; t++) begin
      pending_cfg.tx_band[8+t] = pending_q[2][4*t +: 4];
    end
    pending_cfg.dc_enable          = pending_q[3][0];
    pending_cfg.intf_enable        = pending_q[3][1];
    pending_cfg.intf_taper_log2    = pending_q[3][7:4];
    pending_cfg.stall_timeout      = pending_q[3][31:16];
    pending_cfg.intf_threshold     = pending_q[4][15:0];
    pending_cfg.intf_guard         = pending_q[4][23:16];
    pending_cfg.intf_wide          = pending_q[4][31:24];
    pending_cfg.range_scale        = pending_q[5][9:0];
    pending_cfg.doppler_scale      = pending_q[5][24:16];
    pending_cfg.az_scale           = pending_q[6][5:0];
    pending_cfg.el_scale           = pending_q[6][11:8];
    pending_cfg.nci_shift          = pending_q[6][19:16];
    pending_cfg.cfar_dims          = sfr_cfar_dims_e'(pending_q[7][1:0]);
    pending_cfg.range_os           = pending_q[7][2];
    pending_cfg.doppler_os         = pending_q[7][3];
    pending_cfg.range_guard        = pending_q[7][6:4];
    pending_cfg.range_train_log2   = pending_q[7][10:8];
    pending_cfg.doppler_guard      = pending_q[7][14:12];
    pending_cfg.doppler_train_log2 = pending_q[7][18:16];
    pending_cfg.range_rank         = pending_q[7][25:20];
    pending_cfg.doppler_rank       = pending_q[7][31:26];
    pending_cfg.range_alpha        = pending_q[8][15:0];
    pending_cfg.doppler_alpha      = pending_q[8][31:16];
    pending_cfg.az_log2            = pending_q[9][2:0];
    pending_cfg.el_log2            = pending_q[9][6:4];
    pending_cfg.point_limit        = pending_q[10][POINT_CNT_W-1:0];
    pending_cfg.deadline           = pending_q[11];
    pending_cfg.cube_base[0]       = {pending_q[13][7:0], pending_q[12]};
    pending_cfg.cube_base[1]       = {pending_q[15][7:0], pending_q[14]};
    pending_cfg.bank_range_win     = active_q.bank_range_win ^ swap_q[TBL_RANGE_WIN];
    pending_cfg.bank_doppler_win   = active_q.bank_doppler_win ^ swap_q[TBL_DOPPLER_WIN];
    pending_cfg.bank_calib         = active_q.bank_calib ^ swap_q[TBL_CALIB];
    pending_cfg.bank_geometry      = active_q.bank_geometry ^ swap_q[TBL_GEOMETRY];
  end

  sfr_ctrl_check #(
    .RANGE_LOG2_MAX   (RANGE_LOG2_MAX),
    .DOPPLER_LOG2_MAX (DOPPLER_LOG2_MAX),
    .RX_NUM           (RX_NUM),
    .TX_NUM           (TX_NUM),
    .POINTS_NUM       (POINTS_NUM),
    .TILE_SIZE        (TILE_SIZE)
  ) u_check (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg            (pending_cfg),
    .window_base    (sup_window_base),
    .window_size    (sup_window_size),
    .ring_base      (ring_base_q),
    .ring_size_log2 (ring_size_log2_q),
    .job_bucket_enable (sup_job_bucket_enable),
    .job_bucket_depth  (sup_job_bucket_depth),
    .cfg_ok         (pending_ok)
  );

  // Pending registers are frozen while commit is set, so the check settles
  // within its pipeline depth; the decision waits until then.
  assign commit_armed = commit_q && (commit_age_q == 3'd4);

  // Table banks in use
  assign active_bank = {active_q.bank_geometry, active_q.bank_calib, active_q.bank_doppler_win,
                        active_q.bank_range_win};
  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slot_bank[TBL_RANGE_WIN][s]   = sched_snap[s].bank_range_win;
      slot_bank[TBL_DOPPLER_WIN][s] = sched_snap[s].bank_doppler_win;
      slot_bank[TBL_CALIB][s]       = sched_snap[s].bank_calib;
      slot_bank[TBL_GEOMETRY][s]    = sched_snap[s].bank_geometry;
    end
    for (int b = 0; b < 2; b++) begin
      for (int t = 0; t < NUM_TABLES; t++) begin
        bank_busy[b][t] = (active_bank[t] == b[0]);
        for (int s = 0; s < NUM_SLOTS; s++) begin
          if (sched_slot_state[s] != SLOT_FREE && slot_bank[t][s] == b[0]) begin
            bank_busy[b][t] = 1'b1;
          end
        end
      end
    end
  end

  // Write errors: locked pending set, busy bank, ring while running, bad ring size
  always_comb begin
    wr_err = 1'b0;
    known  = 1'b1;
    unique case (reg_offset)
      OFS_GEOMETRY, OFS_TX_BAND_LO, OFS_TX_BAND_HI, OFS_FRONT, OFS_INTF, OFS_SCALE_RD,
      OFS_SCALE_ANGLE, OFS_CFAR, OFS_CFAR_ALPHA, OFS_ANGLE, OFS_POINT_LIMIT, OFS_DEADLINE,
      OFS_CUBE0_LO, OFS_CUBE0_HI, OFS_CUBE1_LO, OFS_CUBE1_HI: wr_err = commit_q;
      OFS_TBL_DATA: wr_err = commit_q || bank_busy[tbl_bank_q][tbl_table_q];
      OFS_RING_LO, OFS_RING_HI: wr_err = !idle_like;
      OFS_RING_SIZE: wr_err = !idle_like || (merge(32'(ring_size_log2_q), reg_wdata, wmask) < 32'd6)
                              || (merge(32'(ring_size_log2_q), reg_wdata, wmask) > 32'd16);
      OFS_COMMIT, OFS_CONTROL, OFS_STATUS, OFS_IRQ_ENABLE, OFS_STATE, OFS_RANGE_SAT,
      OFS_DOPPLER_SAT, OFS_ANGLE_SAT, OFS_RING_WR, OFS_RING_RD, OFS_TBL_SEL, OFS_TBL_STATE: ;
      default: begin
        known = (reg_offset >= OFS_DROP_COUNT && reg_offset < OFS_DROP_COUNT + 12'(4 * NUM_DROP_CAUSES))
             || (reg_offset >= OFS_COUNTERS && reg_offset < OFS_COUNTERS + 12'(4 * NUM_COUNTERS))
             || (reg_offset >= OFS_TIMES && reg_offset < OFS_TIMES + 12'd20);
        known = known && (reg_offset[1:0] == 2'b00);
      end
    endcase
    rd_err = !known;
  end

  // Pending registers, commit, tables and ring settings
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q        <= '0;
      commit_q         <= 1'b0;
      swap_q           <= '0;
      commit_age_q     <= '0;
      ring_base_q      <= '0;
      ring_size_log2_q <= 5'd6;
      ring_rd_ptr_q    <= '0;
      tbl_table_q      <= '0;
      tbl_bank_q       <= 1'b0;
      tbl_addr_q       <= '0;
      tbl_wr_valid_q   <= 1'b0;
      tbl_wr_q         <= '0;
      irq_enable_q     <= '0;
    end else begin
      tbl_wr_valid_q <= 1'b0;

      if (!commit_q) begin
        commit_age_q <= '0;
      end else if (commit_age_q != 3'd4) begin
        commit_age_q <= commit_age_q + 1'b1;
      end

      if (frame_taken || enable_take || config_error) begin
        commit_q <= 1'b0;
        swap_q   <= '0;
      end

      if (wr && !wr_err && known) begin
        if (reg_offset < 12'(4 * NUM_PENDING)) begin
          pending_q[reg_offset[5:2]] <= merge(pending_q[reg_offset[5:2]], reg_wdata, wmask);
        end
        unique case (reg_offset)
          OFS_COMMIT: begin
            if (reg_strb[0] && reg_wdata[0] && !commit_q) begin
              commit_q <= 1'b1;
              swap_q   <= reg_wdata[7:4];
            end
          end
          OFS_IRQ_ENABLE: irq_enable_q <= STATUS_W'(merge(32'(irq_enable_q), reg_wdata, wmask))
                                       & STATUS_BITS;
          OFS_RING_LO: ring_base_q[31:0] <= merge(ring_base_q[31:0], reg_wdata, wmask);
          OFS_RING_HI: ring_base_q[AXI_ADDR_W-1:32] <= reg_strb[0] ? reg_wdata[7:0]
                                                                    : ring_base_q[AXI_ADDR_W-1:32];
          OFS_RING_SIZE: ring_size_log2_q <= 5'(merge(32'(ring_size_log2_q), reg_wdata, wmask));
          OFS_RING_RD: ring_rd_ptr_q <= merge(ring_rd_ptr_q, reg_wdata, wmask);
          OFS_TBL_SEL: begin
            tbl_table_q <= reg_strb[0] ? reg_wdata[1:0] : tbl_table_q;
            tbl_bank_q  <= reg_strb[0] ? reg_wdata[2] : tbl_bank_q;
            tbl_addr_q  <= TBL_ADDR_W'(merge(32'(tbl_addr_q) << 4, reg_wdata, wmask) >> 4);
          end
          OFS_TBL_DATA: begin
            tbl_wr_valid_q    <= 1'b1;
            tbl_wr_q.head     <= HEAD_W'(HEAD);
            tbl_wr_q.table_id <= sfr_table_e'(tbl_table_q);
            tbl_wr_q.bank     <= tbl_bank_q;
            tbl_wr_q.addr     <= tbl_addr_q;
            tbl_wr_q.data     <= reg_wdata;
            tbl_addr_q        <= tbl_addr_q + 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // Commit decision, registered together with the set it names
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_next_q <= '0;
      take_q     <= 1'b0;
      refuse_q   <= 1'b0;
    end else begin
      take_q     <= commit_armed && pending_ok;
      refuse_q   <= commit_armed && !pending_ok;
      cfg_next_q <= (commit_armed && pending_ok) ? pending_cfg : active_q;
    end
  end

  // Refuse a failing commit of a stopped head when its check completes, because a head in IDLE or
  // HALTED takes no frame start that could decide it
  assign stopped_refused = idle_like && commit_armed && !pending_ok;

  // A head without an active set takes its checked pending set when it is enabled, so a head in RUN
  // always has an active set and no frame start can fall back to the reset settings
  assign enable_take = (state_q == HEAD_IDLE) && sup_start && sup_window_ok && !active_valid_q
                    && commit_armed && pending_ok;

  assign frame_taken  = ingest_frame_start && ingest_frame_accept && take_q && commit_q;
  assign config_error = (ingest_frame_start && ingest_frame_accept && refuse_q && commit_q)
                     || stopped_refused;

  // Active set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q       <= '0;
      active_valid_q <= 1'b0;
    end else if (frame_taken) begin
      active_q       <= cfg_next_q;
      active_valid_q <= 1'b1;
    end else if (enable_take) begin
      active_q       <= pending_cfg;
      active_valid_q <= 1'b1;
    end
  end

  assign head_cfg_next = cfg_next_q;

  // Head error domain
  assign soft_reset  = wr && (reg_offset == OFS_CONTROL) && reg_strb[0] && reg_wdata[0];
  assign fatal_event = unit_evt.bus_error || unit_evt.firewall || unit_evt.resp_late || ecc_fatal;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= HEAD_IDLE;
      drain_target_q <= HEAD_IDLE;
      abort_q        <= 1'b0;
    end else begin
      abort_q <= 1'b0;
      unique case (state_q)
        HEAD_IDLE: begin
          if (sup_start && sup_window_ok && (active_valid_q || (commit_armed && pending_ok))) begin
            state_q <= HEAD_RUN;
          end
        end
        HEAD_RUN: begin
          if (fatal_event) begin
            abort_q        <= 1'b1;
            drain_target_q <= HEAD_HALTED;
            state_q        <= HEAD_DRAINING;
          end else if (sup_stop || soft_reset) begin
            abort_q        <= 1'b1;
            drain_target_q <= HEAD_IDLE;
            state_q        <= HEAD_DRAINING;
          end
        end
        HEAD_DRAINING: begin
          if (sched_drained) begin
            state_q <= drain_target_q;
          end
        end
        HEAD_HALTED: begin
          if (soft_reset) begin
            state_q <= HEAD_IDLE;
          end
        end
        default: state_q <= HEAD_IDLE;
      endcase
    end
  end

  assign head_state          = state_q;
  assign head_run            = (state_q == HEAD_RUN);
  assign head_abort          = abort_q;
  assign head_enable_refused = sup_start && (state_q == HEAD_IDLE)
                            && !(sup_window_ok && (active_valid_q || (commit_armed && pending_ok)));
  assign head_fatal          = fatal_event;
  assign head_drain_timeout  = unit_evt.drain_timeout;

  // Sticky status and interrupt
  always_comb begin
    status_set                   = '0;
    status_set[ST_FRAME_DONE]    = unit_evt.frame_done;
    status_set[ST_FRAME_DROP]    = |unit_evt.drop;
    status_set[ST_CONFIG_ERROR]  = config_error;
    status_set[ST_DEADLINE]      = unit_evt.deadline_miss;
    status_set[ST_RANGE_SAT]     = range_sat_valid;
    status_set[ST_DOPPLER_SAT]   = doppler_sat_valid;
    status_set[ST_ANGLE_SAT]     = angle_sat_valid;
    status_set[ST_RING_DROP]     = unit_evt.ring_drop;
    status_set[ST_POINT_EXCESS]  = unit_evt.point_excess;
    status_set[ST_DRAIN_DONE]    = sched_drained;
    status_set[ST_FATAL]         = fatal_event;
    status_set[ST_DRAIN_TIMEOUT] = unit_evt.drain_timeout;
    status_set[ST_SUMMARY_DROP]  = unit_evt.summary_drop;
    status_set[ST_INTF_WIDE]     = unit_evt.intf_wide;
    status_set[ST_ECC_FATAL]     = ecc_fatal;
    status_set[ST_RESP_LATE]     = unit_evt.resp_late;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q      <= '0;
      range_sat_q   <= '0;
      doppler_sat_q <= '0;
      angle_sat_q   <= '0;
    end else begin
      status_q      <= (status_q & ~((wr && reg_offset == OFS_STATUS) ? STATUS_W'(reg_wdata & wmask) : '0))
                     | status_set;
      range_sat_q   <= (range_sat_q & ~((wr && reg_offset == OFS_RANGE_SAT) ? 11'(reg_wdata & wmask) : '0))
                     | (range_sat_valid ? range_sat_stages : '0);
      doppler_sat_q <= (doppler_sat_q & ~((wr && reg_offset == OFS_DOPPLER_SAT) ? 11'(reg_wdata & wmask) : '0))
                     | (doppler_sat_valid ? doppler_sat_stages : '0);
      angle_sat_q   <= (angle_sat_q & ~((wr && reg_offset == OFS_ANGLE_SAT) ? 11'(reg_wdata & wmask) : '0))
                     | (angle_sat_valid ? angle_sat_stages : '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(status_q & irq_enable_q);
    end
  end

  // Event counters
  assign counter_inc = {
    unit_evt.intf_wide,
    config_error,
    unit_evt.deadline_miss,
    unit_evt.point_excess,
    unit_evt.summary_drop,
    unit_evt.ring_drop,
    unit_evt.frame_done,
    unit_evt.frame_start
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_count_q <= '0;
      counter_q    <= '0;
    end else begin
      for (int c = 0; c < NUM_DROP_CAUSES; c++) begin
        if (unit_evt.drop[c]) begin
          drop_count_q[c] <= drop_count_q[c] + 1'b1;
        end
      end
      for (int c = 0; c < NUM_COUNTERS; c++) begin
        if (counter_inc[c]) begin
          counter_q[c] <= counter_q[c] + 1'b1;
        end
      end
    end
  end

  // Read data
  always_comb begin
    rdata = '0;
    if (reg_offset < 12'(4 * NUM_PENDING)) begin
      rdata = pending_q[reg_offset[5:2]];
    end else if (reg_offset >= OFS_DROP_COUNT && reg_offset < OFS_DROP_COUNT + 12'(4 * NUM_DROP_CAUSES)) begin
      rdata = drop_count_q[3'((reg_offset - OFS_DROP_COUNT) >> 2)];
    end else if (reg_offset >= OFS_COUNTERS && reg_offset < OFS_COUNTERS + 12'(4 * NUM_COUNTERS)) begin
      rdata = counter_q[3'((reg_offset - OFS_COUNTERS) >> 2)];
    end else begin
      unique case (reg_offset)
        OFS_COMMIT:      rdata = {24'd0, swap_q, 3'd0, commit_q};
        OFS_STATUS:      rdata = 32'(status_q);
        OFS_IRQ_ENABLE:  rdata = 32'(irq_enable_q);
        OFS_STATE:       rdata = {23'd0, commit_q, 3'(sched_slot_state[1]), 3'(sched_slot_state[0]),
                                  2'(state_q)};
        OFS_RANGE_SAT:   rdata = 32'(range_sat_q);
        OFS_DOPPLER_SAT: rdata = 32'(doppler_sat_q);
        OFS_ANGLE_SAT:   rdata = 32'(angle_sat_q);
        12'h0A0:         rdata = sched_stat.range_time;
        12'h0A4:         rdata = sched_stat.doppler_time;
        12'h0A8:         rdata = sched_stat.doppler_backlog_time;
        12'h0AC:         rdata = sched_stat.angle_time;
        12'h0B0:         rdata = sched_stat.angle_backlog_time;
        OFS_RING_LO:     rdata = ring_base_q[31:0];
        OFS_RING_HI:     rdata = 32'(ring_base_q[AXI_ADDR_W-1:32]);
        OFS_RING_SIZE:   rdata = 32'(ring_size_log2_q);
        OFS_RING_WR:     rdata = output_wr_ptr;
        OFS_RING_RD:     rdata = ring_rd_ptr_q;
        OFS_TBL_SEL:     rdata = {18'd0, tbl_addr_q, 1'b0, tbl_bank_q, tbl_table_q};
        OFS_TBL_STATE:   rdata = {16'd0, bank_busy[1], bank_busy[0], 4'd0, active_bank};
        default:         rdata = '0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q <= '0;
      err_q   <= 1'b0;
    end else if (reg_req) begin
      rdata_q <= reg_write ? '0 : rdata;
      err_q   <= reg_write ? (wr_err || !known) : rd_err;
    end
  end

  assign reg_rdata = rdata_q;
  assign reg_err   = err_q;

  // Ring and table write outputs
  assign head_ring.base      = ring_base_q;
  assign head_ring.size_log2 = ring_size_log2_q;
  assign head_ring.rd_ptr    = ring_rd_ptr_q;
  assign head_tbl_wr_valid   = tbl_wr_valid_q;
  assign head_tbl_wr         = tbl_wr_q;

  // Events counted elsewhere or reported through other paths
  logic unused_ok;
  assign unused_ok = ^{unit_evt.frame_end, unit_evt.range_sat, unit_evt.doppler_sat,
                       unit_evt.angle_sat, unit_evt.drain_done};

endmodule
