`verilator_config
// Package constants are shared by every unit and build; not every build uses each one
lint_off -rule UNUSEDPARAM -file "*rtl/sfr_pkg.sv"
