# times in ps, as in the ASAP7 libraries

set core_period 2083
set gmii_period 8000
set gmii_width 8
set count_width 32

proc bdc_ports_matching {ports pattern} {
  set matched {}
  foreach port $ports {
    if {[regexp $pattern [get_full_name $port]]} {
      lappend matched $port
    }
  }
  return $matched
}

# bit number of a port bit, 0 for a scalar port
proc bdc_bit_of {port} {
  if {[regexp {\[([0-9]+)\]$} [get_full_name $port] -> bit]} {
    return $bit
  }
  return 0
}

# Ports are split by name into the groups below, and every port that no group takes is a
# core port, so the one file constrains the block and each unit laid out alone.
set clock_ports [bdc_ports_matching [all_inputs] {^(clk|gmii_tx_clk|gmii_rx_clk(\[[0-9]+\])?)$}]
set reset_ports [bdc_ports_matching [all_inputs] {^(rst_n|gmii_tx_rst_n|gmii_rx_rst_n(\[[0-9]+\])?)$}]
set status_ports [bdc_ports_matching [all_inputs] {^(link_up|latch_in)(\[[0-9]+\])?$}]
set register_ports [bdc_ports_matching [all_inputs] {^s_axil_}]
set rx_data_ports [bdc_ports_matching [all_inputs] {^gmii_rxd}]

# clocks; a receive clock takes the number of its port, or 0 in a unit of one port
create_clock -name clk -period $core_period [get_ports clk]
set tx_clock_ports [bdc_ports_matching $clock_ports {^gmii_tx_clk$}]
if {[llength $tx_clock_ports] > 0} {
  create_clock -name gmii_tx_clk -period $gmii_period $tx_clock_ports
}
foreach port [bdc_ports_matching $clock_ports {^gmii_rx_clk}] {
  create_clock -name gmii_rx_clk[bdc_bit_of $port] -period $gmii_period $port
}

# A port that meets a neighbouring unit is timed against a virtual copy of its clock,
# because the neighbour's registers hang on the same clock tree. The layout gives the copy
# the latency of the tree, so that neither side is charged for it at the port.
proc bdc_neighbour_clock {clock} {
  set name ${clock}_ports
  if {[llength [get_clocks -quiet $name]] == 0} {
    create_clock -name $name -period [get_property [get_clocks $clock] period]
  }
  return $name
}

# gmii pins against their own clock, with the setup and hold of IEEE 802.3 clause 35 at the
# driver and at the receiver
foreach port [bdc_ports_matching [all_outputs] {^gmii_tx(d|_en|_er)}] {
  set_output_delay -clock gmii_tx_clk -max 2500 $port
  set_output_delay -clock gmii_tx_clk -min -500 $port
}
foreach port [bdc_ports_matching [all_inputs] {^gmii_rx(d|_dv|_er)}] {
  set bit [bdc_bit_of $port]
  if {[regexp {^gmii_rxd} [get_full_name $port]]} {
    set bit [expr {$bit / $gmii_width}]
  }
  set_input_delay -clock gmii_rx_clk$bit -max 6000 $port
  set_input_delay -clock gmii_rx_clk$bit -min 0 $port
}

# The free-running counts pass between the time base and the macs in one gmii domain,
# and each side gets half of that period.
foreach port [bdc_ports_matching [all_inputs] {^tx_count}] {
  set clock [bdc_neighbour_clock gmii_tx_clk]
  set_input_delay -clock $clock -max [expr {0.5 * $gmii_period}] $port
  set_input_delay -clock $clock -min [expr {0.05 * $gmii_period}] $port
}
foreach port [bdc_ports_matching [all_outputs] {^gmii_tx_count}] {
  set clock [bdc_neighbour_clock gmii_tx_clk]
  set_output_delay -clock $clock -max [expr {0.5 * $gmii_period}] $port
  set_output_delay -clock $clock -min [expr {-0.05 * $gmii_period}] $port
}
foreach port [bdc_ports_matching [all_inputs] {^rx_count}] {
  set clock [bdc_neighbour_clock gmii_rx_clk0]
  set_input_delay -clock $clock -max [expr {0.5 * $gmii_period}] $port
  set_input_delay -clock $clock -min [expr {0.05 * $gmii_period}] $port
}
# The counts leave as an unpacked array, which the netlist flattens with port 0 in the top
# bits.
set rx_count_outputs [bdc_ports_matching [all_outputs] {^gmii_rx_count}]
set rx_count_ports [expr {[llength $rx_count_outputs] / $count_width}]
foreach port $rx_count_outputs {
  set rx_port [expr {$rx_count_ports - 1 - [bdc_bit_of $port] / $count_width}]
  set clock [bdc_neighbour_clock gmii_rx_clk$rx_port]
  set_output_delay -clock $clock -max [expr {0.5 * $gmii_period}] $port
  set_output_delay -clock $clock -min [expr {-0.05 * $gmii_period}] $port
}

# Only the block's own pins are asynchronous: its resets ahead of the reset synchronizers,
# the link status that the mac synchronizes and the latch inputs of the sync unit. Inside
# the block, the resets of a unit are released by a synchronizer on the unit's own clock,
# and the register unit takes link status from the macs in the core clock.
set block [expr {[llength $register_ports] > 0 && [llength $rx_data_ports] > 0}]
set async_status_ports [bdc_ports_matching $status_ports {^latch_in}]
if {[llength $rx_data_ports] > 0} {
  lappend async_status_ports {*}[bdc_ports_matching $status_ports {^link_up}]
}
set async_ports $async_status_ports
if {$block} {
  lappend async_ports {*}$reset_ports
}
set own_delay_names {}
foreach port [concat $reset_ports $async_status_ports] {
  lappend own_delay_names [get_full_name $port]
}

# Every other port meets a neighbouring unit in the core clock, and each side gets half
# of the cycle.
set core_inputs {}
foreach port [bdc_ports_matching [all_inputs] {^(?!(clk(\[[0-9]+\])?$|gmii_|tx_count|rx_count))}] {
  if {[lsearch -exact $own_delay_names [get_full_name $port]] < 0} {
    lappend core_inputs $port
  }
}
set core_outputs [bdc_ports_matching [all_outputs] {^(?!gmii_tx(d|_en|_er|_count)|gmii_rx_count|tx_rst_n|rx_rst_n)}]
set clock [bdc_neighbour_clock clk]
if {[llength $core_inputs] > 0} {
  set_input_delay -clock $clock -max [expr {0.5 * $core_period}] $core_inputs
  set_input_delay -clock $clock -min [expr {0.05 * $core_period}] $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay -clock $clock -max [expr {0.5 * $core_period}] $core_outputs
  set_output_delay -clock $clock -min [expr {-0.05 * $core_period}] $core_outputs
}

# The reset synchronizers release the resets of the transmit and receive domains, whose
# units time them against the virtual copy of their own clock, so each side gets half of
# that period.
foreach port [bdc_ports_matching [all_outputs] {^(tx|rx)_rst_n}] {
  if {[regexp {^tx_} [get_full_name $port]]} {
    set clock [bdc_neighbour_clock gmii_tx_clk]
  } else {
    set clock [bdc_neighbour_clock gmii_rx_clk[bdc_bit_of $port]]
  }
  set_output_delay -clock $clock -max [expr {0.5 * $gmii_period}] $port
  set_output_delay -clock $clock -min [expr {-0.05 * $gmii_period}] $port
}

# Resets and asynchronous pins get half the period of their domain and no minimum. A
# unit's reset is timed against the virtual copy of its clock, because the reset
# synchronizer that releases it hangs on the same tree, so recovery and removal are
# checked at the port.
proc bdc_domain_of {port} {
  set name [get_full_name $port]
  if {[regexp {^gmii_tx_rst_n} $name]} {
    return gmii_tx_clk
  } elseif {[regexp {^gmii_rx_rst_n} $name]} {
    return gmii_rx_clk[bdc_bit_of $port]
  }
  return clk
}
foreach port [concat $reset_ports $async_status_ports] {
  set clock [bdc_domain_of $port]
  set period [get_property [get_clocks $clock] period]
  if {!$block && [regexp {rst_n} [get_full_name $port]]} {
    set clock [bdc_neighbour_clock $clock]
  }
  set_input_delay -clock $clock -max [expr {0.5 * $period}] $port
  set_input_delay -clock $clock -min 0 $port
}

# The block's resets are asserted asynchronously and released by its reset synchronizers,
# and link status and latch inputs enter through synchronizer wrappers, so no path from
# these pins has a timing relation to any clock.
if {[llength $async_ports] > 0} {
  set_false_path -from $async_ports
}

# Every crossing goes through the synchronizer and fifo wrappers. A path from one domain
# into another is held to one period of the destination clock without the clock trees,
# which bounds the Gray pointers and the memory read of the asynchronous fifos and the
# Gray counts that the time maps calibrate. Each clock and its virtual copy form one
# domain, and hold is not checked between domains.
set_clock_uncertainty 50 [all_clocks]
set domains {}
foreach clock [all_clocks] {
  set name [get_full_name $clock]
  if {[regexp {_ports$} $name]} {
    continue
  }
  set members [list $name]
  if {[llength [get_clocks -quiet ${name}_ports]] > 0} {
    lappend members ${name}_ports
  }
  lappend domains [list $members [get_property $clock period]]
}
foreach source $domains {
  foreach destination $domains {
    if {$source eq $destination} {
      continue
    }
    set from [get_clocks [lindex $source 0]]
    set to [get_clocks [lindex $destination 0]]
    set_max_delay -ignore_clock_latency -from $from -to $to [lindex $destination 1]
    set_false_path -hold -from $from -to $to
  }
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
