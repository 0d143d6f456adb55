# Static timing of a unit, or of the top linked from the unit netlists

set top     $::env(SFR_SYN_UNIT)
set out_dir $::env(SFR_SYN_OUT)

suppress_msg 1212
foreach lib $::env(SFR_SYN_LIBS) {
  read_liberty $lib
}
foreach netlist $::env(SFR_SYN_NETLISTS) {
  read_verilog $netlist
}
link_design $top

source $::env(SFR_SYN_SDC)

# Time reset release like data, including recovery and removal at every flip-flop
set sta_recovery_removal_checks_enabled 1

# Write the summary first so a later failure still leaves the figures
set worst [sta::worst_slack -max]
set total [sta::total_negative_slack -max]
set worst_hold [sta::worst_slack -min]
set report [open $out_dir/timing.txt w]
puts $report "worst_slack_ps [format %.1f $worst]"
puts $report "worst_hold_slack_ps [format %.1f $worst_hold]"
puts $report "total_negative_slack_ps [format %.1f $total]"
puts $report "instances [llength [get_cells -hierarchical *]]"
close $report

# Report each path group's worst slack, so that reset release (the asynchronous group) is
# read apart from the data paths
report_checks -path_delay max -format slack_only > $out_dir/group_slack.txt
report_checks -path_delay min -format slack_only >> $out_dir/group_slack.txt

# List the worst endpoints, one line each, and every failing endpoint
set summary [open $out_dir/worst_paths.txt w]
foreach path_end [find_timing_paths -path_delay max -group_path_count 40 -sort_by_slack] {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts $summary "[format %8.1f [get_property $path_end slack]]  $start -> $end"
}
close $summary
set summary [open $out_dir/failing_paths.txt w]
foreach path_end [find_timing_paths -path_delay max -group_path_count 100000 -slack_max 0 \
                    -sort_by_slack] {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts $summary "[format %8.1f [get_property $path_end slack]]  $start -> $end"
}
close $summary

# List paths that run from one RAM macro's read data into a RAM macro's
# inputs within one cycle
set macros [get_cells -quiet -hierarchical -filter "ref_name =~ sfr_ram_*"]
set ram_report [open $out_dir/ram_paths.txt w]
puts $ram_report "macros [llength $macros]"
if {[llength $macros] > 0} {
  set macro_outputs [get_pins -of_objects $macros -filter "direction == output"]
  set macro_inputs [get_pins -of_objects $macros -filter "direction == input"]
  set ram_paths [find_timing_paths -path_delay max -from $macro_outputs -to $macro_inputs \
    -group_path_count 1000 -endpoint_path_count 1 -sort_by_slack]
  puts $ram_report "ram_to_ram_paths [llength $ram_paths]"
  foreach path_end $ram_paths {
    set start [get_full_name [get_property $path_end startpoint]]
    set end [get_full_name [get_property $path_end endpoint]]
    puts $ram_report "[format %8.1f [get_property $path_end slack]]  $start -> $end"
  }
} else {
  puts $ram_report "ram_to_ram_paths 0"
}
close $ram_report

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out_dir/paths.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $out_dir/drv.txt
