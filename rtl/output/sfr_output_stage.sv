// Point output record staging

module sfr_output_stage
  import sfr_pkg::*;
#(
  parameter int  NUM_HEADS  = NUM_HEADS_MAX,
  localparam int HEAD_IDX_W = (NUM_HEADS > 1) ? $clog2(NUM_HEADS) : 1,
  localparam int PTR_W      = $clog2(RECORD_STAGE_DEPTH) + 1
) (
  input  logic                                                 clk,
  input  logic                                                 rst_n,
  input  logic                                                 stage_active,
  input  logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0][EPOCH_W-1:0] sched_slot_epoch,
  input  logic          [NUM_HEADS-1:0]                        sched_head_purge,
  input  logic                                                 sched_detect_pop_valid,
  input  logic          [HEAD_W-1:0]                           sched_detect_pop_head,

  input  logic                                                 angle_output_valid,
  output logic                                                 angle_output_ready,
  input  sfr_rec_msg_t                                         angle_output_msg,
  output logic          [NUM_HEADS-1:0]                        output_sched_room,

  input  logic                                                 pack_stage_read,
  input  logic          [HEAD_IDX_W-1:0]                       pack_stage_head,
  output sfr_rec_msg_t                                         stage_pack_msg,
  input  logic                                                 pack_stage_consume,
  input  logic                                                 pack_stage_consume_slot,
  output logic          [NUM_HEADS-1:0][PTR_W-1:0]             stage_pack_count,
  output logic          [NUM_HEADS-1:0][NUM_SLOTS-1:0]         stage_busy,

  input  sfr_ecc_ctl_t                                         ctrl_stage_ecc,
  output sfr_ecc_evt_t                                         stage_ctrl_ecc
);

  localparam int ENTRY_W = $bits(sfr_rec_msg_t);
  localparam int RAM_DEPTH = NUM_HEADS * RECORD_STAGE_DEPTH;
  localparam int RAM_ADDR_W = $clog2(RAM_DEPTH);
  localparam int ENTRY_IDX_W = $clog2(RECORD_STAGE_DEPTH);
  localparam int RESERVE_W = PTR_W + 1;

  logic [NUM_HEADS-1:0][PTR_W-1:0]                  wr_ptr_q;
  logic [NUM_HEADS-1:0][PTR_W-1:0]                  rd_ptr_q;
  logic [NUM_HEADS-1:0][RESERVE_W-1:0]              reserve_q;
  logic [NUM_HEADS-1:0][RESERVE_W-1:0]              reserve_next;
  logic [NUM_HEADS-1:0]                             room_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][PTR_W-1:0]   slot_count_q;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0][PTR_W-1:0]   slot_count_next;
  logic [NUM_HEADS-1:0][NUM_SLOTS-1:0]              busy_q;

  logic [HEAD_IDX_W-1:0] in_head;
  logic                  in_head_ok;
  logic                  in_fresh;
  logic                  in_accept;
  logic                  in_keep;
  logic                  in_discard;
  logic [RAM_ADDR_W-1:0] ram_wr_addr;
  sfr_ecc_flip_t         ram_inject;
  logic                  ram_corrected;
  logic                  ram_uncorrected;
  logic [RAM_ADDR_W-1:0] ram_rd_addr;
  logic [ENTRY_W-1:0]    ram_rd_data;

  // Classify an arriving message
  assign in_head    = angle_output_msg.tag.head[HEAD_IDX_W-1:0];
  assign in_head_ok = (32'(angle_output_msg.tag.head) < 32'(NUM_HEADS));
  assign in_fresh   = (angle_output_msg.tag.epoch
                       == sched_slot_epoch[in_head][angle_output_msg.tag.slot]);
  assign angle_output_ready = stage_active
                           && ((wr_ptr_q[in_head] - rd_ptr_q[in_head]) != PTR_W'(RECORD_STAGE_DEPTH));
  assign in_accept  = angle_output_valid && angle_output_ready;
  assign in_keep    = in_accept && in_head_ok && in_fresh && !sched_head_purge[in_head];
  assign in_discard = in_accept && !in_keep;

  // Staging storage, one region per head
  assign ram_wr_addr = RAM_ADDR_W'({in_head, wr_ptr_q[in_head][ENTRY_IDX_W-1:0]});
  assign ram_rd_addr = RAM_ADDR_W'({pack_stage_head, rd_ptr_q[pack_stage_head][ENTRY_IDX_W-1:0]});

  sfr_ram_1r1w #(
    .WIDTH        (ENTRY_W),
    .DEPTH        (RAM_DEPTH),
    .READ_LATENCY (2)
  ) u_stage_ram (
    .clk             (clk),
    .rst_n           (rst_n),
    .wr_en           (in_keep),
    .wr_addr         (ram_wr_addr),
    .wr_data         (angle_output_msg),
    .rd_en           (pack_stage_read),
    .rd_addr         (ram_rd_addr),
    .rd_data         (ram_rd_data),
    .ecc_inject      (ram_inject),
    .ecc_corrected   (ram_corrected),
    .ecc_uncorrected (ram_uncorrected)
  );

  sfr_ram_ecc_tap #(
    .DEPTH        (RAM_DEPTH),
    .READ_LATENCY (2),
    .RAM_INDEX    (ECC_RAM_OUTPUT_STAGE),
    .HEAD_STRIDE  (1 << ENTRY_IDX_W)
  ) u_stage_ecc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .ctrl_ecc_control    (ctrl_stage_ecc),
    .wr_en               (in_keep),
    .wr_addr             (ram_wr_addr),
    .rd_en               (pack_stage_read),
    .rd_addr             (ram_rd_addr),
    .rd_written          (1'b1),
    .tap_ram_inject      (ram_inject),
    .ram_tap_corrected   (ram_corrected),
    .ram_tap_uncorrected (ram_uncorrected),
    .tap_ctrl_event      (stage_ctrl_ecc)
  );

  assign stage_pack_msg = sfr_rec_msg_t'(ram_rd_data);

  // Reservations count pops whose message has not left staging
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      reserve_next[head] = reserve_q[head];
      if (sched_detect_pop_valid && (sched_detect_pop_head == HEAD_W'(head))) begin
        reserve_next[head] = reserve_next[head] + 1'b1;
      end
      if (in_discard && in_head_ok && (in_head == HEAD_IDX_W'(head)) && (reserve_q[head] != '0)) begin
        reserve_next[head] = reserve_next[head] - 1'b1;
      end
      if (pack_stage_consume && (pack_stage_head == HEAD_IDX_W'(head))) begin
        reserve_next[head] = reserve_next[head] - 1'b1;
      end
    end
  end

  // Staged entries per slot
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        slot_count_next[head][slot] = slot_count_q[head][slot];
        if (in_keep && (in_head == HEAD_IDX_W'(head)) && (angle_output_msg.tag.slot == 1'(slot))) begin
          slot_count_next[head][slot] = slot_count_next[head][slot] + 1'b1;
        end
        if (pack_stage_consume && (pack_stage_head == HEAD_IDX_W'(head))
            && (pack_stage_consume_slot == 1'(slot))) begin
          slot_count_next[head][slot] = slot_count_next[head][slot] - 1'b1;
        end
      end
    end
  end

  // Pointers, reservations and flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      reserve_q    <= '0;
      room_q       <= '0;
      slot_count_q <= '0;
      busy_q       <= '0;
    end else begin
      for (int head = 0; head < NUM_HEADS; head++) begin
        if (in_keep && (in_head == HEAD_IDX_W'(head))) begin
          wr_ptr_q[head] <= wr_ptr_q[head] + 1'b1;
        end
        if (pack_stage_consume && (pack_stage_head == HEAD_IDX_W'(head))) begin
          rd_ptr_q[head] <= rd_ptr_q[head] + 1'b1;
        end
        room_q[head] <= stage_active && (reserve_next[head] < RESERVE_W'(RECORD_STAGE_DEPTH));
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          busy_q[head][slot] <= (slot_count_next[head][slot] != '0);
        end
      end
      reserve_q    <= reserve_next;
      slot_count_q <= slot_count_next;
    end
  end

  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      stage_pack_count[head] = wr_ptr_q[head] - rd_ptr_q[head];
    end
  end

  // Error correction reports are wired up with SECDED

  assign output_sched_room = room_q;
  assign stage_busy        = busy_q;

endmodule
