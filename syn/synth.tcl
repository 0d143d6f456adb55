# Synthesis of one unit to the ASAP7 slow-corner cells

yosys -import

set top        $::env(SFR_SYN_TOP)
set filelist   $::env(SFR_SYN_FILELIST)
set out_dir    $::env(SFR_SYN_OUT)
set period_ps  $::env(SFR_SYN_PERIOD_PS)
set lib_files  $::env(SFR_SYN_LIBS)
set dff_lib    $::env(SFR_SYN_DFF_LIB)
set flow_home  $::env(FLOW_HOME)

set param_args {}
set params [expr {[info exists ::env(SFR_SYN_PARAMS)] ? $::env(SFR_SYN_PARAMS) : ""}]
foreach setting [split [string trim $params]] {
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

# Standard cells as black boxes, so checks know their pin directions
read_liberty -overwrite -setattr liberty_cell -lib {*}$lib_files

# Elaborate with hierarchy kept so every RAM instance gets its own module
read_slang -f $filelist --top $top --keep-hierarchy -D SYNTHESIS \
  --ignore-assertions {*}$param_args
setattr -unset init

# Turn the RAM stubs into black boxes, one per parameter set
set ram_modules [tee -q -s result.string select -list-mod =sfr_ram_1r1w*]
foreach module [split [string trim $ram_modules] "\n"] {
  if {$module ne ""} {
    blackbox =$module
  }
}
hierarchy -check -top $top
tee -q -o $out_dir/rams.txt select -list-mod =sfr_ram_1r1w*

# Generic synthesis with Booth multipliers and fast carry chains. The generic
# ABC pass is skipped because the Liberty mapping below does the real work.
synth -top $top -flatten -booth -noabc -run :fine

# List arrays left outside the RAM wrapper, which become flip-flops
set memory_report [open $out_dir/memories.txt w]
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} {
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
synth -top $top -flatten -booth -noabc -run fine: \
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
abc -D $period_ps {*}$liberty_args {*}$dont_use_args -constr $out_dir/abc.constr
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L

# Report and write the netlist
tee -o $out_dir/check.txt check -mapped
tee -o $out_dir/stat.txt stat {*}$liberty_args
write_verilog -noattr -noexpr -nohex -nodec $out_dir/netlist.v

# Write the RAM interfaces, from which their timing models are made
select =sfr_ram_1r1w*
write_verilog -noattr -blackboxes -selected $out_dir/rams.v
select -clear
