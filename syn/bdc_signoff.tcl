# Sign-off report of a routed unit, run by the flow after its final report. Every section
# starts with a line "== name", and the checker of the reports reads each one.

set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
set signoff [open $signoff_file w]

proc signoff_section {name} {
  upvar 1 signoff signoff
  puts $signoff "== $name"
  flush $signoff
}

proc signoff_capture {command} {
  set scratch $::env(REPORTS_DIR)/6_signoff.tmp
  uplevel 1 "$command > $scratch"
  set channel [open $scratch r]
  set text [read $channel]
  close $channel
  file delete $scratch
  return $text
}

# clocks; a virtual clock captures at output ports alone, and a unit may have none
signoff_section clocks
foreach clock [all_clocks] {
  if {[llength [get_property $clock sources]] > 0} {
    set kind real
  } else {
    set kind virtual
  }
  puts $signoff [format "%s %s %s" [get_full_name $clock] [get_property $clock period] $kind]
}

# worst slack per clock, at each corner in its own mode
foreach corner $::env(CORNERS) {
  set_scene $corner
  foreach {check delay} {setup max hold min} {
    signoff_section "$check $corner"
    foreach clock [all_clocks] {
      set name [get_full_name $clock]
      set text [signoff_capture \
        "report_checks -path_delay $delay -scenes $corner -to \[get_clocks $name\] -format end"]
      # The report has a group for the recovery and removal checks of the resets beside
      # that of the clock, so the worst of all of its groups is taken.
      set slacks {}
      foreach {line slack} [regexp -all -inline -line \
        {(-?[0-9]+\.[0-9]+)\s+\(?(?:MET|VIOLATED)\)?\s*$} $text] {
        lappend slacks $slack
      }
      if {[regexp {No paths found} $text]} {
        puts $signoff "$name untimed"
      } elseif {[llength $slacks] > 0} {
        puts $signoff "$name [lindex [lsort -real $slacks] 0]"
      } else {
        puts $signoff "$name unread"
      }
    }
  }
}

# ports without a minimum or maximum delay, endpoints that no clock times, registers
# without a clock, and combinational loops
signoff_section constraints
foreach corner $::env(CORNERS) {
  set_scene $corner
  puts $signoff [string trim [signoff_capture \
    "check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints \
      -no_clock -loops"]]
}

# nets other than supplies with two or more pins and no wire
signoff_section unrouted
set unrouted 0
set routable 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr routable
  if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
    incr unrouted
  }
}
puts $signoff "unrouted $unrouted of $routable"

# Opens and dead ends in the metal. The check is the router's own and comes from the file
# named by BDC_PNR_CHECKS. Where it cannot run, the section holds a line that the checker
# of the reports does not read, so the unit fails.
signoff_section wiring
if {[catch {
  source $::env(BDC_PNR_CHECKS)
  bdc_wiring_faults
} result]} {
  puts $signoff "unchecked: [string map {\n { }} $result]"
} else {
  puts $signoff "faults $result"
}

close $signoff
