// Cube writer share of write beats

module sfr_fabric_share_checker
  import sfr_pkg::*;
#(
  parameter int BEATS_W = 8
) (
  input logic                        clk,
  input logic                        rst_n,
  input logic                        cube_waiting,
  input logic                        grant_cube,
  input logic [BEATS_W-1:0]          cube_beats,
  input logic                        grant_other,
  input logic [1:0]                  arb_grant_client,
  input logic [NUM_CLIENTS-1:0][3:0] port_arb_len,
  input logic                        arb_grant_valid,
  input logic                        arb_grant_pass,
  input logic [NUM_CLIENTS-1:0]      other_valid
);

  // The cube writer is guaranteed four fifths of the write beats granted while it waits
  localparam int SHARE_NUM = 4;
  localparam int SHARE_DEN = 5;

  longint unsigned cube_q;
  longint unsigned other_q;
  longint unsigned waiting_q;
  longint unsigned worst_cube_q;
  longint unsigned worst_other_q;
  int unsigned     minimum;

  // Count the beats granted in the cycles in which the cube writer waits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cube_q        <= 0;
      other_q       <= 0;
      waiting_q     <= 0;
      worst_cube_q  <= 0;
      worst_other_q <= 0;
    end else if (cube_waiting) begin
      longint unsigned cube_next;
      longint unsigned other_next;
      cube_next  = cube_q;
      other_next = other_q;
      if (grant_cube) begin
        cube_next = cube_next + longint'(cube_beats);
      end
      if (grant_other && arb_grant_pass) begin
        other_next = other_next + longint'(port_arb_len[arb_grant_client]) + 1;
      end
      cube_q    <= cube_next;
      other_q   <= other_next;
      waiting_q <= waiting_q + 1;

      // Keep the running counts at which the share was lowest
      if (other_next != 0
          && (worst_cube_q + worst_other_q == 0
              || cube_next * (worst_cube_q + worst_other_q)
                 < worst_cube_q * (cube_next + other_next))) begin
        worst_cube_q  <= cube_next;
        worst_other_q <= other_next;
      end
    end
  end

  // Longest wait of a Doppler or point output write, in the cycles in which it could be
  // granted (checks passed, a slot of the 8 free, the port able to take it)
  int unsigned wait_q   [NUM_CLIENTS];
  int unsigned wait_max [NUM_CLIENTS];
  int unsigned wait_limit;

  initial begin
    for (int client = 0; client < NUM_CLIENTS; client++) begin
      wait_q[client]   = 0;
      wait_max[client] = 0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int client = 1; client < NUM_CLIENTS; client++) begin
        if (arb_grant_valid && (arb_grant_client == 2'(client))) begin
          wait_q[client] = 0;
        end else if (other_valid[client]) begin
          wait_q[client]++;
          if (wait_q[client] > wait_max[client]) wait_max[client] = wait_q[client];
        end
      end
    end else begin
      for (int client = 0; client < NUM_CLIENTS; client++) wait_q[client] = 0;
    end
  end

  // A run that names a minimum of other clients' beats checks the share; with fewer beats
  // the run did not make the cube writer compete and fails
  final begin
    real share;
    real worst;
    $display("Write arbiter: longest wait of a Doppler engine write %0d cycles and of a point output write %0d cycles while it could be granted",
             wait_max[CLIENT_DOPPLER], wait_max[CLIENT_OUTPUT]);
    if ($value$plusargs("write_wait_max=%d", wait_limit)) begin
      if ((wait_max[CLIENT_DOPPLER] > wait_limit) || (wait_max[CLIENT_OUTPUT] > wait_limit)) begin
        $error("Write arbiter: a write of another client waited longer than %0d cycles", wait_limit);
      end
    end
    share = (cube_q + other_q == 0) ? 1.0 : real'(cube_q) / real'(cube_q + other_q);
    worst = (worst_cube_q + worst_other_q == 0) ? 1.0
          : real'(worst_cube_q) / real'(worst_cube_q + worst_other_q);
    $display("Write arbiter: %0d cube writer beats and %0d other beats granted in %0d cycles with the cube writer waiting, share %0.4f (lowest running share %0.4f at %0d beats), at least %0.2f required",
             cube_q, other_q, waiting_q, share, worst, worst_cube_q + worst_other_q,
             real'(SHARE_NUM) / real'(SHARE_DEN));
    if ($value$plusargs("write_share_min=%d", minimum)) begin
      if (other_q < longint'(minimum)) begin
        $error("Write arbiter: %0d other beats granted while the cube writer waited, at least %0d required to measure its share",
               other_q, minimum);
      end
      if (cube_q * SHARE_DEN < (cube_q + other_q) * SHARE_NUM) begin
        $error("Write arbiter: cube writer share %0.4f of the write beats granted while it waited, below %0.2f",
               share, real'(SHARE_NUM) / real'(SHARE_DEN));
      end
    end
  end

endmodule

bind sfr_fabric_wr_arb sfr_fabric_share_checker #(
  .BEATS_W ($bits(cube_beats))
) u_sfr_fabric_share_checker (
  .clk              (clk),
  .rst_n            (rst_n),
  .cube_waiting     (cube_waiting),
  .grant_cube       (grant_cube),
  .cube_beats       (cube_beats),
  .grant_other      (grant_other),
  .arb_grant_client (arb_grant_client),
  .port_arb_len     (port_arb_len),
  .arb_grant_valid  (arb_grant_valid),
  .arb_grant_pass   (arb_grant_pass),
  .other_valid      (other_valid)
);
