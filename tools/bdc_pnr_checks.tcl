# The sign-off script sources this file through BDC_PNR_CHECKS and calls each proc inside a
# catch, so a check that cannot run leaves a line that fails the unit.

# opens, dead ends, rings and joints in the metal of the routed design
proc bdc_wiring_faults {} {
  set faults [check_wiring]
  if {![string is integer -strict $faults]} {
    error "check_wiring returned '$faults', not a count"
  }
  return $faults
}
