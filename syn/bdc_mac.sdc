# times in ps, as in the ASAP7 libraries

set core_period 2083
set gmii_period 8000

# clocks, named as in the top with the mac on port 0
create_clock -name clk -period $core_period [get_ports clk]
create_clock -name gmii_tx_clk -period $gmii_period [get_ports gmii_tx_clk]
create_clock -name gmii_rx_clk0 -period $gmii_period [get_ports gmii_rx_clk]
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

proc bdc_ports_matching {ports pattern} {
  set matched {}
  foreach port $ports {
    if {[regexp $pattern [get_full_name $port]]} {
      lappend matched $port
    }
  }
  return $matched
}

# core side, shared with the ring and the registers
set core_inputs [bdc_ports_matching [all_inputs] {^(tx_valid|tx_word|rx_ready|stats_clear)}]
set_input_delay -clock clk -max [expr {0.5 * $core_period}] $core_inputs
set_input_delay -clock clk -min [expr {0.05 * $core_period}] $core_inputs
set core_outputs [bdc_ports_matching [all_outputs] {^(tx_ready|report|rx_valid|rx_word|link_up_core|rx_domain_ready|tx_domain_ready|stats)}]
set_output_delay -clock clk -max [expr {0.5 * $core_period}] $core_outputs
set_output_delay -clock clk -min [expr {-0.05 * $core_period}] $core_outputs

# transmit side; the count comes from the time base counter in the same domain
set tx_count [bdc_ports_matching [all_inputs] {^tx_count}]
set_input_delay -clock gmii_tx_clk -max [expr {0.5 * $gmii_period}] $tx_count
set_input_delay -clock gmii_tx_clk -min [expr {0.05 * $gmii_period}] $tx_count
set gmii_tx_outputs [bdc_ports_matching [all_outputs] {^gmii_tx(d|_en|_er)}]
set_output_delay -clock gmii_tx_clk -max 2500 $gmii_tx_outputs
set_output_delay -clock gmii_tx_clk -min -500 $gmii_tx_outputs

# receive side
set rx_count [bdc_ports_matching [all_inputs] {^rx_count}]
set_input_delay -clock gmii_rx_clk0 -max [expr {0.5 * $gmii_period}] $rx_count
set_input_delay -clock gmii_rx_clk0 -min [expr {0.05 * $gmii_period}] $rx_count
set gmii_rx_inputs [bdc_ports_matching [all_inputs] {^gmii_rx(d|_dv|_er)}]
set_input_delay -clock gmii_rx_clk0 -max 6000 $gmii_rx_inputs
set_input_delay -clock gmii_rx_clk0 -min 0 $gmii_rx_inputs

# resets and link status
set_input_delay -clock clk -max [expr {0.5 * $core_period}] [get_ports rst_n]
set_input_delay -clock clk -min 0 [get_ports rst_n]
set_input_delay -clock gmii_tx_clk -max [expr {0.5 * $gmii_period}] [get_ports gmii_tx_rst_n]
set_input_delay -clock gmii_tx_clk -min 0 [get_ports gmii_tx_rst_n]
set_input_delay -clock gmii_rx_clk0 -max [expr {0.5 * $gmii_period}] [get_ports gmii_rx_rst_n]
set_input_delay -clock gmii_rx_clk0 -min 0 [get_ports gmii_rx_rst_n]
set_input_delay -clock clk -max [expr {0.5 * $core_period}] [get_ports link_up]
set_input_delay -clock clk -min 0 [get_ports link_up]

# The resets are released by the reset synchronizers of the block on their own clocks, so
# their recovery is timed. Link status is a pin of the block and enters through a
# synchronizer wrapper, so it has no timing relation to any clock.
set_false_path -from [get_ports link_up]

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
