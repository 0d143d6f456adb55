# Worst slack of every corner after a flow stage

source $::env(SCRIPTS_DIR)/load.tcl
load_design $::env(SFR_PNR_ODB) $::env(SFR_PNR_SDC)

# Take the parasitics from extraction after the final stage, else from placement
if { $::env(SFR_PNR_ODB) == "6_final.odb" } {
  if { ![file exists $::env(RESULTS_DIR)/6_final.spef] } {
    error "sfr_pnr: no extracted parasitics in $::env(RESULTS_DIR)/6_final.spef"
  }
  read_spef $::env(RESULTS_DIR)/6_final.spef
} else {
  estimate_parasitics -placement
}

puts "sfr_pnr begin"
foreach corner $::env(CORNERS) {
  puts "sfr_pnr corner $corner"
  report_checks -path_delay max -scenes $corner -format slack_only
  report_checks -path_delay min -scenes $corner -format slack_only
}

# Count the signal nets with two or more pins and no routed wire
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts "sfr_pnr unrouted $unrouted"
puts "sfr_pnr end"
