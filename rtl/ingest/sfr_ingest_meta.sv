// Ingest channel-chirp metadata FIFO

module sfr_ingest_meta
  import sfr_pkg::*;
  import sfr_ingest_pkg::*;
#(
  parameter int                HEAD_ID    = 0,
  localparam int               META_PTR_W = $clog2(INGEST_META_DEPTH),
  localparam int               META_CNT_W = META_PTR_W + 1
) (
  input  logic                                 clk,
  input  logic                                 rst_n,

  // Push of a completed channel-chirp
  input  logic                                 meta_push,
  input  sfr_ingest_cc_t                       push_entry,
  input  logic                                 push_slot,

  // Pops, rollback and purge
  input  logic                                 egress_meta_pop,
  input  logic                                 sched_head_purge,
  input  logic                                 rollback,
  input  logic [META_CNT_W-1:0]                meta_remove,
  input  logic                                 keep_doomed,
  output logic                                 meta_pop,
  output logic [META_CNT_W-1:0]                count_after_pop,
  output logic                                 protect_head,

  // Head of the FIFO
  output logic [META_CNT_W-1:0]                meta_count_q,
  output logic                                 meta_head_valid_q,
  output sfr_ingest_cc_t                       meta_head_q,
  output logic                                 cc_ready_q,
  output logic                                 doomed_q,
  output logic [NUM_SLOTS-1:0][META_CNT_W-1:0] slot_count_q,

  // RAM error injection and report
  input  sfr_ecc_ctl_t                         ctrl_meta_ecc,
  output sfr_ecc_evt_t                         meta_ctrl_ecc
);

  localparam int DOOM_WAIT = 4;
  localparam int READ_LATENCY = 2;
  localparam int ENTRY_W = $bits(sfr_ingest_cc_t);

  logic [META_PTR_W-1:0]        meta_wr_q;
  logic [META_PTR_W-1:0]        meta_rd_q;
  logic [2:0]                   doom_timer_q;
  logic                         doom_discard;
  logic [META_CNT_W-1:0]        remaining;
  logic [META_CNT_W-1:0]        count_next;
  logic                         head_valid_next;
  logic                         head_load;
  logic                         head_read;
  logic [READ_LATENCY-1:0]      read_pending_q;
  logic                         read_cancel;
  logic [ENTRY_W-1:0]           ram_rd_data;

  // Pop and protection of the offered head
  assign doom_discard    = doomed_q && (doom_timer_q == '0) && !egress_meta_pop;
  assign meta_pop        = (egress_meta_pop || doom_discard) && meta_head_valid_q;
  assign count_after_pop = meta_count_q - META_CNT_W'(meta_pop);
  assign protect_head    = !meta_pop && (cc_ready_q || doomed_q) && (meta_count_q != '0);
  assign remaining       = count_after_pop - meta_remove;
  assign count_next      = remaining + META_CNT_W'(meta_push);

  // Refill the head register. A push into an empty FIFO is written through, and after a pop
  // the next entry is read from the RAM, so the head is briefly invalid and not offered.
  assign head_load   = (remaining == '0) && meta_push;
  assign head_read   = (remaining != '0) && meta_pop;
  assign read_cancel = (remaining == '0);

  always_comb begin
    head_valid_next = meta_head_valid_q;
    if (remaining == '0) begin
      head_valid_next = meta_push;
    end else if (meta_pop) begin
      head_valid_next = 1'b0;
    end else if (read_pending_q[READ_LATENCY-1]) begin
      head_valid_next = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_head_valid_q <= 1'b0;
      read_pending_q    <= '0;
    end else begin
      meta_head_valid_q <= head_valid_next;
      read_pending_q    <= read_cancel ? '0
                         : {read_pending_q[READ_LATENCY-2:0], head_read};
    end
  end

  always_ff @(posedge clk) begin
    if (head_load) begin
      meta_head_q <= push_entry;
    end else if (read_pending_q[READ_LATENCY-1] && !read_cancel) begin
      meta_head_q <= sfr_ingest_cc_t'(ram_rd_data);
    end
  end

  // Pointers, counts and the doomed head
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_wr_q    <= '0;
      meta_rd_q    <= '0;
      meta_count_q <= '0;
      slot_count_q <= '0;
      doomed_q     <= 1'b0;
      doom_timer_q <= '0;
      cc_ready_q   <= 1'b0;
    end else begin
      logic [NUM_SLOTS-1:0][META_CNT_W-1:0] slot_next;
      logic                                 doomed_next;

      slot_next = slot_count_q;
      if (meta_pop) begin
        slot_next[meta_head_q.tag.slot] = slot_next[meta_head_q.tag.slot] - 1'b1;
      end
      if (sched_head_purge) begin
        slot_next = '0;
        if (protect_head) begin
          slot_next[meta_head_q.tag.slot] = META_CNT_W'(1);
        end
      end else if (rollback) begin
        slot_next[push_slot] = slot_next[push_slot] - meta_remove;
      end
      if (meta_push) begin
        slot_next[push_slot] = slot_next[push_slot] + 1'b1;
      end

      doomed_next = doomed_q;
      if (meta_pop) begin
        doomed_next = 1'b0;
      end
      if (keep_doomed) begin
        doomed_next = 1'b1;
      end

      meta_rd_q    <= meta_rd_q + META_PTR_W'(meta_pop);
      meta_wr_q    <= meta_wr_q - META_PTR_W'(meta_remove) + META_PTR_W'(meta_push);
      meta_count_q <= count_next;
      slot_count_q <= slot_next;
      doomed_q     <= doomed_next;
      if (keep_doomed && !doomed_q) begin
        doom_timer_q <= 3'(DOOM_WAIT - 1);
      end else if (doom_timer_q != '0) begin
        doom_timer_q <= doom_timer_q - 1'b1;
      end
      cc_ready_q <= (count_next != '0) && head_valid_next && !doomed_next && !sched_head_purge;
    end
  end

  // Entry storage
  sfr_ecc_flip_t ram_inject;
  logic       ram_corrected;
  logic       ram_uncorrected;

  sfr_ram_1r1w #(
    .WIDTH        (ENTRY_W),
    .DEPTH        (INGEST_META_DEPTH),
    .READ_LATENCY (READ_LATENCY)
  ) u_entries (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (meta_push),
    .wr_addr         (meta_wr_q),
    .wr_data         (ENTRY_W'(push_entry)),
    .rd_en           (head_read),
    .rd_addr         (meta_rd_q + META_PTR_W'(1)),
    .rd_data         (ram_rd_data),
    .ecc_inject      (ram_inject),
    .ecc_corrected   (ram_corrected),
    .ecc_uncorrected (ram_uncorrected)
  );

  sfr_ram_ecc_tap #(
    .DEPTH        (INGEST_META_DEPTH),
    .READ_LATENCY (READ_LATENCY),
    .RAM_INDEX    (ECC_RAM_INGEST_BUFFER),
    .OWNER_HEAD   (HEAD_ID)
  ) u_entries_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_meta_ecc),
    .wr_en               (meta_push),
    .wr_addr             (meta_wr_q),
    .rd_en               (head_read),
    .rd_addr             (meta_rd_q + META_PTR_W'(1)),
    .rd_written          (1'b1),
    .tap_ram_inject      (ram_inject),
    .ram_tap_corrected   (ram_corrected),
    .ram_tap_uncorrected (ram_uncorrected),
    .tap_ctrl_event      (meta_ctrl_ecc)
  );

endmodule
