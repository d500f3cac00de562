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
set cells 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] ni {CORE_WELLTAP CORE_SPACER}} {
    incr cells
  }
}
lappend summary "cells $cells"
lappend summary "core_area_um2 [format %.1f [expr {[[$block getCoreArea] area] / double([$block getDbUnitsPerMicron]) ** 2}]]"
lappend summary "verdict [expr {$failed ? {FAIL} : {PASS}}]"

set handle [open $::env(PNR_RESULT) w]
puts $handle [join $summary "\n"]
close $handle
puts [join $summary "\n"]
