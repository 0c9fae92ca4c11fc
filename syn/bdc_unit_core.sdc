# times in ps, as in the ASAP7 libraries

set core_period 2083

create_clock -name clk -period $core_period [get_ports clk]
set_clock_uncertainty 50 [all_clocks]

# A unit's ports meet a neighbouring unit in the same clock, so each side gets half of
# the cycle.
set unit_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact {clk rst_n} [get_full_name $port]] < 0} {
    lappend unit_inputs $port
  }
}
set_input_delay -clock clk -max [expr {0.5 * $core_period}] $unit_inputs
set_input_delay -clock clk -min [expr {0.05 * $core_period}] $unit_inputs
set_output_delay -clock clk -max [expr {0.5 * $core_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-0.05 * $core_period}] [all_outputs]

# The reset is released by the reset synchronizer of the block on the same clock, so its
# recovery is timed from the port.
set_input_delay -clock clk -max [expr {0.5 * $core_period}] [get_ports rst_n]
set_input_delay -clock clk -min 0 [get_ports rst_n]
