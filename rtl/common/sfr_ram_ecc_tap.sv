// RAM error injection and report

module sfr_ram_ecc_tap
  import sfr_pkg::*;
#(
  parameter int  DEPTH        = 256,
  parameter int  READ_LATENCY = 2,
  parameter int  RAM_INDEX    = 0,
  parameter int  OWNER_HEAD   = -1,
  parameter int  HEAD_STRIDE  = 0,
  localparam int ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic              clk,
  input  logic              rst_n,

  input  sfr_ecc_ctl_t      ctrl_ecc_control,

  input  logic              wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic              rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  input  logic              rd_written,

  output sfr_ecc_flip_t     tap_ram_inject,
  input  logic              ram_tap_corrected,
  input  logic              ram_tap_uncorrected,
  output sfr_ecc_evt_t      tap_ctrl_event
);

  localparam bit SHARED = (OWNER_HEAD < 0) && (HEAD_STRIDE == 0);

  logic                    select;
  logic                    disarm;
  logic                    fire_write;
  logic                    fire_read;
  logic                    arm_one_q;
  logic                    arm_two_q;
  logic                    arm_read_q;
  logic                    arm_pair_q;
  logic [HEAD_W-1:0]       arm_head_q;
  logic [ADDR_W-1:0]       rd_addr_q [READ_LATENCY];
  logic [READ_LATENCY-1:0] rd_report_q;
  logic [HEAD_W-1:0]       wr_head;
  logic [HEAD_W-1:0]       rd_now_head;
  logic [HEAD_W-1:0]       rd_head;
  logic                    corrected;
  logic                    uncorrected;

  // Owner of the written, the read and the reported word
  if (HEAD_STRIDE > 0) begin : g_by_address
    always_comb begin
      wr_head     = '0;
      rd_now_head = '0;
      rd_head     = '0;
      for (int h = 1; h < NUM_HEADS_MAX; h++) begin
        if (32'(wr_addr) >= 32'(h * HEAD_STRIDE)) begin
          wr_head = HEAD_W'(h);
        end
        if (32'(rd_addr) >= 32'(h * HEAD_STRIDE)) begin
          rd_now_head = HEAD_W'(h);
        end
        if (32'(rd_addr_q[READ_LATENCY-1]) >= 32'(h * HEAD_STRIDE)) begin
          rd_head = HEAD_W'(h);
        end
      end
    end
  end else begin : g_fixed
    logic unused_addr;

    assign wr_head     = (OWNER_HEAD > 0) ? HEAD_W'(OWNER_HEAD) : '0;
    assign rd_now_head = wr_head;
    assign rd_head     = wr_head;
    assign unused_addr = ^wr_addr;
  end

  // Arm on a request for this group and, for a head RAM, this head
  always_comb begin
    select = (ctrl_ecc_control.flip_one || ctrl_ecc_control.flip_two)
          && (ctrl_ecc_control.ram == ECC_RAM_W'(RAM_INDEX));
    if (OWNER_HEAD >= 0) begin
      select = select && (ctrl_ecc_control.head == HEAD_W'(OWNER_HEAD));
    end
  end

  // Fire on the next write, or on the next reported read, of the armed head's word
  assign fire_write = wr_en && (arm_one_q || arm_two_q) && !arm_read_q
                   && ((HEAD_STRIDE == 0) || (wr_head == arm_head_q));
  assign fire_read  = rd_en && rd_written && (arm_one_q || arm_two_q) && arm_read_q
                   && ((HEAD_STRIDE == 0) || (rd_now_head == arm_head_q));

  // A request for this copy replaces its arm, and one with no flip bit disarms every copy
  assign disarm = ctrl_ecc_control.request
               && !ctrl_ecc_control.flip_one && !ctrl_ecc_control.flip_two;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_one_q  <= 1'b0;
      arm_two_q  <= 1'b0;
      arm_read_q <= 1'b0;
      arm_pair_q <= 1'b0;
      arm_head_q <= '0;
    end else if (ctrl_ecc_control.request && select) begin
      arm_one_q  <= !ctrl_ecc_control.flip_two;
      arm_two_q  <= ctrl_ecc_control.flip_two;
      arm_read_q <= ctrl_ecc_control.read_side;
      arm_pair_q <= ctrl_ecc_control.data_pair;
      arm_head_q <= ctrl_ecc_control.head;
    end else if (disarm || fire_write || fire_read) begin
      arm_one_q <= 1'b0;
      arm_two_q <= 1'b0;
    end
  end

  always_comb begin
    tap_ram_inject           = '0;
    tap_ram_inject.write_one = fire_write && arm_one_q;
    tap_ram_inject.write_two = fire_write && arm_two_q;
    tap_ram_inject.read_one  = fire_read && arm_one_q;
    tap_ram_inject.read_two  = fire_read && arm_two_q;
    tap_ram_inject.data_pair = arm_pair_q;
  end

  // Follow each read's address to the wrapper's flags
  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_addr_q[0] <= rd_addr;
    end
  end

  for (genvar stage = 1; stage < READ_LATENCY; stage++) begin : g_addr
    always_ff @(posedge clk) begin
      rd_addr_q[stage] <= rd_addr_q[stage-1];
    end
  end

  // Keep only reads of words written since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_report_q <= '0;
    end else begin
      rd_report_q <= {rd_report_q[READ_LATENCY-2:0], rd_en && rd_written};
    end
  end

  assign corrected   = ram_tap_corrected && rd_report_q[READ_LATENCY-1];
  assign uncorrected = ram_tap_uncorrected && rd_report_q[READ_LATENCY-1];

  // Report
  always_comb begin
    tap_ctrl_event                   = '0;
    tap_ctrl_event.corrected         = ECC_COPY_W'(corrected);
    tap_ctrl_event.uncorrected       = ECC_COPY_W'(uncorrected);
    tap_ctrl_event.fatal_shared      = SHARED && uncorrected;
    tap_ctrl_event.first_uncorrected = uncorrected;
    tap_ctrl_event.shared            = SHARED;
    tap_ctrl_event.head              = SHARED ? '0 : rd_head;
    tap_ctrl_event.ram               = ECC_RAM_W'(RAM_INDEX);
    tap_ctrl_event.addr              = ECC_ADDR_W'(rd_addr_q[READ_LATENCY-1]);
    if (!SHARED) begin
      tap_ctrl_event.fatal_head[rd_head] = uncorrected;
    end
  end

endmodule
