// Angle engine elevation transform and peak

module sfr_angle_elevation
  import sfr_pkg::*;
  import sfr_angle_pkg::*;
(
  input  logic                              clk,
  input  logic                              rst_n,

  input  logic                              azimuth_elevation_valid,
  output logic                              elevation_azimuth_ready,
  input  sfr_angle_az_t                     azimuth_elevation_job,
  output logic                              elevation_azimuth_spectrum_rd_en,
  output logic [SPECTRUM_ADDR_W-1:0]        elevation_azimuth_spectrum_rd_addr,
  input  sfr_cplx_fft_t [LANES-1:0]         azimuth_elevation_spectrum,
  output logic                              elevation_azimuth_final_rd_en,
  output logic [FINAL_ADDR_W-1:0]           elevation_azimuth_final_rd_addr,
  input  logic [LANES-1:0][AZ_POWER_W-1:0]  azimuth_elevation_final,
  output logic                              elevation_azimuth_release_valid,
  output logic                              elevation_azimuth_release_pbank,

  output logic                              elevation_interp_valid,
  output sfr_angle_peak_t                   elevation_interp_peak,
  input  sfr_ecc_ctl_t                        ctrl_elevation_ecc,
  output sfr_ecc_evt_t [EL_LOG2_MAX-3:0]      elevation_ctrl_fft_ecc
);

  localparam int DUMMY_LOG2 = 2;
  localparam int QUEUE_DEPTH = OUT_DEPTH;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int SUM_W = FFT_DATA_W + 1;

  typedef enum logic [2:0] {
    EL_IDLE,
    EL_MINUS,
    EL_PLUS,
    EL_ROWS,
    EL_WAIT,
    EL_FEED,
    EL_HOLD
  } el_state_e;

  typedef struct packed {
    logic                   bypass;
    logic [2:0]             el_log2;
  } fft_tag_t;

  localparam int TAG_W = $bits(fft_tag_t);

  typedef enum logic [1:0] {
    READ_MINUS,
    READ_PLUS,
    READ_ROW
  } read_kind_e;

  typedef struct packed {
    read_kind_e             kind;
    logic [1:0]             lane;
    logic [ROW_W-1:0]       row;
  } read_t;

  typedef struct packed {
    sfr_cplx_fft_t          value1;
    sfr_cplx_fft_t          value0;
    logic                   sat;
  } bypass_t;

  typedef struct packed {
    sfr_angle_item_t        item;
    logic [AZ_W-1:0]        az_peak;
    logic [AZ_POWER_W-1:0]  az_minus;
    logic [AZ_POWER_W-1:0]  az_center;
    logic [AZ_POWER_W-1:0]  az_plus;
    logic [SAT_W-1:0]       sat;
  } side_t;

  // Size-two transform of the specification, the radix-2 stage with a unit twiddle
  function automatic logic [FFT_DATA_W:0] butterfly(input logic signed [FFT_DATA_W-1:0] a,
                                                    input logic signed [FFT_DATA_W-1:0] c,
                                                    input logic subtract, input logic shift);
    logic signed [SUM_W:0] sum;
    sum = subtract ? (SUM_W + 1)'(a) - (SUM_W + 1)'(c) : (SUM_W + 1)'(a) + (SUM_W + 1)'(c);
    if (shift) begin
      sum = (sum + (SUM_W + 1)'(1)) >>> 1;
    end
    if (sum > (SUM_W + 1)'((1 << (FFT_DATA_W - 1)) - 1)) begin
      return {1'b1, FFT_DATA_W'((1 << (FFT_DATA_W - 1)) - 1)};
    end
    if (sum < -(SUM_W + 1)'(1 << (FFT_DATA_W - 1))) begin
      return {1'b1, FFT_DATA_W'(1 << (FFT_DATA_W - 1))};
    end
    return {1'b0, sum[FFT_DATA_W-1:0]};
  endfunction

  // Job walk
  el_state_e                    state_q;
  sfr_angle_az_t                job_q;
  logic [EL_FFT_MAX-1:0]        rows_left_q;
  logic [1:0]                   wait_q;
  logic [EL_BEAT_W-1:0]         beat_q;
  logic [EL_BEAT_W-1:0]         beat_last_q;
  logic                         bypass_q;
  sfr_cplx_fft_t [EL_FFT_MAX-1:0] column_q;
  logic [AZ_POWER_W-1:0]        az_minus_q;
  logic [AZ_POWER_W-1:0]        az_plus_q;

  logic [AZ_W-1:0]              size_mask;
  logic [AZ_W-1:0]              position_center;
  logic [AZ_W-1:0]              position_minus;
  logic [AZ_W-1:0]              position_plus;
  logic [ROW_W-1:0]             next_row;
  logic                         feed;
  logic                         feed_last;
  logic                         take;

  assign take      = (state_q == EL_IDLE) && azimuth_elevation_valid;
  assign elevation_azimuth_ready = take;
  assign feed      = (state_q == EL_FEED);
  assign feed_last = feed && (beat_q == beat_last_q);
  assign next_row  = sfr_angle_first_row(rows_left_q);

  assign size_mask       = AZ_W'((1 << job_q.item.az_log2) - 1);
  assign position_center = sfr_angle_bitrev(job_q.peak, job_q.item.az_log2);
  assign position_minus  = sfr_angle_bitrev((job_q.peak - 1'b1) & size_mask, job_q.item.az_log2);
  assign position_plus   = sfr_angle_bitrev((job_q.peak + 1'b1) & size_mask, job_q.item.az_log2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= EL_IDLE;
      wait_q  <= '0;
    end else begin
      case (state_q)
        EL_IDLE: begin
          if (take) begin
            state_q <= azimuth_elevation_job.has_rows ? EL_MINUS : EL_FEED;
          end
        end
        EL_MINUS: begin
          state_q <= EL_PLUS;
        end
        EL_PLUS: begin
          state_q <= EL_ROWS;
        end
        EL_ROWS: begin
          if ((rows_left_q & ~(EL_FFT_MAX'(1) << next_row)) == '0) begin
            state_q <= EL_WAIT;
            wait_q  <= '0;
          end
        end
        EL_WAIT: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q == 2'd1) begin
            state_q <= EL_FEED;
          end
        end
        EL_FEED: begin
          if (feed_last) begin
            state_q <= EL_HOLD;
          end
        end
        EL_HOLD: begin
          state_q <= EL_IDLE;
        end
        default: begin
          state_q <= EL_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      job_q       <= azimuth_elevation_job;
      rows_left_q <= azimuth_elevation_job.rows;
      beat_q      <= '0;
      bypass_q    <= !azimuth_elevation_job.has_rows || (azimuth_elevation_job.item.el_log2 < 3'd2);
      beat_last_q <= (!azimuth_elevation_job.has_rows || (azimuth_elevation_job.item.el_log2 < 3'd2))
                     ? '0 : EL_BEAT_W'((1 << (azimuth_elevation_job.item.el_log2 - 3'd2)) - 1);
    end else begin
      if (state_q == EL_ROWS) begin
        rows_left_q <= rows_left_q & ~(EL_FFT_MAX'(1) << next_row);
      end
      if (feed) begin
        beat_q <= beat_q + 1'b1;
      end
    end
  end

  // Neighbour and row reads
  read_t                        read_in;
  read_t                        read_s1;
  read_t                        read_s2;
  logic                         read_valid_s1;
  logic                         read_valid_s2;

  assign elevation_azimuth_final_rd_en      = (state_q == EL_MINUS) || (state_q == EL_PLUS);
  assign elevation_azimuth_final_rd_addr    = {job_q.pbank, (state_q == EL_MINUS) ? position_minus[AZ_W-1:2]
                                                                                  : position_plus[AZ_W-1:2]};
  assign elevation_azimuth_spectrum_rd_en   = (state_q == EL_ROWS);
  assign elevation_azimuth_spectrum_rd_addr = {job_q.pbank, next_row, position_center[AZ_W-1:2]};

  always_comb begin
    read_in      = '0;
    read_in.row  = next_row;
    case (state_q)
      EL_MINUS: begin
        read_in.kind = READ_MINUS;
        read_in.lane = position_minus[1:0];
      end
      EL_PLUS: begin
        read_in.kind = READ_PLUS;
        read_in.lane = position_plus[1:0];
      end
      default: begin
        read_in.kind = READ_ROW;
        read_in.lane = position_center[1:0];
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_s1 <= 1'b0;
      read_valid_s2 <= 1'b0;
    end else begin
      read_valid_s1 <= elevation_azimuth_final_rd_en || elevation_azimuth_spectrum_rd_en;
      read_valid_s2 <= read_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    read_s1 <= read_in;
    read_s2 <= read_s1;
  end

  always_ff @(posedge clk) begin
    if (take) begin
      column_q   <= '0;
      az_minus_q <= '0;
      az_plus_q  <= '0;
    end else if (read_valid_s2) begin
      case (read_s2.kind)
        READ_MINUS: begin
          az_minus_q <= azimuth_elevation_final[read_s2.lane];
        end
        READ_PLUS: begin
          az_plus_q <= azimuth_elevation_final[read_s2.lane];
        end
        default: begin
          column_q[read_s2.row] <= azimuth_elevation_spectrum[read_s2.lane];
        end
      endcase
    end
  end

  // The spectra bank is free once the last row has been read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elevation_azimuth_release_valid <= 1'b0;
    end else begin
      elevation_azimuth_release_valid <= (state_q == EL_ROWS)
                                         && ((rows_left_q & ~(EL_FFT_MAX'(1) << next_row)) == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == EL_ROWS) begin
      elevation_azimuth_release_pbank <= job_q.pbank;
    end
  end

  // Sizes one and two bypass the core and ride a one-beat dummy job
  bypass_t bypass_in;

  always_comb begin
    logic [FFT_DATA_W:0] sum_re;
    logic [FFT_DATA_W:0] sum_im;
    logic [FFT_DATA_W:0] difference_re;
    logic [FFT_DATA_W:0] difference_im;
    sum_re        = butterfly(column_q[0].re, column_q[1].re, 1'b0, job_q.item.el_scale[0]);
    sum_im        = butterfly(column_q[0].im, column_q[1].im, 1'b0, job_q.item.el_scale[0]);
    difference_re = butterfly(column_q[0].re, column_q[1].re, 1'b1, job_q.item.el_scale[0]);
    difference_im = butterfly(column_q[0].im, column_q[1].im, 1'b1, job_q.item.el_scale[0]);
    bypass_in     = '0;
    if (job_q.has_rows && (job_q.item.el_log2 == 3'd0)) begin
      bypass_in.value0 = column_q[0];
    end else if (job_q.has_rows && (job_q.item.el_log2 == 3'd1)) begin
      bypass_in.value0.re = sum_re[FFT_DATA_W-1:0];
      bypass_in.value0.im = sum_im[FFT_DATA_W-1:0];
      bypass_in.value1.re = difference_re[FFT_DATA_W-1:0];
      bypass_in.value1.im = difference_im[FFT_DATA_W-1:0];
      bypass_in.sat       = sum_re[FFT_DATA_W] || sum_im[FFT_DATA_W]
                            || difference_re[FFT_DATA_W] || difference_im[FFT_DATA_W];
    end
  end

  logic                         bypass_valid;
  logic                         bypass_in_ready;
  logic                         bypass_pop;
  bypass_t                      bypass_head;
  logic [QUEUE_COUNT_W-1:0]     bypass_count;

  sfr_fifo #(
    .T     (bypass_t),
    .DEPTH (QUEUE_DEPTH)
  ) u_bypass_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (feed && bypass_q),
    .in_ready  (bypass_in_ready),
    .in_data   (bypass_in),
    .out_valid (bypass_valid),
    .out_ready (bypass_pop),
    .out_data  (bypass_head),
    .count     (bypass_count)
  );

  // Item fields wait here while the column is transformed
  side_t                        side_in;
  side_t                        side_head;
  logic                         side_in_ready;
  logic                         side_valid;
  logic                         side_pop;
  logic [QUEUE_COUNT_W-1:0]     side_count;

  assign side_in.item      = job_q.item;
  assign side_in.az_peak   = job_q.peak;
  assign side_in.az_minus  = az_minus_q;
  assign side_in.az_center = job_q.power;
  assign side_in.az_plus   = az_plus_q;
  assign side_in.sat       = job_q.sat;

  sfr_fifo #(
    .T     (side_t),
    .DEPTH (QUEUE_DEPTH)
  ) u_side_queue (
    .clk       (clk),
    .rst_n     (rst_n),
    .flush     (1'b0),
    .in_valid  (feed && (beat_q == '0)),
    .in_ready  (side_in_ready),
    .in_data   (side_in),
    .out_valid (side_valid),
    .out_ready (side_pop),
    .out_data  (side_head),
    .count     (side_count)
  );

  // Elevation FFT
  fft_tag_t                     fft_in_tag;
  sfr_cplx_fft_t [LANES-1:0]    fft_in_data;
  logic                         fft_out_valid;
  logic                         fft_out_first;
  logic                         fft_out_last;
  fft_tag_t                     fft_out_tag;
  sfr_cplx_fft_t [LANES-1:0]    fft_out_data;
  logic [EL_LOG2_MAX-1:0]       fft_out_sat;

  assign fft_in_tag.bypass  = bypass_q;
  assign fft_in_tag.el_log2 = job_q.item.el_log2;
  assign fft_in_data        = bypass_q ? '0 : column_q[LANES*beat_q +: LANES];

  sfr_fft #(
    .MAX_LOG2 (EL_LOG2_MAX),
    .TAG_W    (TAG_W)
  ) u_fft (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (feed),
    .in_first     (beat_q == '0),
    .in_last      (beat_q == beat_last_q),
    .in_log2      (bypass_q ? 4'(DUMMY_LOG2) : 4'(job_q.item.el_log2)),
    .in_scale     (bypass_q ? '0 : job_q.item.el_scale),
    .in_tag       (fft_in_tag),
    .in_data      (fft_in_data),
    .out_valid    (fft_out_valid),
    .out_first    (fft_out_first),
    .out_last     (fft_out_last),
    .out_tag      (fft_out_tag),
    .out_data     (fft_out_data),
    .out_sat      (fft_out_sat),
    .ctrl_fft_ecc (ctrl_elevation_ecc),
    .fft_ctrl_ecc (elevation_ctrl_fft_ecc)
  );

  // Output beats, with the bypass values put in place of the dummy's
  sfr_cplx_fft_t [LANES-1:0]    out_data;
  logic [EL_LOG2_MAX-1:0]       out_stage_sat;

  assign bypass_pop = fft_out_valid && fft_out_tag.bypass;

  always_comb begin
    out_data      = fft_out_data;
    out_stage_sat = fft_out_sat;
    if (fft_out_tag.bypass) begin
      out_data      = '0;
      out_data[0]   = bypass_head.value0;
      out_data[1]   = bypass_head.value1;
      out_stage_sat = EL_LOG2_MAX'(bypass_head.sat);
    end
  end

  // Power, peak and the join with the item fields
  sfr_angle_elevation_peak u_peak (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .fft_peak_valid         (fft_out_valid),
    .fft_peak_last          (fft_out_last),
    .fft_peak_bypass        (fft_out_tag.bypass),
    .fft_peak_el_log2       (fft_out_tag.el_log2),
    .fft_peak_data          (out_data),
    .fft_peak_sat           (out_stage_sat),
    .side_peak_item         (side_head.item),
    .side_peak_az_peak      (side_head.az_peak),
    .side_peak_az_minus     (side_head.az_minus),
    .side_peak_az_center    (side_head.az_center),
    .side_peak_az_plus      (side_head.az_plus),
    .side_peak_sat          (side_head.sat),
    .peak_side_pop          (side_pop),
    .elevation_interp_valid (elevation_interp_valid),
    .elevation_interp_peak  (elevation_interp_peak)
  );

  logic unused_ok;
  assign unused_ok = ^{bypass_valid, bypass_in_ready, bypass_count, side_in_ready, side_valid, side_count,
                       fft_out_first, job_q.rows};

endmodule
