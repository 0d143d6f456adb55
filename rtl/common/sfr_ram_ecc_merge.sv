// RAM error report merge

module sfr_ram_ecc_merge
  import sfr_pkg::*;
#(
  parameter int NUM_INPUTS = 1,
  parameter int STAGES     = ECC_MERGE_STAGES
) (
  input  logic                          clk,
  input  logic                          rst_n,

  input  sfr_ecc_evt_t [NUM_INPUTS-1:0] tap_merge_event,
  output sfr_ecc_evt_t                  merge_ctrl_event
);

  localparam int GROUPS = (NUM_INPUTS + ECC_MERGE_FAN_IN - 1) / ECC_MERGE_FAN_IN;
  localparam int SUM_W = ECC_COPY_W + $clog2(ECC_MERGE_FAN_IN + 1);

  if (STAGES < 1) begin : g_bad_stages
    $error("sfr_ram_ecc_merge needs at least one stage");
  end

  if (NUM_INPUTS <= ECC_MERGE_FAN_IN) begin : g_leaf
    sfr_ecc_evt_t            merged;
    logic [SUM_W-1:0]        corrected_sum;
    logic [SUM_W-1:0]        uncorrected_sum;
    sfr_ecc_evt_t            stage_q [STAGES];

    // Add the counts, OR the fatal heads and keep the lowest reporting input
    always_comb begin
      merged          = '0;
      corrected_sum   = '0;
      uncorrected_sum = '0;
      for (int i = NUM_INPUTS - 1; i >= 0; i--) begin
        corrected_sum         = corrected_sum + SUM_W'(tap_merge_event[i].corrected);
        uncorrected_sum       = uncorrected_sum + SUM_W'(tap_merge_event[i].uncorrected);
        merged.fatal_head     = merged.fatal_head | tap_merge_event[i].fatal_head;
        merged.fatal_shared   = merged.fatal_shared | tap_merge_event[i].fatal_shared;
        if ((tap_merge_event[i].corrected != '0) || (tap_merge_event[i].uncorrected != '0)) begin
          merged.first_uncorrected = tap_merge_event[i].first_uncorrected;
          merged.shared            = tap_merge_event[i].shared;
          merged.head              = tap_merge_event[i].head;
          merged.ram               = tap_merge_event[i].ram;
          merged.addr              = tap_merge_event[i].addr;
        end
      end
      merged.corrected   = (corrected_sum > SUM_W'({ECC_COPY_W{1'b1}}))
                         ? '1 : ECC_COPY_W'(corrected_sum);
      merged.uncorrected = (uncorrected_sum > SUM_W'({ECC_COPY_W{1'b1}}))
                         ? '1 : ECC_COPY_W'(uncorrected_sum);
    end

    // Register, then delay to the common report latency
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_q[0] <= '0;
      end else begin
        stage_q[0] <= merged;
      end
    end

    for (genvar stage = 1; stage < STAGES; stage++) begin : g_delay
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          stage_q[stage] <= '0;
        end else begin
          stage_q[stage] <= stage_q[stage-1];
        end
      end
    end

    assign merge_ctrl_event = stage_q[STAGES-1];
  end else begin : g_tree
    sfr_ecc_evt_t [GROUPS-1:0] group_event;

    if (STAGES < 2) begin : g_too_wide
      $error("sfr_ram_ecc_merge has more inputs than its stages can merge");
    end

    // Merge each run of inputs in one stage, then the runs in the rest
    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      localparam int FIRST = group * ECC_MERGE_FAN_IN;
      localparam int COUNT = (NUM_INPUTS - FIRST < ECC_MERGE_FAN_IN)
                           ? NUM_INPUTS - FIRST : ECC_MERGE_FAN_IN;

      sfr_ram_ecc_merge #(
        .NUM_INPUTS (COUNT),
        .STAGES     (1)
      ) u_group (
        .clk              (clk),
        .rst_n            (rst_n),
        .tap_merge_event  (tap_merge_event[FIRST +: COUNT]),
        .merge_ctrl_event (group_event[group])
      );
    end

    sfr_ram_ecc_merge #(
      .NUM_INPUTS (GROUPS),
      .STAGES     (STAGES - 1)
    ) u_rest (
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_merge_event  (group_event),
      .merge_ctrl_event (merge_ctrl_event)
    );
  end

endmodule
