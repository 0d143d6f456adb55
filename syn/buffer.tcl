# Fanout buffering of a unit netlist before placement, as the layout flow does

set top     $::env(SFR_SYN_UNIT)
set out_dir $::env(SFR_SYN_OUT)
set lef_dir $::env(FLOW_HOME)/platforms/asap7/lef

suppress_msg 1212
read_lef $lef_dir/asap7_tech_1x_201209.lef
read_lef $lef_dir/asap7sc7p5t_28_R_1x_220121a.lef
read_lef $out_dir/rams.lef
foreach lib $::env(SFR_SYN_LIBS) {
  read_liberty $lib
}
read_verilog $out_dir/netlist.v
link_design $top
source $::env(SFR_SYN_SDC)

# Keep to the cells that synthesis and the flow may use
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Buffer the ports as the flow does before global placement. A net driven by
# a port is not repaired, so without this the reset port would drive every
# flip-flop of the unit through one pin.
buffer_ports

# Buffer high-fanout nets, including nets into RAM macros that the mapper
# cannot see, with the gain buffering the flow runs ahead of placement
repair_design -pre_placement
write_verilog $out_dir/netlist_buffered.v
