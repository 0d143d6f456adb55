[tasks]
bridge
free_clocks
slow_register

[options]
multiclock on
mode prove

[engines]
abc pdr

[script]
read_slang --top sfr_apb_bridge sfr_pkg.sv sfr_sync.sv sfr_reset_sync.sv sfr_apb_bridge.sv
read_verilog -formal -sv sfr_apb_bridge_formal.sv
bridge: chparam -set CLOCK_RATIO 1 -set RESPONSE_MAX 3 -set ACCESS_BOUND 27 sfr_apb_bridge_formal
free_clocks: chparam -set CLOCK_RATIO 0 -set RESPONSE_MAX 3 -set ACCESS_BOUND 0 sfr_apb_bridge_formal
slow_register: chparam -set CLOCK_RATIO 1 -set RESPONSE_MAX 0 -set ACCESS_BOUND 0 sfr_apb_bridge_formal
prep -top sfr_apb_bridge_formal

[files]
../../rtl/sfr_pkg.sv
../../rtl/common/sfr_sync.sv
../../rtl/common/sfr_reset_sync.sv
../../rtl/ctrl/sfr_apb_bridge.sv
sfr_apb_bridge_formal.sv
