// Angle azimuth and elevation checker

module sfr_angle_azimuth_checker
  import sfr_pkg::*;
  import sfr_angle_pkg::*;
(
  input logic       clk,
  input logic       rst_n,
  input logic       load,
  input logic       side_in_ready,
  input logic       done,
  input logic       side_valid,
  input logic       job_in_ready,
  input logic       spectrum_wr_en,
  input logic       spectrum_wr_pbank,
  input logic [1:0] pbank_free_q,
  input logic       release_valid,
  input logic       release_pbank
);

  // Queues never overflow, and every finished item has its fields waiting
  a_side_room : assert property (@(posedge clk) disable iff (!rst_n)
    load |-> side_in_ready);

  a_job_room : assert property (@(posedge clk) disable iff (!rst_n)
    done |-> side_valid && job_in_ready);

  // Spectra go only to a bank held for them, and only a held bank is released
  a_spectrum_owned : assert property (@(posedge clk) disable iff (!rst_n)
    spectrum_wr_en |-> !pbank_free_q[spectrum_wr_pbank]);

  a_release_owned : assert property (@(posedge clk) disable iff (!rst_n)
    release_valid |-> !pbank_free_q[release_pbank]);

endmodule

bind sfr_angle_azimuth sfr_angle_azimuth_checker u_sfr_angle_azimuth_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .load              (load),
  .side_in_ready     (side_in_ready),
  .done              (done),
  .side_valid        (side_valid),
  .job_in_ready      (job_in_ready),
  .spectrum_wr_en    (fft_out_valid && !fft_out_tag.dummy),
  .spectrum_wr_pbank (fft_out_tag.pbank),
  .pbank_free_q      (pbank_free_q),
  .release_valid     (elevation_azimuth_release_valid),
  .release_pbank     (elevation_azimuth_release_pbank)
);
