# Timing constraints for unit and top-level synthesis runs

set core_period 2350
set apb_period  10000

set apb_inputs  {psel penable pwrite paddr pwdata pstrb pprot}
set apb_outputs {pready prdata pslverr}
set reset_ports {rst_n presetn}

# Clocks
create_clock -name clk -period $core_period [get_ports clk]
set has_pclk [llength [get_ports -quiet pclk]]
if {$has_pclk} {
  create_clock -name pclk -period $apb_period [get_ports pclk]

  # The domains meet only through the synchronizer wrappers
  set_clock_groups -asynchronous -group {clk} -group {pclk}
}

# Port delays at 30 percent of the period
foreach port [all_inputs] {
  set name [get_full_name $port]
  if {[lsearch -exact [concat clk pclk $reset_ports] $name] >= 0} {
    continue
  }
  set base [lindex [split $name {[}] 0]
  if {$has_pclk && [lsearch -exact $apb_inputs $base] >= 0} {
    set_input_delay [expr {0.3 * $apb_period}] -clock pclk $port
  } else {
    set_input_delay [expr {0.3 * $core_period}] -clock clk $port
  }
}
foreach port [all_outputs] {
  set name [get_full_name $port]
  set base [lindex [split $name {[}] 0]
  if {$has_pclk && [lsearch -exact $apb_outputs $base] >= 0} {
    set_output_delay [expr {0.3 * $apb_period}] -clock pclk $port
  } else {
    set_output_delay [expr {0.3 * $core_period}] -clock clk $port
  }
}

# Drive and load as seen by the mapper
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs]
set_load 3.898 [all_outputs]

# Resets are unbuffered before placement, so only data pins are timed here
set_false_path -from [get_ports -quiet $reset_ports]
