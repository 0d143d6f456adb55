// Memory fabric responses of one direction

module sfr_fabric_resp_dir
  import sfr_pkg::*;
#(
  parameter int           NUM_HEADS   = NUM_HEADS_MAX,
  parameter bit           WRITE       = 1'b0,
  parameter int           DATA_W      = AXI_DATA_W,
  parameter int           DEPTH       = 16,
  parameter int           LOCAL_DEPTH = 16,
  parameter logic [15:0]  ID_USED     = 16'hFFFF,
  localparam int          NUM_IDS     = 1 << AXI_ID_W,
  localparam int          COUNT_W     = $clog2(DEPTH + 1),
  localparam int          CLIENT_W    = $clog2(NUM_CLIENTS)
) (
  input  logic                          clk,
  input  logic                          rst_n,
  input  logic [RESP_LIMIT_W-1:0]       limit,
  input  logic [NUM_HEADS-1:0]          stopped,

  // Granted requests, issued or refused
  input  logic                          grant_valid,
  input  logic                          grant_pass,
  input  logic [AXI_ID_W-1:0]           grant_id,
  input  logic                          grant_slot,
  input  logic [3:0]                    grant_len,
  input  logic [NUM_CLIENTS-1:0]        drop_done,
  output logic                          local_room,
  output logic [NUM_IDS-1:0]            poison,

  // AXI responses taken at the port
  input  logic                          axi_valid,
  input  logic [AXI_ID_W-1:0]           axi_id,
  input  logic [DATA_W-1:0]             axi_data,
  input  logic [1:0]                    axi_resp,
  input  logic                          axi_last,

  // Responses to the clients
  output logic [NUM_CLIENTS-1:0]        deliver_valid,
  output logic [DATA_W-1:0]             deliver_data,
  output logic                          deliver_last,
  output logic                          deliver_err,
  output logic [HEAD_W-1:0]             deliver_head,

  // Completed transactions and head state
  output logic                          retire,
  output logic [AXI_ID_W-1:0]           retire_id,
  output logic                          done_valid,
  output logic [HEAD_W-1:0]             done_head,
  output logic                          done_slot,
  output logic [NUM_HEADS-1:0]          bus_error,
  output logic [NUM_HEADS-1:0]          late_fire,
  output logic [NUM_HEADS-1:0]          head_busy,

  // State seen by the bound checker
  output logic [NUM_IDS-1:0][COUNT_W-1:0] id_outstanding,
  output logic                          capture_valid,
  output logic                          capture_last,
  output logic                          capture_known
);

  logic [NUM_IDS-1:0]              front_slot;
  logic [NUM_IDS-1:0][COUNT_W-1:0] id_count;
  logic [NUM_IDS-1:0]              id_answered;
  logic [NUM_IDS-1:0]              id_unanswered;
  logic [NUM_IDS-1:0][3:0]         id_next_len;
  logic [NUM_IDS-1:0][3:0]         id_next_beat;
  logic [NUM_IDS-1:0]              id_fire;
  logic [NUM_IDS-1:0]              id_drained;

  logic                            valid_q;
  logic [AXI_ID_W-1:0]             id_q;
  logic [DATA_W-1:0]               data_q;
  logic [1:0]                      resp_q;
  logic                            last_q;
  logic                            known;
  logic                            swallow;
  logic                            axi_deliver;
  logic                            id_stopped;
  logic [NUM_HEADS_MAX-1:0]        stopped_all;

  logic [NUM_IDS-1:0]              answer_need;
  logic                            answer_pick_valid;
  logic [AXI_ID_W-1:0]             answer_pick;
  logic                            answer_claim;
  logic                            answer_active_q;
  logic [AXI_ID_W-1:0]             answer_id_q;
  logic [3:0]                      answer_len_q;
  logic [3:0]                      answer_beat_q;
  logic                            answer_emit;
  logic                            answer_last;

  logic                            local_emit;
  logic [AXI_ID_W-1:0]             local_id;
  logic                            local_slot;
  logic                            local_last;

  logic [NUM_CLIENTS-1:0]          deliver_valid_q;
  logic [DATA_W-1:0]               deliver_data_q;
  logic                            deliver_last_q;
  logic                            deliver_err_q;
  logic [HEAD_W-1:0]               deliver_head_q;

  // Capture the response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= axi_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (axi_valid) begin
      id_q   <= axi_id;
      data_q <= axi_data;
      resp_q <= axi_resp;
      last_q <= WRITE ? 1'b1 : axi_last;
    end
  end

  // A response of an answered front is dropped, one of a stopped head is an error
  assign known       = (id_count[id_q] != '0);
  assign swallow     = id_answered[id_q];
  assign axi_deliver = valid_q && !swallow;
  assign stopped_all = NUM_HEADS_MAX'(stopped);
  assign id_stopped  = stopped_all[id_q[HEAD_W-1:0]];

  // Slot order, answered entries and response timer of every ID
  sfr_fabric_order #(
    .NUM_IDS (NUM_IDS),
    .DEPTH   (DEPTH),
    .ID_USED (ID_USED),
    .READ    (!WRITE)
  ) u_order (
    .clk         (clk),
    .rst_n       (rst_n),
    .limit       (limit),
    .push_valid  (grant_valid && grant_pass),
    .push_id     (grant_id),
    .push_slot   (grant_slot),
    .push_len    (grant_len),
    .pop_valid   (valid_q && last_q),
    .pop_id      (id_q),
    .beat_valid  (axi_deliver),
    .claim_valid (answer_claim),
    .claim_id    (answer_pick),
    .front_slot  (front_slot),
    .count       (id_count),
    .answered    (id_answered),
    .unanswered  (id_unanswered),
    .next_len    (id_next_len),
    .next_beat   (id_next_beat),
    .fire        (id_fire)
  );

  // Pick the next transaction of a stopped head to answer, never the ID in the capture
  // register, whose front may be completing in this cycle
  always_comb begin
    answer_pick_valid = 1'b0;
    answer_pick       = '0;
    for (int id = NUM_IDS - 1; id >= 0; id--) begin
      answer_need[id] = stopped_all[HEAD_W'(id)] && id_unanswered[id]
                     && !(valid_q && (id_q == AXI_ID_W'(id)));
      if (answer_need[id]) begin
        answer_pick_valid = 1'b1;
        answer_pick       = AXI_ID_W'(id);
      end
    end
  end

  assign answer_claim = !answer_active_q && answer_pick_valid;
  assign answer_emit  = answer_active_q && !axi_deliver;
  assign answer_last  = WRITE || (answer_beat_q == answer_len_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      answer_active_q <= 1'b0;
    end else if (answer_claim) begin
      answer_active_q <= 1'b1;
    end else if (answer_emit && answer_last) begin
      answer_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (answer_claim) begin
      answer_id_q   <= answer_pick;
      answer_len_q  <= id_next_len[answer_pick];
      answer_beat_q <= id_next_beat[answer_pick];
    end else if (answer_emit) begin
      answer_beat_q <= answer_beat_q + 1'b1;
    end
  end

  // An ID counts as drained for a local completion once nothing of it waits for an answer
  assign id_drained = ~id_unanswered;

  // Local completions of refused requests fill the cycles without a response or an answer
  sfr_fabric_local #(
    .NUM_IDS (NUM_IDS),
    .DEPTH   (LOCAL_DEPTH),
    .WRITE   (WRITE)
  ) u_local (
    .clk        (clk),
    .rst_n      (rst_n),
    .push_valid (grant_valid && !grant_pass),
    .push_ready (local_room),
    .push_id    (grant_id),
    .push_slot  (grant_slot),
    .push_len   (grant_len),
    .drop_done  (drop_done),
    .id_idle    (id_drained),
    .emit_allow (!valid_q && !answer_active_q),
    .id_poison  (poison),
    .emit_valid (local_emit),
    .emit_id    (local_id),
    .emit_slot  (local_slot),
    .emit_last  (local_last)
  );

  // Deliver an AXI response, an answer or a local completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deliver_valid_q <= '0;
    end else begin
      deliver_valid_q <= '0;
      if (axi_deliver) begin
        deliver_valid_q[id_q[AXI_ID_W-1 -: CLIENT_W]] <= 1'b1;
      end else if (answer_emit) begin
        deliver_valid_q[answer_id_q[AXI_ID_W-1 -: CLIENT_W]] <= 1'b1;
      end else if (local_emit) begin
        deliver_valid_q[local_id[AXI_ID_W-1 -: CLIENT_W]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (axi_deliver) begin
      deliver_data_q <= data_q;
      deliver_last_q <= last_q;
      deliver_err_q  <= resp_q[1] || id_stopped;
      deliver_head_q <= id_q[HEAD_W-1:0];
    end else if (answer_emit) begin
      deliver_data_q <= '0;
      deliver_last_q <= answer_last;
      deliver_err_q  <= 1'b1;
      deliver_head_q <= answer_id_q[HEAD_W-1:0];
    end else if (local_emit) begin
      deliver_data_q <= '0;
      deliver_last_q <= local_last;
      deliver_err_q  <= 1'b1;
      deliver_head_q <= local_id[HEAD_W-1:0];
    end
  end

  assign deliver_valid = deliver_valid_q;
  assign deliver_data  = deliver_data_q;
  assign deliver_last  = deliver_last_q;
  assign deliver_err   = deliver_err_q;
  assign deliver_head  = deliver_head_q;

  // Completions: an AXI transaction when its response arrives, answered or not
  assign retire     = valid_q && last_q && known;
  assign retire_id  = id_q;
  assign done_valid = retire || (local_emit && local_last);
  assign done_head  = valid_q ? id_q[HEAD_W-1:0] : local_id[HEAD_W-1:0];
  assign done_slot  = valid_q ? front_slot[id_q] : local_slot;

  // Events and state per head
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      bus_error[head] = valid_q && resp_q[1] && !id_stopped && (id_q[HEAD_W-1:0] == HEAD_W'(head));
      late_fire[head] = 1'b0;
      head_busy[head] = answer_active_q && (answer_id_q[HEAD_W-1:0] == HEAD_W'(head));
      for (int id = 0; id < NUM_IDS; id++) begin
        if (HEAD_W'(id) == HEAD_W'(head)) begin
          late_fire[head] = late_fire[head] || id_fire[id];
          head_busy[head] = head_busy[head] || (id_count[id] != '0);
        end
      end
    end
  end

  assign id_outstanding = id_count;
  assign capture_valid  = valid_q;
  assign capture_last   = last_q;
  assign capture_known  = known;

  logic unused_ok;
  assign unused_ok = ^{resp_q[0], front_slot[0]};

endmodule
