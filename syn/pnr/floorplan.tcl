# Die size for the ports and the macro halos

# Lower the utilization of a block whose ports need more die perimeter than
# the configured utilization gives, so that the pin placer has a slot for
# every port (PPL-0024). Lower it too for a block whose macros take much of
# the core, so that the configured figure holds with each macro counted with
# its halo, where no standard cell goes. Without that, the hold buffers of a
# block that is mostly macros find no rows left (DPL-0036). A block with
# neither keeps the configured figure.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
set area 0.0
set area_with_halos 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set area [expr {$area + $width * $height}]
  if {[$master isBlock]} {
    set area_with_halos [expr {$area_with_halos + ($width + 2 * $halo_x) * ($height + 2 * $halo_y)}]
  } else {
    set area_with_halos [expr {$area_with_halos + $width * $height}]
  }
}
set utilization [expr {$::env(CORE_UTILIZATION) * $area / $area_with_halos}]

# Size the die for the ports only when they do not fit the die of that figure
set ports [llength [$block getBTerms]]
set die_side [expr {sqrt(100.0 * $area / $utilization) + 2.0 * $::env(CORE_MARGIN)}]
if {$ports * $::env(SFR_PORT_SLOT) > 4.0 * $die_side} {
  set core_side [expr {$ports * $::env(SFR_PORT_PERIMETER) / 4.0 - 2.0 * $::env(CORE_MARGIN)}]
  set utilization [expr {min($utilization, 100.0 * $area / ($core_side * $core_side))}]
}
set utilization [expr {floor(10.0 * $utilization) / 10.0}]
if {$utilization < $::env(CORE_UTILIZATION)} {
  puts "sfr_pnr: [format %.0f $area] um2 of cells and macros, [format %.0f $area_with_halos]\
        with the macro halos, $ports ports: utilization $::env(CORE_UTILIZATION)% lowered to\
        $utilization%"
  set ::env(CORE_UTILIZATION) $utilization
}
