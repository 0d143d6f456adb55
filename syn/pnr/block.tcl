# One child instance of a unit as the design, with listed instances cut out

# The flow has read a placeholder module of the block's name. Elaborate the
# whole unit in its place with the flow's own reader, so the child gets exactly
# the parameters that the unit passes it, then keep the child alone.
set block_name $::env(DESIGN_NAME)
set block_unit $::env(SFR_PNR_UNIT)
set block_path $::env(SFR_PNR_BLOCK)

# Replace the placeholder by the unit
yosys delete $block_name
set block_saved [list $::env(VERILOG_FILES) [env_var_or_empty VERILOG_TOP_PARAMS]]
set ::env(DESIGN_NAME) $block_unit
set ::env(VERILOG_FILES) $::env(SFR_PNR_RTL_FILES)
set ::env(VERILOG_TOP_PARAMS) $::env(SFR_PNR_UNIT_PARAMS)
read_design_sources
set ::env(DESIGN_NAME) $block_name
lassign $block_saved ::env(VERILOG_FILES) ::env(VERILOG_TOP_PARAMS)

# Return the module of an instance path, which ends its module name
proc sfr_instance_module {unit path} {
  if {$path eq ""} {
    return $unit
  }
  set suffix "\$$unit.$path"
  set found {}
  foreach line [split [tee -q -s result.string select -list-mod *] "\n"] {
    set line [string trim $line]
    if {[string range $line end-[expr {[string length $suffix] - 1}] end] eq $suffix} {
      lappend found $line
    }
  }
  if {[llength $found] != 1} {
    error "sfr_pnr: instance $path of $unit matches [llength $found] modules"
  }
  return [lindex $found 0]
}

# Keep the block alone
set block_module [sfr_instance_module $block_unit $block_path]
set block_cut_modules {}
foreach cut $::env(SFR_PNR_CUT) {
  set cut_path [expr {$block_path eq "" ? $cut : "$block_path.$cut"}]
  lappend block_cut_modules [sfr_instance_module $block_unit $cut_path]
}
puts "sfr_pnr: block $block_name is $block_module"
yosys rename $block_module $block_name
hierarchy -check -top $block_name

source [file join [file dirname [info script]] ram_macros.tcl]

# Cut the listed child instances out of the rest
if {[llength $block_cut_modules] > 0} {
  foreach module $block_cut_modules {
    setattr -mod -set keep_hierarchy 1 [string map {[ ? ] ?} $module]
  }
  flatten $block_name

  # Flattening names each kept instance by its path under the block. Give it a
  # plain name first, because expose names the new ports after the instance and
  # the SDC reads a bracket in a port name as a bus index.
  foreach cut $::env(SFR_PNR_CUT) module $block_cut_modules {
    set plain [string map {. _ [ {} ] {}} $cut]
    set pattern [string map {[ ? ] ?} $module]
    set cells [sfr_select_list -list "$block_name/t:$pattern"]
    if {[llength $cells] != 1 || [lindex $cells 0] ne "$block_name/$cut"} {
      error "sfr_pnr: cut instance $cut is found as {$cells}"
    }
    if {[llength [sfr_select_list -list "$block_name/${plain}__*"]] > 0
        || ($plain ne $cut && [llength [sfr_select_list -list "$block_name/$plain"]] > 0)} {
      error "sfr_pnr: the name $plain of cut instance $cut is taken"
    }
    if {$plain ne $cut} {
      yosys cd $block_name
      yosys rename $cut $plain
      yosys cd ..
    }
    expose -evert -sep __ "$block_name/$plain"

    # Leave the clocks to the top, so that no clock net drives a port
    foreach clock {clk pclk} {
      delete -port "$block_name/w:${plain}__$clock"
    }
    puts "sfr_pnr: cut $cut out of $block_name"
  }
  hierarchy -check -top $block_name
  foreach module $block_cut_modules {
    if {[llength [sfr_select_list -list-mod [string map {[ ? ] ?} $module]]] > 0} {
      error "sfr_pnr: module $module is still in the design"
    }
  }
}
