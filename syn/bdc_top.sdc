# times in ps, as in the ASAP7 libraries

set core_period 2083
set gmii_period 8000
set ports 4
set gmii_width 8

# clocks
create_clock -name clk -period $core_period [get_ports clk]
create_clock -name gmii_tx_clk -period $gmii_period [get_ports gmii_tx_clk]
for {set port 0} {$port < $ports} {incr port} {
  create_clock -name gmii_rx_clk$port -period $gmii_period [get_ports "gmii_rx_clk\[$port\]"]
}

set_clock_uncertainty 50 [all_clocks]

# Every crossing goes through the synchronizer and fifo wrappers. A path from one clock
# into another is held to one period of the destination clock without the clock trees,
# which bounds the Gray pointers and the memory read of the asynchronous fifos and the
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

# port bits by name, since array ports are written as one flat bus
proc bdc_ports_matching {ports pattern} {
  set matched {}
  foreach port $ports {
    if {[regexp $pattern [get_full_name $port]]} {
      lappend matched $port
    }
  }
  return $matched
}

proc bdc_bus_bits {name first count} {
  set bits {}
  for {set bit $first} {$bit < $first + $count} {incr bit} {
    lappend bits [get_ports "$name\[$bit\]"]
  }
  return $bits
}

# register port, image port, dma port
set core_inputs [bdc_ports_matching [all_inputs] {^(s_axil_|s_axi_|m_axi_)}]
set_input_delay -clock clk -max [expr {0.6 * $core_period}] $core_inputs
set_input_delay -clock clk -min [expr {0.05 * $core_period}] $core_inputs

set core_outputs [bdc_ports_matching [all_outputs] {^(s_axil_|s_axi_|m_axi_|sync_out|irq)}]
set_output_delay -clock clk -max [expr {0.6 * $core_period}] $core_outputs
set_output_delay -clock clk -min [expr {-0.05 * $core_period}] $core_outputs

# gmii ports, each receive port against its own clock, with the setup and hold of IEEE
# 802.3 clause 35 at the driver and at the receiver
set gmii_tx_outputs [bdc_ports_matching [all_outputs] {^gmii_tx(d|_en|_er)\[}]
set_output_delay -clock gmii_tx_clk -max 2500 $gmii_tx_outputs
set_output_delay -clock gmii_tx_clk -min -500 $gmii_tx_outputs

for {set port 0} {$port < $ports} {incr port} {
  set rx_inputs [bdc_bus_bits gmii_rxd [expr {$port * $gmii_width}] $gmii_width]
  lappend rx_inputs [get_ports "gmii_rx_dv\[$port\]"] [get_ports "gmii_rx_er\[$port\]"]
  set_input_delay -clock gmii_rx_clk$port -max 6000 $rx_inputs
  set_input_delay -clock gmii_rx_clk$port -min 0 $rx_inputs
}

# resets and asynchronous inputs
set_input_delay -clock clk -max [expr {0.5 * $core_period}] [get_ports rst_n]
set_input_delay -clock clk -min 0 [get_ports rst_n]
set_input_delay -clock gmii_tx_clk -max [expr {0.5 * $gmii_period}] [get_ports gmii_tx_rst_n]
set_input_delay -clock gmii_tx_clk -min 0 [get_ports gmii_tx_rst_n]
for {set port 0} {$port < $ports} {incr port} {
  set_input_delay -clock gmii_rx_clk$port -max [expr {0.5 * $gmii_period}] \
    [get_ports "gmii_rx_rst_n\[$port\]"]
  set_input_delay -clock gmii_rx_clk$port -min 0 [get_ports "gmii_rx_rst_n\[$port\]"]
}

set status_inputs [bdc_ports_matching [all_inputs] {^(link_up|latch_in)\[}]
set_input_delay -clock clk -max [expr {0.5 * $core_period}] $status_inputs
set_input_delay -clock clk -min 0 $status_inputs

# The reset inputs are asserted asynchronously and released by a reset synchronizer in
# their own domain, and link status and latch inputs enter through synchronizer wrappers,
# so no path from these ports has a timing relation to any clock.
set async_inputs [concat [get_ports rst_n] [get_ports gmii_tx_rst_n] \
  [bdc_ports_matching [all_inputs] {^gmii_rx_rst_n\[}] $status_inputs]
set_false_path -from $async_inputs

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
