# Figures, worst setup slack and the path report of a synthesized or linked design

proc synth_report {top out_dir overrides} {
  report_cell_usage
  report_checks -path_count 5
  report_results > $out_dir/results.txt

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

  # Whole builds: worst path inside each unit, worst path between the units that meet at a
  # boundary, and every failing endpoint. Paths are asked for between the registers and macros
  # of each unit alone, not between all their cells, to keep the timer's memory down. A pair
  # that gives neither a path nor the word that none is found fails the run.
  set untimed {}
  set cut {}
  if {[info exists ::env(SYNTH_PATH_UNITS)] && [llength $::env(SYNTH_PATH_UNITS)] > 0} {
    set scope [expr {[info exists ::env(SYNTH_PATH_SCOPE)] ? $::env(SYNTH_PATH_SCOPE) : "u_npu.u_"}]
    set paths $out_dir/paths.txt
    set piece $out_dir/paths_pair.txt
    set handle [open $paths w]
    close $handle

    # Registers and macros by unit
    foreach unit $::env(SYNTH_PATH_UNITS) {
      set group($unit) {}
    }
    set ends [concat [all_registers -cells] [get_cells -quiet -filter "is_macro==true" *]]
    set glue {}
    foreach cell $ends {
      set name [get_full_name $cell]
      set owner ""
      foreach unit $::env(SYNTH_PATH_UNITS) {
        if {[string first "${scope}${unit}." $name] == 0} {
          set owner $unit
          break
        }
      }
      if {$owner eq ""} {
        lappend glue $cell
      } else {
        lappend group($owner) $cell
      }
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
      if {[llength $group($from)] == 0 || [llength $group($to)] == 0} {
        puts $handle "no cells"
        close $handle
        lappend untimed "$from:$to"
        continue
      }
      close $handle
      file delete -force $piece
      report_checks -from $group($from) -to $group($to) -path_count 1 -format end > $piece
      set text ""
      if {[file exists $piece]} {
        set handle [open $piece]
        set text [read $handle]
        close $handle
      }
      set handle [open $paths a]
      puts -nonewline $handle $text
      close $handle
      if {![regexp {slack -?[0-9.]+|no path is found} $text]} {
        lappend untimed "$from:$to"
      }
    }

    # With SYNTH_PATH_CROSSING=yes, every failing path into each unit from the registers and
    # macros of the other units and of the top-level logic ("top"), and from the units into
    # the top-level logic. The worst path to an endpoint often starts inside its own unit, so
    # the list of failing endpoints alone can hide a failing path across the boundary. A list
    # that reaches SYNTH_CROSSING_LIMIT endpoints fails the run, since it may be cut short.
    if {[info exists ::env(SYNTH_PATH_CROSSING)] && $::env(SYNTH_PATH_CROSSING) eq "yes"} {
      set limit [expr {[info exists ::env(SYNTH_CROSSING_LIMIT)] ? $::env(SYNTH_CROSSING_LIMIT) : 20000}]
      set group(top) $glue
      set sides [concat $::env(SYNTH_PATH_UNITS) top]
      foreach to $sides {
        set sources {}
        foreach from $sides {
          if {$from ne $to} {
            lappend sources {*}$group($from)
          }
        }
        set handle [open $paths a]
        puts $handle "crossing into $to"
        if {[llength $sources] == 0 || [llength $group($to)] == 0} {
          puts $handle "no cells"
          close $handle
          continue
        }
        close $handle
        file delete -force $piece
        report_checks -from $sources -to $group($to) -slack_max 0 -group_path_count $limit \
          -format end > $piece
        set text ""
        if {[file exists $piece]} {
          set handle [open $piece]
          set text [read $handle]
          close $handle
        }
        set handle [open $paths a]
        puts -nonewline $handle $text
        close $handle
        if {![regexp {slack -?[0-9.]+|no path is found} $text]} {
          lappend untimed "crossing:$to"
        } elseif {[regexp -all {(?n)^Endpoint } $text] >= $limit} {
          lappend cut $to
        }
      }
    }

    file delete -force $piece
    set handle [open $paths a]
    puts $handle "failing"
    close $handle
    report_checks -group_path_count 2000 -slack_max 0 -format end >> $paths
    if {[llength $untimed] > 0} {
      set handle [open $paths a]
      puts $handle "untimed $untimed"
      close $handle
      puts "$top: paths not timed between $untimed"
    }
    if {[llength $cut] > 0} {
      set handle [open $paths a]
      puts $handle "cut $cut"
      close $handle
      puts "$top: crossing paths cut at $limit endpoints into $cut"
    }
  }

  # Worst path into each group of pins named by a pattern in SYNTH_REPORT_TO, for endpoints that
  # are watched beyond the worst path. A pattern that matches no pin or no timed path fails the
  # run.
  set unmatched {}
  if {[info exists ::env(SYNTH_REPORT_TO)] && [llength $::env(SYNTH_REPORT_TO)] > 0} {
    set endpoints $out_dir/endpoints.txt
    set handle [open $endpoints w]
    close $handle
    foreach pattern $::env(SYNTH_REPORT_TO) {
      set pins [get_pins -quiet $pattern]
      set handle [open $endpoints a]
      puts $handle "pins $pattern [llength $pins]"
      close $handle
      if {[llength $pins] == 0} {
        lappend unmatched $pattern
        continue
      }
      set piece $out_dir/endpoints_group.txt
      file delete -force $piece
      report_checks -to $pins -path_count 1 > $piece
      set text ""
      if {[file exists $piece]} {
        set handle [open $piece]
        set text [read $handle]
        close $handle
        file delete -force $piece
      }
      set handle [open $endpoints a]
      puts -nonewline $handle $text
      close $handle
      if {![regexp {slack -?[0-9.]+} $text]} {
        lappend unmatched $pattern
      }
    }
    if {[llength $unmatched] > 0} {
      puts "$top: no timed path into $unmatched"
    }
  }

  puts "$top worst setup slack [format %.1f $slack] ps $verdict"
  if {$slack < 0 || [llength $untimed] > 0 || [llength $cut] > 0 || [llength $unmatched] > 0} {
    exit 1
  }
}
