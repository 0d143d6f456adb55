# Die size for the ports

# Lower the utilization of a block whose ports need more die perimeter than
# the configured utilization gives, so that the pin placer has a slot for
# every port (PPL-0024). A block whose ports fit keeps the configured figure.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu)}]
}
set ports [llength [$block getBTerms]]
set core_side [expr {$ports * $::env(SFR_PORT_PERIMETER) / 4.0 - 2.0 * $::env(CORE_MARGIN)}]
if {$core_side > 0.0} {
  set utilization [expr {floor(1000.0 * $area / ($core_side * $core_side)) / 10.0}]
  if {$utilization < $::env(CORE_UTILIZATION)} {
    puts "sfr_pnr: $ports ports need a core side of [format %.1f $core_side] um,\
          utilization $::env(CORE_UTILIZATION)% lowered to $utilization%"
    set ::env(CORE_UTILIZATION) $utilization
  }
}
