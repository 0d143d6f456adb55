-f rtl/sfr_top.f
-f dv/checkers/checkers.f
dv/checkers/sfr_top_checker.sv
dv/checkers/sfr_top_window_checker.sv
dv/checkers/sfr_top_range_checker.sv
dv/checkers/sfr_sched_turn_trace_checker.sv
dv/tb/sfr_tb_apb_host.sv
dv/tb/sfr_tb_axi_mem.sv
dv/tb/sfr_tb_sensor.sv
dv/tb/sfr_tb_top.sv
