// Bound checkers of every unit
dv/checkers/sfr_angle_azimuth_checker.sv
dv/checkers/sfr_angle_checker.sv
dv/checkers/sfr_angle_elevation_checker.sv
dv/checkers/sfr_angle_gather_checker.sv
dv/checkers/sfr_angle_place_checker.sv
dv/checkers/sfr_cube_head_checker.sv
dv/checkers/sfr_cube_wqueue_checker.sv
dv/checkers/sfr_cube_writer_checker.sv
dv/checkers/sfr_detect_checker.sv
dv/checkers/sfr_detect_cfar_checker.sv
dv/checkers/sfr_detect_line_checker.sv
dv/checkers/sfr_detect_push_checker.sv
dv/checkers/sfr_detect_rank_checker.sv
dv/checkers/sfr_detect_seq_checker.sv
dv/checkers/sfr_doppler_beatq_checker.sv
dv/checkers/sfr_doppler_checker.sv
dv/checkers/sfr_doppler_writer_checker.sv
dv/checkers/sfr_doppler_fence_checker.sv
dv/checkers/sfr_doppler_reader_checker.sv
dv/checkers/sfr_fabric_checker.sv
dv/checkers/sfr_fabric_wr_arb_checker.sv
dv/checkers/sfr_fabric_port_checker.sv
dv/checkers/sfr_fft_checker.sv
dv/checkers/sfr_ingest_checker.sv
dv/checkers/sfr_ingest_head_checker.sv
dv/checkers/sfr_ingest_meta_checker.sv
dv/checkers/sfr_ingest_accum_checker.sv
dv/checkers/sfr_ingest_pipe_checker.sv
dv/checkers/sfr_ingest_window_checker.sv
dv/checkers/sfr_output_checker.sv
dv/checkers/sfr_range_pipe_checker.sv
dv/checkers/sfr_sched_checker.sv
dv/checkers/sfr_sched_dwrr_checker.sv
dv/checkers/sfr_sched_stats_checker.sv
dv/checkers/sfr_doppler_rate_checker.sv
dv/checkers/sfr_ram_checker.sv
dv/checkers/sfr_fabric_share_checker.sv
dv/checkers/sfr_sched_trace_checker.sv
dv/checkers/sfr_ram_ecc_tap_checker.sv
dv/checkers/sfr_ctrl_head_checker.sv
dv/checkers/sfr_apb_bridge_checker.sv
