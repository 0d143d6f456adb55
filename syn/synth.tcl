# Synthesis of one unit of the top, or of the top around its units

yosys -import

set unit       $::env(SFR_SYN_UNIT)
set units      $::env(SFR_SYN_UNITS)
set filelist   $::env(SFR_SYN_FILELIST)
set out_dir    $::env(SFR_SYN_OUT)
set period_ps  $::env(SFR_SYN_PERIOD_PS)
set lib_files  $::env(SFR_SYN_LIBS)
set dff_lib    $::env(SFR_SYN_DFF_LIB)
set syn_dir    $::env(SFR_SYN_DIR)
set flow_home  $::env(FLOW_HOME)

# Keep every module of the unit for a count of each child's cells
set hierarchical [expr {[info exists ::env(SFR_SYN_HIERARCHY)] && $::env(SFR_SYN_HIERARCHY) eq "1"}]
set flatten_args [expr {$hierarchical ? {} : {-flatten}}]

set param_args {}
foreach setting [split [string trim $::env(SFR_SYN_PARAMS)]] {
  if {$setting ne ""} {
    lappend param_args -G $setting
  }
}

# Cells the platform keeps out of synthesis
set dont_use_args {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use_args -dont_use $pattern
}
set liberty_args {}
foreach lib $lib_files {
  lappend liberty_args -liberty $lib
}

# Names of the modules that match, without the warning of an empty match
proc module_list {pattern} {
  set names {}
  foreach line [split [tee -q -s result.string select -list-mod $pattern] "\n"] {
    if {$line ne "" && ![string match "Warning:*" $line]} {
      lappend names [string trim $line]
    }
  }
  return $names
}

# Standard cells as black boxes, so checks know their pin directions
read_liberty -overwrite -setattr liberty_cell -lib {*}$lib_files

# Elaborate the whole top at the build's parameters, one module per instance
read_slang -f $filelist --top sfr_top --keep-hierarchy -D SYNTHESIS \
  --ignore-assertions {*}$param_args
setattr -unset init

# Give the units plain names, then keep either one unit or the top around them
foreach {instance type} $units {
  yosys rename "${type}\$sfr_top.${instance}" $type
  chtype -set $type sfr_top/$instance
}
if {$unit eq "sfr_top"} {
  foreach {instance type} $units {
    blackbox $type
  }
}
hierarchy -top $unit

# Map each RAM array (sfr_ram_array, inside the wrapper) and its read register
# to a macro. The wrapper's second read stage with the SECDED decoder stays in
# the netlist.
set wrappers [module_list =sfr_ram_array*]
set macros {}
if {[llength $wrappers] > 0} {
  yosys proc sfr_ram_array*
  opt_clean sfr_ram_array*
  memory_collect sfr_ram_array*
  memory_map {sfr_ram_array*/t:$mem_v2} {sfr_ram_array*/mem} %d
  opt -full sfr_ram_array*
  memory_dff sfr_ram_array*
  opt_clean sfr_ram_array*

  # Count arrays of 4,096 bits or less as the flip-flops the layout flow makes of them
  set flop_arrays {}
  if {$hierarchical} {
    foreach module $wrappers {
      set bits [expr {[rtlil::get_param -uint $module mem SIZE] * [rtlil::get_param -uint $module mem WIDTH]}]
      if {$bits <= 4096} {
        memory_map "[string map {[ ? ] ?} $module]/mem"
        lappend flop_arrays $module
      }
    }
  }
  techmap -map $syn_dir/ram_map.v {sfr_ram_array*/t:$mem_v2}
  select -assert-none {sfr_ram_array*/t:$mem_v2}
  select -assert-count [expr {[llength $wrappers] - [llength $flop_arrays]}] \
    {sfr_ram_array*/t:sfr_ram_macro}

  # Name each macro by its depth and width
  foreach module $wrappers {
    if {$module in $flop_arrays} {
      continue
    }
    set depth [rtlil::get_param -uint $module mem DEPTH]
    set width [rtlil::get_param -uint $module mem WIDTH]
    set abits [rtlil::get_param -uint $module mem ABITS]
    set name "sfr_ram_${depth}x${width}"
    dict set macros $name [list $depth $width $abits]
    set pattern [string map {[ ? ] ?} $module]
    chtype -set $name "$pattern/mem"
    setparam -unset DEPTH -unset WIDTH -unset ABITS "$pattern/mem"
  }
}

# Declare the macros as black boxes and list them for their timing models
set declarations [open $out_dir/macros.v w]
set listing [open $out_dir/macros.txt w]
dict for {name shape} $macros {
  lassign $shape depth width abits
  puts $listing "$name $depth $width $abits"
  puts $declarations "module $name (clk, we_in, waddr_in, wd_in, ce_in, raddr_in, rd_out);"
  puts $declarations "  input clk;"
  puts $declarations "  input we_in;"
  puts $declarations "  input \[[expr {$abits - 1}]:0\] waddr_in;"
  puts $declarations "  input \[[expr {$width - 1}]:0\] wd_in;"
  puts $declarations "  input ce_in;"
  puts $declarations "  input \[[expr {$abits - 1}]:0\] raddr_in;"
  puts $declarations "  output \[[expr {$width - 1}]:0\] rd_out;"
  puts $declarations "endmodule"
}
close $listing
close $declarations
if {[dict size $macros] > 0} {
  read_verilog -lib $out_dir/macros.v
}
hierarchy -check -top $unit

# Generic synthesis with Booth multipliers and fast carry chains. The generic
# ABC pass is skipped because the Liberty mapping below does the real work.
synth -top $unit {*}$flatten_args -booth -noabc -run :fine

# List arrays left outside the RAM wrapper, which become flip-flops
set memory_report [open $out_dir/memories.txt w]
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq "" || [string match "Warning:*" $path]} {
    continue
  }
  set slash [string first "/" $path]
  set module [string range $path 0 [expr {$slash - 1}]]
  set cell [string range $path [expr {$slash + 1}] end]
  set width [rtlil::get_param -uint $module $cell WIDTH]
  set depth [rtlil::get_param -uint $module $cell SIZE]
  puts $memory_report "$cell $depth x $width = [expr {$width * $depth}] bits"
}
close $memory_report
synth -top $unit {*}$flatten_args -booth -noabc -run fine: \
  -extra-map $flow_home/platforms/common/lcu_kogge_stone.v
opt -purge

# Map flip-flops and logic against the clock period, with the drive and
# load that the constraints put on the ports
set constraints [open $out_dir/abc.constr w]
puts $constraints "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constraints "set_load 3.898"
close $constraints
yosys rename -wire {t:$_*DFF*}
dfflibmap -liberty $dff_lib {*}$dont_use_args
opt
setundef -zero
# Map with the mapper's default delay script less its SAT sweep (&fraig -x),
# which does not finish on the Booth multipliers of the CFAR thresholds once
# their adders are Kogge-Stone trees
set abc_steps [list strash scorr dc2 dretime "retime -o -D $period_ps" strash \
  "&get -n" "&dch -f" "&nf -D $period_ps" "&put" buffer "upsize -D $period_ps" \
  "dnsize -D $period_ps" "stime -p"]
set abc_script "+[string map {{ } ,} [join $abc_steps {;}]]"
abc -D $period_ps -script $abc_script {*}$liberty_args {*}$dont_use_args \
  -constr $out_dir/abc.constr
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# Report and write the netlist
tee -o $out_dir/check.txt check -mapped
tee -o $out_dir/stat.txt stat {*}$liberty_args
if {$hierarchical} {
  tee -o $out_dir/hierarchy.txt stat -top $unit
} else {
  write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v
}
