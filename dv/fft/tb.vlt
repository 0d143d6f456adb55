`verilator_config
// The shared package's configuration helpers read only some fields of their argument
lint_off -rule UNUSEDSIGNAL -file "*rtl/sfr_pkg.sv"
