`verilator_config
// The shared package's configuration helpers read only some fields of their argument
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfr_pkg.sv"
// The case-file readers scan every field into a full int and keep only its low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/angle/sfr_angle_tb.sv"
