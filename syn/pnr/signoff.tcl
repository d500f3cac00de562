# Routed layout checks at every corner
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef
set_propagated_clock [all_clocks]

# Signal nets with two or more pins and no wire
set block [ord::get_db_block]
set open_nets 0
foreach net [$block getNets] {
  if {[$net getSigType] ne "SIGNAL"} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr open_nets
    puts "open net [$net getName]"
  }
}

# Router DRC
# An empty report means a clean route, while a missing one fails the check.
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_report]} {
  puts "no router DRC report $drc_report"
  exit 1
}
set handle [open $drc_report]
set drc_violations [regexp -all -line {^\s*violation type:} [read $handle]]
close $handle

# Setup and hold
set failed [expr {$open_nets > 0 || $drc_violations > 0}]
set summary [list "top $::env(DESIGN_NAME)" "open_nets $open_nets" "drc_violations $drc_violations"]
foreach corner $::env(CORNERS) {
  report_clock_latency -corner $corner
  foreach {check kind} {setup max hold min} {
    set slack [worst_slack -$kind -corner $corner]
    if {$slack > 1e29} {
      puts "no timed $check path at corner $corner"
      exit 1
    }
    lappend summary "${check}_slack_ps_$corner [format %.1f $slack]"
    if {$slack < 0} {
      set failed 1
      report_checks -path_delay $kind -corner $corner -group_path_count 5 -format full_clock
    }
  }
}

# Ports without a minimum or a maximum delay
# We read them back from the written SDC, where every delay line names its
# ports, and a delay line that does not parse fails the check.
set port_delays {}
set unparsed_delays 0
set handle [open $::env(RESULTS_DIR)/6_final.sdc]
foreach line [split [read $handle] "\n"] {
  if {![regexp {^set_(input|output)_delay\s} $line -> direction]} {
    continue
  }
  if {![regexp {\[get_ports \{([^\}]+)\}\]\s*$} $line -> ports]} {
    incr unparsed_delays
    puts "unparsed port delay: $line"
    continue
  }
  set kinds [lsearch -all -inline -regexp [split $line] {^-(min|max)$}]
  if {[llength $kinds] == 0} {
    set kinds {-min -max}
  }
  foreach port $ports {
    foreach kind $kinds {
      dict set port_delays $direction,$port$kind 1
    }
  }
}
close $handle
set ports_without_delays 0
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    set name [get_full_name $port]
    foreach kind {-min -max} {
      if {![dict exists $port_delays $direction,$name$kind]} {
        incr ports_without_delays
        puts "no $direction delay $kind on $name"
      }
    }
  }
}

# Untimed ends
# Every finding is a line of the report, so only an empty one passes. This
# runs after the slacks, so that the timing update has printed its own notes.
set constraint_report $::env(REPORTS_DIR)/6_untimed.rpt
file delete -force $constraint_report
check_setup -verbose -unconstrained_endpoints -no_clock > $constraint_report
if {![file exists $constraint_report]} {
  puts "no constraint report $constraint_report"
  exit 1
}
set handle [open $constraint_report]
set untimed_lines [llength [regexp -all -inline -line {\S.*} [read $handle]]]
close $handle

lappend summary "port_delays_missing $ports_without_delays" "port_delays_unparsed $unparsed_delays" \
  "untimed_report_lines $untimed_lines"
if {$ports_without_delays > 0 || $unparsed_delays > 0 || $untimed_lines > 0} {
  set failed 1
}

set cells 0
set hold_buffers 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ni {CORE_WELLTAP CORE_SPACER}} {
    incr cells
  }
  if {[regexp {^hold[0-9]+$} [$inst getName]]} {
    incr hold_buffers
  }
}
lappend summary "cells $cells" "hold_buffers $hold_buffers"
lappend summary "core_area_um2 [format %.1f [expr {[[$block getCoreArea] area] / double([$block getDbUnitsPerMicron]) ** 2}]]"
lappend summary "verdict [expr {$failed ? {FAIL} : {PASS}}]"

set handle [open $::env(PNR_RESULT) w]
puts $handle [join $summary "\n"]
close $handle
puts [join $summary "\n"]
