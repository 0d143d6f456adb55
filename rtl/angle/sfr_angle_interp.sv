// Angle engine interpolation and record

module sfr_angle_interp
  import sfr_pkg::*;
  import sfr_angle_pkg::*;
(
  input  logic                      clk,
  input  logic                      rst_n,

  input  logic                      elevation_interp_valid,
  input  sfr_angle_peak_t           elevation_interp_peak,

  output logic                      interp_top_valid,
  output sfr_rec_msg_t              interp_top_msg,
  output logic                      interp_top_sat_valid,
  output sfr_sat_evt_t              interp_top_sat
);

  localparam int LEAD_W = $clog2(POWER_W);
  localparam int SNR_LEAD = 0;
  localparam int SNR_CODE = 1;
  localparam int SNR_DONE = 2;
  localparam int LAST = DIV_LATENCY - 1;

  typedef struct packed {
    sfr_angle_item_t        item;
    logic [AZ_W-1:0]        az_peak;
    logic [EL_W-1:0]        el_peak;
    logic [SAT_W-1:0]       sat;
    logic [SNR_W-1:0]       snr;
  } meta_t;

  // Position of the leading one
  function automatic logic [LEAD_W-1:0] leading_one(input logic [POWER_W-1:0] value);
    logic [LEAD_W-1:0] position;
    position = '0;
    for (int bit_index = 0; bit_index < POWER_W; bit_index++) begin
      if (value[bit_index]) begin
        position = LEAD_W'(bit_index);
      end
    end
    return position;
  endfunction

  // L(x) = 8 e + f, with f the three bits below the leading one
  function automatic logic [SNR_W-1:0] log_code(input logic [POWER_W-1:0] value,
                                                input logic [LEAD_W-1:0] lead);
    logic [2:0] below;
    below = 3'({value, 3'b000} >> lead);
    if (value == '0) begin
      return '0;
    end
    return {lead, below};
  endfunction

  // Both dividers run in step
  logic                         az_valid;
  logic                         el_valid;
  logic signed [QUOTIENT_W:0]   az_offset;
  logic signed [QUOTIENT_W:0]   el_offset;

  sfr_angle_divider u_az_divider (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (elevation_interp_valid),
    .in_minus   (elevation_interp_peak.az_minus),
    .in_center  (elevation_interp_peak.az_center),
    .in_plus    (elevation_interp_peak.az_plus),
    .out_valid  (az_valid),
    .out_offset (az_offset)
  );

  sfr_angle_divider u_el_divider (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (elevation_interp_valid),
    .in_minus   (elevation_interp_peak.el_minus),
    .in_center  (elevation_interp_peak.el_center),
    .in_plus    (elevation_interp_peak.el_plus),
    .out_valid  (el_valid),
    .out_offset (el_offset)
  );

  // Item fields alongside the dividers, with the SNR code filled in on the way
  meta_t                        meta_in;
  meta_t                        meta_q [DIV_LATENCY];
  logic [DIV_LATENCY-1:0]       valid_q;
  logic [LEAD_W-1:0]            power_lead_q;
  logic [LEAD_W-1:0]            noise_lead_q;
  logic [SNR_W-1:0]             power_code_q;
  logic [SNR_W-1:0]             noise_code_q;

  always_comb begin
    meta_in         = '0;
    meta_in.item    = elevation_interp_peak.item;
    meta_in.az_peak = elevation_interp_peak.az_peak;
    meta_in.el_peak = elevation_interp_peak.el_peak;
    meta_in.sat     = elevation_interp_peak.sat;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[DIV_LATENCY-2:0], elevation_interp_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (elevation_interp_valid) begin
      meta_q[0] <= meta_in;
    end
    for (int stage = 1; stage < DIV_LATENCY; stage++) begin
      if (valid_q[stage-1]) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
    if (valid_q[SNR_LEAD]) begin
      power_lead_q <= leading_one(meta_q[SNR_LEAD].item.power);
      noise_lead_q <= leading_one(meta_q[SNR_LEAD].item.noise);
    end
    if (valid_q[SNR_CODE]) begin
      power_code_q <= log_code(meta_q[SNR_CODE].item.power, power_lead_q);
      noise_code_q <= log_code(meta_q[SNR_CODE].item.noise, noise_lead_q);
    end
    if (valid_q[SNR_DONE]) begin
      meta_q[SNR_DONE+1].snr <= (power_code_q > noise_code_q) ? power_code_q - noise_code_q : '0;
    end
  end

  // Positions and the record
  sfr_rec_msg_t                 msg;
  sfr_point_rec_t               point;
  logic [AZ_POS_W-1:0]          az_position;
  logic [EL_POS_W-1:0]          el_position;
  logic [AZ_POS_W-1:0]          az_mask;
  logic [EL_POS_W-1:0]          el_mask;
  meta_t                        meta_last;

  assign meta_last = meta_q[LAST];
  assign az_mask   = AZ_POS_W'((1 << (4'(meta_last.item.az_log2) + 4'd6)) - 1);
  assign el_mask   = EL_POS_W'((1 << (4'(meta_last.item.el_log2) + 4'd6)) - 1);

  always_comb begin
    az_position = ({meta_last.az_peak, 6'b000000} + AZ_POS_W'(az_offset)) & az_mask;
    el_position = ({meta_last.el_peak, 6'b000000} + EL_POS_W'(el_offset)) & el_mask;
    if (meta_last.item.el_log2 == 3'd0) begin
      el_position = '0;
    end

    point           = '0;
    point.rec_type  = REC_POINT;
    point.head      = meta_last.item.tag.head;
    point.shift     = meta_last.item.shift;
    point.frame     = meta_last.item.frame;
    point.range_bin = meta_last.item.range_bin;
    point.doppler   = meta_last.item.doppler;
    point.az        = az_position;
    point.el        = el_position;
    point.power     = meta_last.item.power;
    point.snr       = meta_last.snr;

    msg             = '0;
    msg.tag         = meta_last.item.tag;
    msg.frame_end   = meta_last.item.frame_end;
    msg.excess      = meta_last.item.excess;
    if (meta_last.item.frame_end) begin
      msg.record[1:0]  = REC_SUMMARY;
      msg.record[3:2]  = meta_last.item.tag.head;
      msg.record[23:8] = meta_last.item.frame;
    end else begin
      msg.record = point;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      interp_top_valid     <= 1'b0;
      interp_top_sat_valid <= 1'b0;
    end else begin
      interp_top_valid     <= valid_q[LAST];
      interp_top_sat_valid <= valid_q[LAST] && !meta_last.item.frame_end && !meta_last.item.stale
                              && (meta_last.sat != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[LAST]) begin
      interp_top_msg        <= msg;
      interp_top_sat.tag    <= meta_last.item.tag;
      interp_top_sat.stages <= meta_last.sat;
    end
  end

  logic unused_ok;
  assign unused_ok = ^{az_valid, el_valid};

endmodule
