# Synthesis of one top for ASAP7 with worst setup slack
# Words: top, output folder, constraints, file list, threads, Liberty files (macros last)
lassign $argv top out_dir sdc_file file_list threads
set libs [lrange $argv 5 end]

proc list_files {list_file} {
  set files {}
  set handle [open $list_file]
  foreach line [split [read $handle] "\n"] {
    regsub {//.*$} $line {} line
    set line [string trim $line]
    if {$line eq "" || [string index $line 0] eq "#"} {
      continue
    }
    if {[regexp {^-[fF]\s+(\S+)$} $line -> nested]} {
      lappend files {*}[list_files $nested]
    } else {
      lappend files $line
    }
  }
  close $handle
  return $files
}

set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF*}
set_design_rules -same_polarity

# Top-level parameter overrides, name=value words in SYNTH_PARAMS
set overrides {}
if {[info exists ::env(SYNTH_PARAMS)]} {
  set overrides $::env(SYNTH_PARAMS)
}
set parameters {}
foreach parameter $overrides {
  lappend parameters -parameter $parameter
}

read_rtl -top $top -define SYNTHESIS=1 -ignore_assertions {*}$parameters [list_files $file_list]
link_design $top
read_sdc $sdc_file

# The stages guide the equivalence check and leave the netlist as it is.
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v

report_cell_usage
report_checks -path_count 5
report_results > $out_dir/results.txt

# Whole builds: worst path inside each unit, worst path between the units that meet at a
# boundary, and every failing endpoint with its start point
if {[info exists ::env(SYNTH_PATH_UNITS)]} {
  set paths $out_dir/paths.txt
  set handle [open $paths w]
  close $handle
  foreach unit $::env(SYNTH_PATH_UNITS) {
    set group($unit) [get_cells -quiet u_npu.u_${unit}.*]
  }
  set pairs {}
  foreach unit $::env(SYNTH_PATH_UNITS) {
    lappend pairs [list $unit $unit]
  }
  set boundaries [expr {[info exists ::env(SYNTH_PATH_PAIRS)] ? $::env(SYNTH_PATH_PAIRS) : ""}]
  foreach pair $boundaries {
    lappend pairs [split $pair :]
  }
  foreach pair $pairs {
    lassign $pair from to
    set handle [open $paths a]
    puts $handle "pair $from $to"
    close $handle
    if {[llength $group($from)] == 0 || [llength $group($to)] == 0} {
      set handle [open $paths a]
      puts $handle "no cells"
      close $handle
      continue
    }
    report_checks -from $group($from) -to $group($to) -path_count 1 -format end >> $paths
  }
  set handle [open $paths a]
  puts $handle "failing"
  close $handle
  report_checks -group_path_count 2000 -slack_max 0 -format end >> $paths
}

# Cells and area
set handle [open $out_dir/results.txt]
set results [read $handle]
close $handle
foreach key {cells registers area} {
  if {![regexp -line "^$key (\\S+)\$" $results -> figure($key)]} {
    puts "$top: no $key in the synthesis results"
    exit 1
  }
}

# A design with no timed path would report 1e30, which must not read as met.
set slack [worst_slack -max]
if {$slack > 1e29} {
  puts "$top: no timed path"
  exit 1
}
set verdict [expr {$slack < 0 ? "VIOLATED" : "MET"}]
set report [open $out_dir/worst_setup_slack.txt w]
puts $report "$top worst setup slack [format %.1f $slack] ps $verdict"
close $report
set summary [open $out_dir/summary.txt w]
puts $summary "top $top\nparameters $overrides\nslack_ps [format %.1f $slack]\ncells $figure(cells)\nregisters $figure(registers)\narea_um2 $figure(area)\nverdict $verdict"
close $summary
puts "$top worst setup slack [format %.1f $slack] ps $verdict"
if {$slack < 0} {
  exit 1
}
