# Static timing of one synthesized unit

set top       $::env(SFR_SYN_TOP)
set out_dir   $::env(SFR_SYN_OUT)

suppress_msg 1212
foreach lib $::env(SFR_SYN_LIBS) {
  read_liberty $lib
}
read_verilog $out_dir/netlist.v
link_design $top

source $::env(SFR_SYN_SDC)

# Async reset pins are left to the layout flow, which buffers the reset tree
set sta_recovery_removal_checks_enabled 0

# Write the summary first so a later failure still leaves the figures
set worst [sta::worst_slack -max]
set total [sta::total_negative_slack -max]
set report [open $out_dir/timing.txt w]
puts $report "worst_slack_ps [format %.1f $worst]"
puts $report "total_negative_slack_ps [format %.1f $total]"
close $report

# List the ten worst endpoints, one line each
set summary [open $out_dir/worst_paths.txt w]
foreach path_end [find_timing_paths -path_delay max -group_path_count 10 -sort_by_slack] {
  set start [get_full_name [get_property $path_end startpoint]]
  set end [get_full_name [get_property $path_end endpoint]]
  puts $summary "[format %8.1f [get_property $path_end slack]]  $start -> $end"
}
close $summary

report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $out_dir/paths.txt
report_check_types -max_slew -max_capacitance -max_fanout -violators \
  > $out_dir/drv.txt
