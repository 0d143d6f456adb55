// Stream buckets and write credit regulators

module sfr_fabric_credit
  import sfr_pkg::*;
#(
  parameter int NUM_HEADS = NUM_HEADS_MAX
) (
  input  logic                       clk,
  input  logic                       rst_n,
  input  logic [NUM_HEADS-1:0]       ctrl_credit_head_run,
  input  logic [NUM_HEADS-1:0]       ctrl_credit_bucket_enable,
  input  logic [NUM_HEADS-1:0][15:0] ctrl_credit_bucket_rate,
  input  logic [NUM_HEADS-1:0][23:0] ctrl_credit_bucket_depth,
  input  logic [NUM_HEADS-1:0]       cube_fabric_stream_take,
  input  logic [NUM_HEADS-1:0][3:0]  cube_fabric_stream_len,
  output logic [NUM_HEADS-1:0]       fabric_cube_stream_open
);

  // Write credit regulators, one 64 KB chirp deep. The heads in RUN share 25 bytes per cycle
  // of the cube writer's 25.6, so four heads get 6.25 each, above the peak input of a head.
  localparam logic [15:0] CREDIT_RATE_SUM = 16'd400;
  localparam int CREDIT_DEPTH = 65536;
  localparam int RUN_W = $clog2(NUM_HEADS_MAX + 1);

  logic [RUN_W-1:0]           run_count;
  logic [15:0]                credit_cap;
  logic [NUM_HEADS-1:0]       bucket_open;
  logic [NUM_HEADS-1:0]       credit_open;
  logic [NUM_HEADS-1:0][15:0] credit_rate;
  logic [NUM_HEADS-1:0][15:0] credit_rate_q;
  logic [NUM_HEADS-1:0][23:0] credit_depth;

  sfr_fabric_bucket #(
    .NUM_HEADS(NUM_HEADS)
  ) u_stream_bucket (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .bucket_enable           (ctrl_credit_bucket_enable),
    .bucket_rate             (ctrl_credit_bucket_rate),
    .bucket_depth            (ctrl_credit_bucket_depth),
    .cube_fabric_stream_take (cube_fabric_stream_take),
    .cube_fabric_stream_len  (cube_fabric_stream_len),
    .fabric_cube_stream_open (bucket_open)
  );

  // Count the heads in RUN
  always_comb begin
    run_count = '0;
    for (int head = 0; head < NUM_HEADS; head++) begin
      run_count = run_count + RUN_W'(ctrl_credit_head_run[head]);
    end
  end

  // Split the sum among them, rounded down
  always_comb begin
    case (run_count)
      RUN_W'(2):  credit_cap = CREDIT_RATE_SUM / 2;
      RUN_W'(3):  credit_cap = CREDIT_RATE_SUM / 3;
      RUN_W'(4):  credit_cap = CREDIT_RATE_SUM / 4;
      default:    credit_cap = CREDIT_RATE_SUM;
    endcase
  end

  // Cap the regulator at the bucket's rate, or at the cap while the bucket is disabled
  always_comb begin
    for (int head = 0; head < NUM_HEADS; head++) begin
      credit_rate[head]  = credit_cap;
      credit_depth[head] = 24'(CREDIT_DEPTH);
      if (ctrl_credit_bucket_enable[head] && (ctrl_credit_bucket_rate[head] < credit_cap)) begin
        credit_rate[head] = ctrl_credit_bucket_rate[head];
      end
    end
  end

  // Register the capped rate, so the cap's compare stays off the level's add
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_rate_q <= {NUM_HEADS{CREDIT_RATE_SUM}};
    end else begin
      credit_rate_q <= credit_rate;
    end
  end

  sfr_fabric_bucket #(
    .NUM_HEADS   (NUM_HEADS),
    .RESET_BYTES (CREDIT_DEPTH)
  ) u_credit_bucket (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .bucket_enable           ('1),
    .bucket_rate             (credit_rate_q),
    .bucket_depth            (credit_depth),
    .cube_fabric_stream_take (cube_fabric_stream_take),
    .cube_fabric_stream_len  (cube_fabric_stream_len),
    .fabric_cube_stream_open (credit_open)
  );

  // A burst enters the cube writer's shared queue only within both, and debits both
  assign fabric_cube_stream_open = bucket_open & credit_open;

endmodule
