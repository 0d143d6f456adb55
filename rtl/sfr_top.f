rtl/sfr_pkg.sv
rtl/common/sfr_ram_array.sv
rtl/common/sfr_ram_1r1w.sv
rtl/common/sfr_ram_ecc_tap.sv
rtl/common/sfr_ram_ecc_merge.sv
rtl/common/sfr_sync.sv
rtl/common/sfr_reset_sync.sv
rtl/common/sfr_fifo.sv
rtl/ctrl/sfr_apb_bridge.sv
rtl/ctrl/sfr_ctrl_check.sv
rtl/ctrl/sfr_ctrl_head.sv
rtl/ctrl/sfr_ctrl_ecc.sv
rtl/ctrl/sfr_ctrl.sv
rtl/sched/sfr_sched_dwrr.sv
rtl/sched/sfr_sched_bucket.sv
rtl/sched/sfr_sched_head.sv
rtl/sched/sfr_sched_range.sv
rtl/sched/sfr_sched_stats.sv
rtl/sched/sfr_sched.sv
rtl/ingest/sfr_ingest_pkg.sv
rtl/ingest/sfr_ingest_frame.sv
rtl/ingest/sfr_ingest_accum.sv
rtl/ingest/sfr_ingest_meta.sv
rtl/ingest/sfr_ingest_window.sv
rtl/ingest/sfr_ingest_head.sv
rtl/ingest/sfr_ingest_taper_rom.sv
rtl/ingest/sfr_ingest_pipe.sv
rtl/ingest/sfr_ingest.sv
rtl/fft/sfr_fft_pkg.sv
rtl/fft/sfr_fft_delay.sv
rtl/fft/sfr_fft_twiddle_table.sv
rtl/fft/sfr_fft_twiddle_rom.sv
rtl/fft/sfr_fft_twiddle.sv
rtl/fft/sfr_fft_sdf.sv
rtl/fft/sfr_fft_cross.sv
rtl/fft/sfr_fft.sv
rtl/range/sfr_range_pipe.sv
rtl/range/sfr_range.sv
rtl/cube/sfr_cube_pkg.sv
rtl/cube/sfr_cube_head.sv
rtl/cube/sfr_cube_segment.sv
rtl/cube/sfr_cube_reader.sv
rtl/cube/sfr_cube_wqueue.sv
rtl/cube/sfr_cube_writer.sv
rtl/doppler/sfr_doppler_pkg.sv
rtl/doppler/sfr_doppler_tilebuf.sv
rtl/doppler/sfr_doppler_reader.sv
rtl/doppler/sfr_doppler_feed.sv
rtl/doppler/sfr_doppler_colout.sv
rtl/doppler/sfr_doppler_xbuf.sv
rtl/doppler/sfr_doppler_eval.sv
rtl/doppler/sfr_doppler_search.sv
rtl/doppler/sfr_doppler_vcgen.sv
rtl/doppler/sfr_doppler_beatq.sv
rtl/doppler/sfr_doppler_writer.sv
rtl/doppler/sfr_doppler_fence.sv
rtl/doppler/sfr_doppler_hold.sv
rtl/doppler/sfr_doppler_ctx.sv
rtl/doppler/sfr_doppler_setup.sv
rtl/doppler/sfr_doppler.sv
rtl/detect/sfr_detect_pkg.sv
rtl/detect/sfr_detect_line.sv
rtl/detect/sfr_detect_rank_lane.sv
rtl/detect/sfr_detect_rank.sv
rtl/detect/sfr_detect_seq.sv
rtl/detect/sfr_detect_cfar_delay.sv
rtl/detect/sfr_detect_cfar_order.sv
rtl/detect/sfr_detect_cfar_decide.sv
rtl/detect/sfr_detect_cfar.sv
rtl/detect/sfr_detect_push.sv
rtl/detect/sfr_detect_queue.sv
rtl/detect/sfr_detect.sv
rtl/angle/sfr_angle_pkg.sv
rtl/angle/sfr_angle_power.sv
rtl/angle/sfr_angle_divider.sv
rtl/angle/sfr_angle_gather.sv
rtl/angle/sfr_angle_tables.sv
rtl/angle/sfr_angle_grid.sv
rtl/angle/sfr_angle_place.sv
rtl/angle/sfr_angle_azimuth.sv
rtl/angle/sfr_angle_elevation_peak.sv
rtl/angle/sfr_angle_elevation.sv
rtl/angle/sfr_angle_interp.sv
rtl/angle/sfr_angle.sv
rtl/output/sfr_output_stage.sv
rtl/output/sfr_output_pack.sv
rtl/output/sfr_output_wdata.sv
rtl/output/sfr_output_cpl.sv
rtl/output/sfr_output.sv
rtl/fabric/sfr_fabric_skid.sv
rtl/fabric/sfr_fabric_order.sv
rtl/fabric/sfr_fabric_cap.sv
rtl/fabric/sfr_fabric_room.sv
rtl/fabric/sfr_fabric_bucket.sv
rtl/fabric/sfr_fabric_credit.sv
rtl/fabric/sfr_fabric_local.sv
rtl/fabric/sfr_fabric_port.sv
rtl/fabric/sfr_fabric_wr_arb.sv
rtl/fabric/sfr_fabric_wdata.sv
rtl/fabric/sfr_fabric_resp_dir.sv
rtl/fabric/sfr_fabric_resp.sv
rtl/fabric/sfr_fabric.sv
rtl/sfr_top_glue.sv
rtl/sfr_top.sv
