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

source [file join [file dirname [info script]] synth_report.tcl]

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

# Modules left to their own runs, names in SYNTH_BLACKBOXES
set boxes {}
if {[info exists ::env(SYNTH_BLACKBOXES)]} {
  foreach module $::env(SYNTH_BLACKBOXES) {
    lappend boxes -blackbox $module
  }
}

read_rtl -top $top -define SYNTHESIS=1 -ignore_assertions {*}$parameters {*}$boxes [list_files $file_list]
link_design $top
read_sdc $sdc_file

# The stages guide the equivalence check and leave the netlist as it is. Whole builds are not
# checked for equivalence, and SYNTH_STAGES=no leaves the stages out there to save memory.
if {[info exists ::env(SYNTH_STAGES)] && $::env(SYNTH_STAGES) eq "no"} {
  synthesize
} else {
  synthesize -stages $out_dir/stages
}
write_netlist $out_dir/$top.v

synth_report $top $out_dir $overrides
