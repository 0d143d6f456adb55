// Local error completions of one direction

module sfr_fabric_local
  import sfr_pkg::*;
#(
  parameter int  NUM_IDS = 16,
  parameter int  DEPTH   = 16,
  parameter bit  WRITE   = 1'b0,
  localparam int ID_W    = $clog2(NUM_IDS),
  localparam int COUNT_W  = $clog2(DEPTH + 1),
  localparam int CLIENT_W = $clog2(NUM_CLIENTS),
  localparam int CLIENTS  = NUM_CLIENTS
) (
  input  logic               clk,
  input  logic               rst_n,

  input  logic               push_valid,
  output logic               push_ready,
  input  logic [ID_W-1:0]    push_id,
  input  logic               push_slot,
  input  logic [3:0]         push_len,

  input  logic [CLIENTS-1:0] drop_done,
  input  logic [NUM_IDS-1:0] id_idle,
  input  logic               emit_allow,

  output logic [NUM_IDS-1:0] id_poison,
  output logic               emit_valid,
  output logic [ID_W-1:0]    emit_id,
  output logic               emit_slot,
  output logic               emit_last
);

  typedef struct packed {
    logic [ID_W-1:0] id;
    logic            slot;
    logic [3:0]      len;
  } entry_t;

  entry_t                            push_entry;
  entry_t                            front;
  logic                              front_valid;
  logic                              pop;
  logic [COUNT_W-1:0]                fifo_count;
  logic [3:0]                        beat_q;
  logic [CLIENTS-1:0][COUNT_W-1:0]   drops_q;
  logic [CLIENT_W-1:0]               front_client;
  logic                              beats_ready;
  logic [NUM_IDS-1:0][COUNT_W-1:0]   id_count_q;

  assign push_entry.id   = push_id;
  assign push_entry.slot = push_slot;
  assign push_entry.len  = push_len;

  sfr_fifo #(
    .T     (entry_t),
    .DEPTH (DEPTH)
  ) u_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (push_valid),
    .in_ready  (push_ready),
    .in_data   (push_entry),
    .out_valid (front_valid),
    .out_ready (pop),
    .out_data  (front),
    .count     (fifo_count)
  );

  // A write response waits for the beats of its burst to be dropped, which happens in order
  // per client
  assign front_client = front.id[ID_W-1 -: CLIENT_W];

  if (WRITE) begin : g_write
    assign beats_ready = (drops_q[front_client] != '0);
    assign emit_last   = 1'b1;
  end else begin : g_read
    assign beats_ready = 1'b1;
    assign emit_last   = (beat_q == front.len);
  end

  assign emit_valid = front_valid && beats_ready && id_idle[front.id] && emit_allow;
  assign emit_id    = front.id;
  assign emit_slot  = front.slot;
  assign pop        = emit_valid && emit_last;

  // Beat of the front read and bursts whose beats are dropped
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q  <= '0;
      drops_q <= '0;
    end else begin
      if (emit_valid) begin
        beat_q <= emit_last ? '0 : (beat_q + 1'b1);
      end
      if (WRITE) begin
        for (int client = 0; client < CLIENTS; client++) begin
          drops_q[client] <= drops_q[client] + COUNT_W'(drop_done[client])
                           - COUNT_W'(pop && (front_client == CLIENT_W'(client)));
        end
      end
    end
  end

  // Entries per ID, so that no AXI transaction of the ID is issued behind one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_count_q <= '0;
    end else begin
      for (int id = 0; id < NUM_IDS; id++) begin
        id_count_q[id] <= id_count_q[id]
                        + COUNT_W'(push_valid && push_ready && (push_id == ID_W'(id)))
                        - COUNT_W'(pop && (front.id == ID_W'(id)));
      end
    end
  end

  always_comb begin
    for (int id = 0; id < NUM_IDS; id++) begin
      id_poison[id] = (id_count_q[id] != '0);
    end
  end

  logic unused_ok;
  assign unused_ok = ^{fifo_count, front.len, beat_q};

endmodule
