# times in ps, as in the ASAP7 libraries

set core_period 2083
set gmii_period 8000
set ports 4
set count_width 32

# clocks, named as in the top
create_clock -name clk -period $core_period [get_ports clk]
create_clock -name gmii_tx_clk -period $gmii_period [get_ports gmii_tx_clk]
for {set port 0} {$port < $ports} {incr port} {
  create_clock -name gmii_rx_clk$port -period $gmii_period [get_ports "gmii_rx_clk\[$port\]"]
}
set_clock_uncertainty 50 [all_clocks]

# Every crossing goes through the synchronizer wrappers. A path from one clock into another
# is held to one period of the destination clock without the clock trees, which bounds the
# Gray counts that the time maps calibrate. Hold is not checked between clocks.
foreach source [all_clocks] {
  foreach destination [all_clocks] {
    if {[get_full_name $source] eq [get_full_name $destination]} {
      continue
    }
    set_max_delay -ignore_clock_latency -from $source -to $destination \
      [get_property $destination period]
    set_false_path -hold -from $source -to $destination
  }
}

proc bdc_ports_matching {ports pattern} {
  set matched {}
  foreach port $ports {
    if {[regexp $pattern [get_full_name $port]]} {
      lappend matched $port
    }
  }
  return $matched
}

# core side: controls from the registers, time and maps to the ring
set core_inputs [bdc_ports_matching [all_inputs] {^ctrl}]
set_input_delay -clock clk -max [expr {0.5 * $core_period}] $core_inputs
set_input_delay -clock clk -min [expr {0.05 * $core_period}] $core_inputs
set core_outputs [bdc_ports_matching [all_outputs] {^(system_time|epoch|rate|tx_map|rx_map)}]
set_output_delay -clock clk -max [expr {0.5 * $core_period}] $core_outputs
set_output_delay -clock clk -min [expr {-0.05 * $core_period}] $core_outputs

# free-running counts, read by the mac in the same gmii domain
set tx_count [bdc_ports_matching [all_outputs] {^gmii_tx_count}]
set_output_delay -clock gmii_tx_clk -max [expr {0.5 * $gmii_period}] $tx_count
set_output_delay -clock gmii_tx_clk -min [expr {-0.05 * $gmii_period}] $tx_count
# The counts leave as an unpacked array, which the netlist flattens with port 0 in the top
# bits.
for {set port 0} {$port < $ports} {incr port} {
  set rx_count {}
  set first [expr {($ports - 1 - $port) * $count_width}]
  for {set bit 0} {$bit < $count_width} {incr bit} {
    lappend rx_count [get_ports "gmii_rx_count\[[expr {$first + $bit}]\]"]
  }
  set_output_delay -clock gmii_rx_clk$port -max [expr {0.5 * $gmii_period}] $rx_count
  set_output_delay -clock gmii_rx_clk$port -min [expr {-0.05 * $gmii_period}] $rx_count
}

# Resets are released by the reset synchronizers of the block on their own clocks, so their
# recovery is timed.
set_input_delay -clock clk -max [expr {0.5 * $core_period}] [get_ports rst_n]
set_input_delay -clock clk -min 0 [get_ports rst_n]
set_input_delay -clock gmii_tx_clk -max [expr {0.5 * $gmii_period}] [get_ports gmii_tx_rst_n]
set_input_delay -clock gmii_tx_clk -min 0 [get_ports gmii_tx_rst_n]
for {set port 0} {$port < $ports} {incr port} {
  set_input_delay -clock gmii_rx_clk$port -max [expr {0.5 * $gmii_period}] \
    [get_ports "gmii_rx_rst_n\[$port\]"]
  set_input_delay -clock gmii_rx_clk$port -min 0 [get_ports "gmii_rx_rst_n\[$port\]"]
}

# A reset input only asserts the reset synchronizer of its own domain, and a reset that
# crosses into another domain only sets the first flop of the synchronizer of a domain's
# up flag in the time base. Each domain releases these on its own clock, so these inputs
# are not timed. The names are those of the register in bdc_reset_sync and of that
# synchronizer. The reset handshakes of the mac and the fifos are timed as crossings.
set reset_sync_pins [get_pins -quiet \
  {*rst_n_stage*/RESETN *u_up_sync.stage?0?*/D}]
if {[llength $reset_sync_pins] > 0} {
  set_false_path -to $reset_sync_pins
}
