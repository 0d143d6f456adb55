// Detection cell queue of one head

module sfr_detect_queue
  import sfr_pkg::*;
  import sfr_detect_pkg::*;
#(
  parameter int HEAD_ID = 0
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic                          sched_head_purge,

  input  logic                          push_queue_valid,
  input  sfr_cell_t                     push_queue_cell,
  output logic [QUEUE_CNT_W-1:0]        queue_push_fill,

  output logic                          queue_sched_valid,
  output sfr_cell_t                     queue_sched_cell,
  input  logic                          sched_queue_pop,

  output logic [NUM_SLOTS-1:0]          queue_busy,

  input  sfr_ecc_ctl_t                  ctrl_queue_ecc,
  output sfr_ecc_evt_t                  queue_ctrl_ecc
);

  localparam int CELL_BITS = $bits(sfr_cell_t);
  localparam int PREFETCH = 4;
  localparam int PREFETCH_CNT_W = $clog2(PREFETCH + 1);
  localparam int RD_LATENCY = 2;

  logic [QUEUE_CNT_W-1:0]              wr_ptr_q;
  logic [QUEUE_CNT_W-1:0]              rd_ptr_q;
  logic [RD_LATENCY-1:0]               rd_valid_q;
  logic [PREFETCH_CNT_W-1:0]           rd_inflight;
  logic [PREFETCH_CNT_W-1:0]           prefetch_count;
  logic                                ram_rd_en;
  logic [CELL_BITS-1:0]                ram_rd_data;
  logic                                head_valid_q;
  sfr_cell_t                           head_cell_q;
  logic                                prefetch_valid;
  sfr_cell_t                           prefetch_cell;
  logic                                prefetch_take;
  logic                                prefetch_in_ready;
  sfr_ecc_flip_t                       ram_inject;
  logic                                ram_ecc_corrected;
  logic                                ram_ecc_uncorrected;
  logic                                unused_ok;
  logic [NUM_SLOTS-1:0][QUEUE_CNT_W+2:0] slot_count_q;

  assign queue_push_fill = wr_ptr_q - rd_ptr_q;

  // Prefetch the RAM head into a short flop queue
  always_comb begin
    rd_inflight = '0;
    for (int i = 0; i < RD_LATENCY; i++) begin
      rd_inflight = rd_inflight + PREFETCH_CNT_W'(rd_valid_q[i]);
    end
  end

  assign ram_rd_en = !sched_head_purge && (wr_ptr_q != rd_ptr_q)
                   && (32'(prefetch_count) + 32'(rd_inflight) < PREFETCH);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      rd_valid_q <= '0;
    end else if (sched_head_purge) begin
      wr_ptr_q   <= '0;
      rd_ptr_q   <= '0;
      rd_valid_q <= '0;
    end else begin
      if (push_queue_valid) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_rd_en) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      rd_valid_q <= {rd_valid_q[RD_LATENCY-2:0], ram_rd_en};
    end
  end

  sfr_ram_1r1w #(
    .WIDTH        (CELL_BITS),
    .DEPTH        (CELL_QUEUE_DEPTH),
    .READ_LATENCY (RD_LATENCY)
  ) u_ram (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (push_queue_valid && !sched_head_purge),
    .wr_addr         (wr_ptr_q[QUEUE_ADDR_W-1:0]),
    .wr_data         (push_queue_cell),
    .rd_en           (ram_rd_en),
    .rd_addr         (rd_ptr_q[QUEUE_ADDR_W-1:0]),
    .rd_data         (ram_rd_data),
    .ecc_inject      (ram_inject),
    .ecc_corrected   (ram_ecc_corrected),
    .ecc_uncorrected (ram_ecc_uncorrected)
  );

  sfr_ram_ecc_tap #(
    .DEPTH        (CELL_QUEUE_DEPTH),
    .READ_LATENCY (RD_LATENCY),
    .RAM_INDEX    (ECC_RAM_DETECT_QUEUE),
    .OWNER_HEAD   (HEAD_ID)
  ) u_ram_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_queue_ecc),
    .wr_en               (push_queue_valid && !sched_head_purge),
    .wr_addr             (wr_ptr_q[QUEUE_ADDR_W-1:0]),
    .rd_en               (ram_rd_en),
    .rd_addr             (rd_ptr_q[QUEUE_ADDR_W-1:0]),
    .rd_written          (1'b1),
    .tap_ram_inject      (ram_inject),
    .ram_tap_corrected   (ram_ecc_corrected),
    .ram_tap_uncorrected (ram_ecc_uncorrected),
    .tap_ctrl_event      (queue_ctrl_ecc)
  );

  assign unused_ok = prefetch_in_ready;

  sfr_fifo #(
    .T     (sfr_cell_t),
    .DEPTH (PREFETCH)
  ) u_prefetch (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (sched_head_purge),
    .in_valid  (rd_valid_q[RD_LATENCY-1] && !sched_head_purge),
    .in_ready  (prefetch_in_ready),
    .in_data   (ram_rd_data),
    .out_valid (prefetch_valid),
    .out_ready (prefetch_take),
    .out_data  (prefetch_cell),
    .count     (prefetch_count)
  );

  // Registered queue head shown to the scheduler
  assign prefetch_take = prefetch_valid && (!head_valid_q || sched_queue_pop) && !sched_head_purge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (sched_head_purge) begin
      head_valid_q <= 1'b0;
    end else if (prefetch_take) begin
      head_valid_q <= 1'b1;
    end else if (sched_queue_pop) begin
      head_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (prefetch_take) begin
      head_cell_q <= prefetch_cell;
    end
  end

  assign queue_sched_valid = head_valid_q;
  assign queue_sched_cell  = head_cell_q;

  // Cells held per slot, for the busy vector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count_q <= '0;
    end else if (sched_head_purge) begin
      slot_count_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        logic in_slot;
        logic out_slot;
        in_slot  = push_queue_valid && (push_queue_cell.tag.slot == 1'(s));
        out_slot = sched_queue_pop && head_valid_q && (head_cell_q.tag.slot == 1'(s));
        if (in_slot && !out_slot) begin
          slot_count_q[s] <= slot_count_q[s] + 1'b1;
        end else if (!in_slot && out_slot) begin
          slot_count_q[s] <= slot_count_q[s] - 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      queue_busy[s] = (slot_count_q[s] != '0);
    end
  end

endmodule
