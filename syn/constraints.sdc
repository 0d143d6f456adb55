# Timing constraints for the units and the top

set core_period 2350
set apb_period  10000

# Clocks
create_clock -name clk -period $core_period [get_ports clk]
set has_pclk [llength [get_ports -quiet pclk]]

# Port delays are taken from a virtual copy of clk whose source latency
# stands for the clock tree of the flip-flops on the other side of the port.
# Before the tree is built the same figure is the ideal latency of clk, so
# both sides move together. After it, clk is propagated and the port paths
# see a real skew instead of the whole insertion delay, which would
# otherwise fail hold on every input.
set clock_tree_latency 250
set_clock_latency $clock_tree_latency [get_clocks clk]
create_clock -name clk_port -period $core_period
set_clock_latency -source $clock_tree_latency [get_clocks clk_port]

if {$has_pclk} {
  create_clock -name pclk -period $apb_period [get_ports pclk]
  set_clock_latency $clock_tree_latency [get_clocks pclk]
  create_clock -name pclk_port -period $apb_period
  set_clock_latency -source $clock_tree_latency [get_clocks pclk_port]

  # The domains meet only in the APB bridge, through its synchronizers and
  # the bundled payload and response that they qualify. Every crossing is
  # bounded to one period of the receiving clock, counted without clock
  # latency, because the bundle is sampled two to four receiving cycles
  # after it changes. Hold has no meaning between the two clocks.
  set_max_delay -ignore_clock_latency -from [get_clocks pclk] -to [get_clocks clk] $core_period
  set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks pclk] $apb_period
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]

  # The port clocks of one domain never launch or capture in the other
  set_false_path -from [get_clocks clk_port] -to [get_clocks {pclk pclk_port}]
  set_false_path -from [get_clocks pclk_port] -to [get_clocks {clk clk_port}]
}

# Port delays in ps, as {max min} per class of port.
#
# axi: sensor streams, the AXI4 master and the interrupt lines. The link
# receivers and the interconnect register these signals on their side, so
# an input arrives after their clock-to-output plus a route across the SoC
# (705 ps, 30 % of the period), and an output must reach their flip-flops
# 705 ps before the edge. Hold is checked against the fastest case, a source
# flip-flop's clock-to-output with no wire (50 ps) and a receiver with zero
# hold time (0 ps).
#
# apb: the APB bridge of the host registers its outputs and samples its
# inputs on pclk. The same 30 % share of the 10 ns period applies.
#
# unit: the ports between units, seen only when a unit is timed alone. Each
# unit may use 30 % of the period on its side of a boundary. The paths that
# cross a boundary are timed in full by the run of the top.
set port_delays {
  axi  {705 50 705 0}
  apb  {3000 100 3000 0}
  unit {705 50 705 0}
}
set apb_ports   {psel penable pwrite paddr pwdata pstrb pprot pready prdata pslverr}
set axi_prefix  {s_axis_ m_axi_ irq_}

proc port_class {name apb_ports axi_prefix} {
  set base [lindex [split $name {[}] 0]
  if {[lsearch -exact $apb_ports $base] >= 0} {
    return apb
  }
  foreach prefix $axi_prefix {
    if {[string match "${prefix}*" $base]} {
      return axi
    }
  }
  return unit
}

foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact {clk pclk} $name] >= 0} {
    continue
  }
  set class [port_class $name $apb_ports $axi_prefix]
  lassign [dict get $port_delays $class] in_max in_min
  set clock [expr {($class eq "apb" || $name eq "presetn") && $has_pclk ? "pclk_port" : "clk_port"}]
  set_input_delay -max $in_max -clock $clock $port
  set_input_delay -min $in_min -clock $clock $port
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  set class [port_class $name $apb_ports $axi_prefix]
  lassign [dict get $port_delays $class] - - out_max out_min
  set clock [expr {$class eq "apb" && $has_pclk ? "pclk_port" : "clk_port"}]
  set_output_delay -max $out_max -clock $clock $port
  set_output_delay -min $out_min -clock $clock $port
}

# Drive and load as seen by the mapper
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 3.898 [all_outputs]

# Resets take the unit class above, because inside the block every reset pin
# is driven from the last stage of a reset synchronizer on its own clock, so
# recovery and removal are timed like data. A reset port whose synchronizer
# is inside the block reaches only that synchronizer (make elab checks it),
# so its raw release is cut whole. Synthesis renames the last stage after the
# net it drives, so the synchronizer is found by its first stage. A block
# without the synchronizer gets the port from it and times the port in full.
foreach {port sync} {presetn *u_apb_reset_sync* rst_n *u_core_reset_sync*} {
  if {[llength [get_ports -quiet $port]] && [llength [get_cells -quiet -hierarchical $sync]]} {
    set_false_path -from [get_ports $port]
  }
}
