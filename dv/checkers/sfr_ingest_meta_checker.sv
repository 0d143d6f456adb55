// Ingest metadata FIFO checker

module sfr_ingest_meta_checker
  import sfr_pkg::*;
  import sfr_ingest_pkg::*;
#(
  localparam int CNT_W = $clog2(INGEST_META_DEPTH) + 1
) (
  input logic             clk,
  input logic             rst_n,
  input logic             meta_push,
  input logic             push_slot,
  input logic             purge,
  input logic             rollback,
  input logic             keep_doomed,
  input logic [NUM_SLOTS-1:0][CNT_W-1:0] slot_count,
  input logic             meta_pop,
  input logic             egress_pop,
  input logic [CNT_W-1:0] meta_count,
  input logic             head_valid,
  input logic [1:0]       read_pending,
  input logic             cc_ready,
  input logic             protect_head,
  input logic [CNT_W-1:0] meta_remove
);

  // The head register is valid or being read whenever the FIFO holds an entry
  a_head_covered : assert property (@(posedge clk) disable iff (!rst_n)
    (meta_count != '0) |-> head_valid || (read_pending != '0));

  a_head_has_entry : assert property (@(posedge clk) disable iff (!rst_n)
    head_valid |-> (meta_count != '0));

  a_one_read : assert property (@(posedge clk) disable iff (!rst_n)
    $onehot0(read_pending) && !(head_valid && (read_pending != '0)));

  // A channel-chirp is offered and popped only from a valid head
  a_ready_has_head : assert property (@(posedge clk) disable iff (!rst_n)
    cc_ready |-> head_valid);

  a_pop_has_head : assert property (@(posedge clk) disable iff (!rst_n)
    meta_pop |-> head_valid);

  a_egress_pop_offered : assert property (@(posedge clk) disable iff (!rst_n)
    egress_pop && (meta_count != '0) |-> head_valid);

  // A rollback never removes the head already offered
  a_remove_keeps_head : assert property (@(posedge clk) disable iff (!rst_n)
    protect_head |-> (meta_remove < meta_count));

  // A rollback leaves the dropped slot nothing but a kept head
  a_rollback_clears_slot : assert property (@(posedge clk) disable iff (!rst_n)
    rollback && !purge |=> (slot_count[$past(push_slot)] == CNT_W'($past(keep_doomed))));

  // No entry is pushed into a full FIFO
  a_no_overflow : assert property (@(posedge clk) disable iff (!rst_n)
    meta_push |-> (meta_count < CNT_W'(INGEST_META_DEPTH)) || meta_pop);

endmodule

bind sfr_ingest_meta sfr_ingest_meta_checker u_sfr_ingest_meta_checker (
  .clk          (clk),
  .rst_n        (rst_n),
  .meta_push    (meta_push),
  .push_slot    (push_slot),
  .purge        (sched_head_purge),
  .rollback     (rollback),
  .keep_doomed  (keep_doomed),
  .slot_count   (slot_count_q),
  .meta_pop     (meta_pop),
  .egress_pop   (egress_meta_pop),
  .meta_count   (meta_count_q),
  .head_valid   (meta_head_valid_q),
  .read_pending (read_pending_q),
  .cc_ready     (cc_ready_q),
  .protect_head (protect_head),
  .meta_remove  (meta_remove)
);
