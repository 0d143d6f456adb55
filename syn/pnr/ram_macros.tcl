# RAM arrays to macros

# Map every RAM wrapper array over 4,096 bits, with its read register, to the
# register file macros of regfile_map.v. The flow maps the smaller ones to
# flip-flops and stops on any other memory over its limit.
set sfr_map_file [file join [file dirname [info script]] regfile_map.v]

# Return the objects a selection lists, without the warning of an empty one
proc sfr_select_list {args} {
  set names {}
  foreach line [split [tee -q -s result.string select {*}$args] "\n"] {
    set line [string trim $line]
    if {$line ne "" && ![string match "Warning:*" $line]} {
      lappend names $line
    }
  }
  return $names
}

set sfr_arrays [sfr_select_list -list-mod sfr_ram_array*]

if {[llength $sfr_arrays] > 0} {
  yosys proc sfr_ram_array*
  opt -full sfr_ram_array*
  memory_collect sfr_ram_array*
  memory_dff sfr_ram_array*
  techmap -map $sfr_map_file {sfr_ram_array*/t:$mem_v2}
  opt_clean sfr_ram_array*

  # Refuse an array over the limit left behind
  foreach path [sfr_select_list -list {sfr_ram_array*/t:$mem_v2}] {
    set index [string first "/" $path]
    set module [string range $path 0 [expr {$index - 1}]]
    set cell [string range $path [expr {$index + 1}] end]
    set bits [expr {[rtlil::get_param -uint $module $cell SIZE] * [rtlil::get_param -uint $module $cell WIDTH]}]
    if {$bits > $::env(SYNTH_MEMORY_MAX_BITS)} {
      error "sfr_pnr: array $path of $bits bits was not mapped to macros"
    }
  }

  # Report the macros of each array
  foreach module $sfr_arrays {
    set pattern [string map {[ ? ] ?} $module]
    set count [llength [sfr_select_list -list "$pattern/t:fakeregfile_128x64"]]
    puts "sfr_pnr: $count fakeregfile_128x64 macros in $module"
  }
}
