# times in ps, as in the ASAP7 libraries

set core_period 2083
set gmii_period 8000

# The wrapper build has a second clock for the crossings, which stands for a gmii clock
# and takes the name of the shared transmit clock.
create_clock -name clk -period $core_period [get_ports clk]
create_clock -name gmii_tx_clk -period $gmii_period [get_ports other_clk]
set_clock_uncertainty 50 [all_clocks]

# Every crossing goes through the synchronizer and fifo wrappers. A path from one clock
# into another is held to one period of the destination clock without the clock trees,
# which bounds the Gray pointers and the memory read of the asynchronous fifos. Hold is
# not checked between clocks.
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

set unit_inputs {}
foreach port [all_inputs] {
  if {[lsearch -exact {clk rst_n other_clk other_rst_n} [get_full_name $port]] < 0} {
    lappend unit_inputs $port
  }
}
set_input_delay -clock clk -max [expr {0.5 * $core_period}] $unit_inputs
set_input_delay -clock clk -min [expr {0.05 * $core_period}] $unit_inputs
set unit_outputs {}
foreach port [all_outputs] {
  if {[get_full_name $port] ne "gated_clk"} {
    lappend unit_outputs $port
  }
}
set_output_delay -clock clk -max [expr {0.5 * $core_period}] $unit_outputs
set_output_delay -clock clk -min [expr {-0.05 * $core_period}] $unit_outputs

# resets
set_input_delay -clock clk -max [expr {0.5 * $core_period}] [get_ports rst_n]
set_input_delay -clock clk -min 0 [get_ports rst_n]
set_input_delay -clock gmii_tx_clk -max [expr {0.5 * $gmii_period}] [get_ports other_rst_n]
set_input_delay -clock gmii_tx_clk -min 0 [get_ports other_rst_n]

# The wrapper's own reset synchronizer releases rst_n, so that port has no timing relation
# to any clock. other_rst_n stands for a reset released in its own domain and is timed.
set_false_path -from [get_ports rst_n]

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
