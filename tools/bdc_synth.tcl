# gatesyn tools/bdc_synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS DONT_USE LIBS [STAGES_DIR]
# LIBS lists the standard cells first, because the first library sets the time unit,
# and the macros last.

lassign $argv top file_list sdc_file out_dir threads dont_use libraries stages_dir

# file lists: one source a line, nested -f lists, // comments
proc read_file_list {path} {
  set sources {}
  set channel [open $path r]
  foreach line [split [read $channel] "\n"] {
    regsub {//.*$} $line {} line
    set words [string trim $line]
    if {$words eq ""} {
      continue
    }
    if {[lindex $words 0] eq "-f"} {
      lappend sources {*}[read_file_list [lindex $words 1]]
    } else {
      lappend sources {*}$words
    }
  }
  close $channel
  return $sources
}

file mkdir $out_dir
set_thread_count $threads

foreach library $libraries {
  read_liberty $library
}
set_dont_use $dont_use

# a register must never hold its complement, or the equivalence check fails
set_design_rules -same_polarity

read_rtl -top $top {*}[read_file_list $file_list]
read_sdc $sdc_file

# A share of the period to build for (BDC_SYNTH_AIM), given for the whole block only. At the
# whole period its 32-bit sums came out as ripple chains with a few ps to spare, which the
# estimate of the layout put past the clock by up to 7 ps on one draw or another.
if {[info exists ::env(BDC_SYNTH_AIM)] && $::env(BDC_SYNTH_AIM) ne ""} {
  set_layout_estimate -figures [list aim $::env(BDC_SYNTH_AIM)]
}

# high effort also builds at medium and keeps the better netlist; the stages guide the
# equivalence check of a layout
if {$stages_dir ne ""} {
  synthesize -effort high -stages $stages_dir
} else {
  synthesize -effort high
}

write_netlist $out_dir/$top.v

# area, cells and overall slack
report_results > $out_dir/$top.results.txt
report_design_area > $out_dir/$top.area.txt
report_cell_usage > $out_dir/$top.cells.txt
report_estimate -path_count 4 > $out_dir/$top.estimate.txt

# worst setup slack per clock, over every path that the clock captures
set summary [open $out_dir/$top.clocks.txt w]
puts $summary [format "%-14s %10s %10s" clock period_ps slack_ps]
foreach clock [all_clocks] {
  set name [get_full_name $clock]
  report_checks -to [get_clocks $name] -format end > $out_dir/$top.clock.tmp
  set channel [open $out_dir/$top.clock.tmp r]
  set text [read $channel]
  close $channel
  file delete $out_dir/$top.clock.tmp
  if {[regexp {slack (-?[0-9.]+)} $text -> slack]} {
    set slack [format %.1f $slack]
  } else {
    set slack untimed
  }
  puts $summary [format "%-14s %10s %10s" $name [get_property $clock period] $slack]
}
close $summary

# failing paths, worst first
report_checks -path_count 20 -format end > $out_dir/$top.endpoints.txt
report_checks -path_count 10 -slack_max 0 > $out_dir/$top.paths.txt
