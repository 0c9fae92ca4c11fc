# The flow sources this file (LAYER_PARASITICS_FILE) at every step right after it reads the
# step's constraints, so the timing modes are built here, after the platform's layer values.
source $::env(PLATFORM_DIR)/setRC.tcl

# A virtual clock of the ports takes the latency of the clock tree, and a mode holds one
# latency for all of its corners, which would charge an output with the tree of the other
# corner. Each corner therefore gets a mode of its own with the same constraints and the
# corner's libraries, so that each virtual clock follows the tree at its own corner. The
# scenes that the flow made for the corners stay behind in a mode without constraints,
# where they time nothing.
if {[llength $::env(CORNERS)] > 1 && [llength [get_modes bdc_unused]] == 0} {
  set bdc_constraints [file join $::env(RESULTS_DIR) $sdc_file]
  if {![file exists $bdc_constraints]} {
    error "no constraints at $bdc_constraints for the corner modes"
  }
  set_mode bdc_unused
  foreach corner $::env(CORNERS) {
    read_sdc -mode $corner $bdc_constraints
    define_scene $corner -mode $corner -liberty $::env([string toupper $corner]_LIB_FILES)
  }
  set_scene [lindex $::env(CORNERS) 0]
}
