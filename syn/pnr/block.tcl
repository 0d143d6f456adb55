# One child instance of a unit as the design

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

# Find the child by its instance path, which ends its module name
set block_suffix "\$$block_unit.$block_path"
set block_module {}
foreach line [split [tee -q -s result.string select -list-mod *] "\n"] {
  set line [string trim $line]
  if {[string range $line end-[expr {[string length $block_suffix] - 1}] end] eq $block_suffix} {
    lappend block_module $line
  }
}
if {[llength $block_module] != 1} {
  error "sfr_pnr: instance $block_path of $block_unit matches [llength $block_module] modules"
}
puts "sfr_pnr: block $block_name is [lindex $block_module 0]"
yosys rename [lindex $block_module 0] $block_name
hierarchy -check -top $block_name

source [file join [file dirname [info script]] ram_macros.tcl]
