// SECDED status and injection

module sfr_ctrl_ecc
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS   = NUM_HEADS_MAX,
  parameter int ECC_PORTS   = 1,
  parameter int ECC_COUNT_W = 16
) (
  input  logic                                clk,
  input  logic                                rst_n,
  input  sfr_ecc_evt_t    [ECC_PORTS-1:0]     ram_ctrl_ecc,
  input  logic                                sup_ecc_status_wr,
  input  logic                                sup_ecc_inject_wr,
  input  logic            [APB_DATA_W-1:0]    sup_ecc_wdata,
  input  logic            [3:0]               sup_ecc_strb,
  output logic            [3:0]               ecc_sup_status,
  output logic            [31:0]              ecc_sup_first,
  output logic            [ECC_COUNT_W-1:0]   ecc_sup_corrected,
  output logic            [ECC_COUNT_W-1:0]   ecc_sup_uncorrected,
  output logic                                ecc_sup_corrected_set,
  output logic            [NUM_HEADS-1:0]     ecc_head_fatal,
  output logic                                ecc_shared_fatal,
  output sfr_ecc_ctl_t                        ctrl_ram_ecc
);

  localparam int ECC_ST_CORRECTED = 0;
  localparam int ECC_ST_HEAD = 1;
  localparam int ECC_ST_SHARED = 2;
  localparam int ECC_ST_CAPTURED = 3;
  localparam int ECC_SUM_W = ECC_COPY_W;
  localparam int ECC_CTRL_STAGES = (ECC_PORTS > ECC_MERGE_FAN_IN) ? 2 : 1;

  sfr_ecc_evt_t [ECC_PORTS-1:0] ecc_in_q;
  sfr_ecc_evt_t                 ecc_merged;
  logic [3:0]                   ecc_status_q;
  logic [3:0]                   ecc_set;
  logic [3:0]                   ecc_clear;
  logic [31:0]                  ecc_first_q;
  logic [31:0]                  ecc_first_next;
  logic [ECC_COUNT_W-1:0]       ecc_corrected_q;
  logic [ECC_COUNT_W-1:0]       ecc_uncorrected_q;
  logic [ECC_SUM_W-1:0]         ecc_corrected_sum;
  logic [ECC_SUM_W-1:0]         ecc_uncorrected_sum;
  logic                         ecc_any;
  logic                         ecc_rearm;
  sfr_ecc_ctl_t                 ecc_control_q;

  // Register the RAM reports
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_in_q <= '0;
    end else begin
      ecc_in_q <= ram_ctrl_ecc;
    end
  end

  // Merge the ports, keeping the lowest reporting port
  sfr_ram_ecc_merge #(
    .NUM_INPUTS (ECC_PORTS),
    .STAGES     (ECC_CTRL_STAGES)
  ) u_ecc_merge (
    .clk              (clk),
    .rst_n            (rst_n),
    .tap_merge_event  (ecc_in_q),
    .merge_ctrl_event (ecc_merged)
  );

  // Classify the merged report
  always_comb begin
    ecc_corrected_sum   = ecc_merged.corrected;
    ecc_uncorrected_sum = ecc_merged.uncorrected;
    ecc_any             = (ecc_merged.corrected != '0) || (ecc_merged.uncorrected != '0);
    ecc_first_next      = {3'd0, ecc_merged.shared, 1'b0, ecc_merged.head, ecc_merged.first_uncorrected,
                           2'd0, ecc_merged.ram, ecc_merged.addr};
    ecc_head_fatal      = ecc_merged.fatal_head[NUM_HEADS-1:0];
    ecc_shared_fatal    = ecc_merged.fatal_shared;
    ecc_set                   = '0;
    ecc_set[ECC_ST_CORRECTED] = (ecc_corrected_sum != '0);
    ecc_set[ECC_ST_HEAD]      = |ecc_head_fatal;
    ecc_set[ECC_ST_SHARED]    = ecc_shared_fatal;
    ecc_set[ECC_ST_CAPTURED]  = ecc_any;
  end

  // Status bits written with 1 clear
  always_comb begin
    ecc_clear = '0;
    if (sup_ecc_status_wr) begin
      for (int b = 0; b < 4; b++) begin
        ecc_clear[b] = sup_ecc_strb[0] && sup_ecc_wdata[b];
      end
    end
  end

  assign ecc_rearm = ecc_clear[ECC_ST_CAPTURED];

  // Status, first failure and saturating counts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_status_q      <= '0;
      ecc_first_q       <= '0;
      ecc_corrected_q   <= '0;
      ecc_uncorrected_q <= '0;
    end else begin
      ecc_status_q <= (ecc_status_q & ~ecc_clear) | ecc_set;
      if ((!ecc_status_q[ECC_ST_CAPTURED] || ecc_rearm) && ecc_any) begin
        ecc_first_q <= ecc_first_next;
      end else if (ecc_rearm) begin
        ecc_first_q <= '0;
      end
      if (ecc_corrected_sum != '0) begin
        ecc_corrected_q <= (32'(ecc_corrected_q) + 32'(ecc_corrected_sum) > 32'({ECC_COUNT_W{1'b1}}))
                         ? '1 : ecc_corrected_q + ECC_COUNT_W'(ecc_corrected_sum);
      end
      if (ecc_uncorrected_sum != '0) begin
        ecc_uncorrected_q <= (32'(ecc_uncorrected_q) + 32'(ecc_uncorrected_sum) > 32'({ECC_COUNT_W{1'b1}}))
                           ? '1 : ecc_uncorrected_q + ECC_COUNT_W'(ecc_uncorrected_sum);
      end
    end
  end

  // Injection request, one cycle per write of ECC_INJECT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ecc_control_q <= '0;
    end else begin
      ecc_control_q <= '0;
      if (sup_ecc_inject_wr) begin
        ecc_control_q.request   <= 1'b1;
        ecc_control_q.ram       <= sup_ecc_strb[0] ? sup_ecc_wdata[ECC_RAM_W-1:0] : '0;
        ecc_control_q.head      <= sup_ecc_strb[1] ? sup_ecc_wdata[8 +: HEAD_W] : '0;
        ecc_control_q.flip_one  <= sup_ecc_strb[1] && sup_ecc_wdata[12];
        ecc_control_q.flip_two  <= sup_ecc_strb[1] && sup_ecc_wdata[13];
        ecc_control_q.read_side <= sup_ecc_strb[1] && sup_ecc_wdata[14];
        ecc_control_q.data_pair <= sup_ecc_strb[1] && sup_ecc_wdata[15];
      end
    end
  end

  assign ecc_sup_status        = ecc_status_q;
  assign ecc_sup_first         = ecc_first_q;
  assign ecc_sup_corrected     = ecc_corrected_q;
  assign ecc_sup_uncorrected   = ecc_uncorrected_q;
  assign ecc_sup_corrected_set = ecc_set[ECC_ST_CORRECTED];
  assign ctrl_ram_ecc          = ecc_control_q;

  logic unused_ok;
  assign unused_ok = ^sup_ecc_strb[3:2];

endmodule
