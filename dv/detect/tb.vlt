`verilator_config
// The shared package's configuration helpers read only some fields of their argument
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfr_pkg.sv"
// The stimulus reader scans every field into a full int and keeps only its low bits
lint_off -rule UNUSEDSIGNAL -file "*dv/detect/sfr_detect_tb.sv"
