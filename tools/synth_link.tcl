# Timing of a build linked from the netlist of its top-level logic and those of its units
# Words: top, output folder, constraints, top netlist, file of unit netlists, threads,
# Liberty files (macros last)
lassign $argv top out_dir sdc_file top_netlist unit_list threads
set libs [lrange $argv 6 end]

source [file join [file dirname [info script]] synth_report.tcl]

set_thread_count $threads
foreach lib $libs {
  read_liberty $lib
}

# The top's netlist gives its units the parameters of the build, which their own netlists have
# already taken, so a copy without them is linked.
set handle [open $top_netlist]
set text [read $handle]
close $handle
regsub -all {\s#\((\s*\.[A-Za-z_0-9]+\([^()]*\),?)+\s*\)} $text {} text
set linked_top $out_dir/top_linked.v
set handle [open $linked_top w]
puts -nonewline $handle $text
close $handle

set netlists [list $linked_top]
set handle [open $unit_list]
foreach line [split [read $handle] "\n"] {
  set line [string trim $line]
  if {$line ne ""} {
    lappend netlists $line
  }
}
close $handle

read_verilog {*}$netlists
link_design -as_written $top
read_sdc $sdc_file

# No clock tree is built yet, so the clock nets, gated ones included, are ideal as in synthesis.
set clock_nets [get_nets -quiet -of_objects [all_registers -clock_pins]]
set macro_clock_pins [get_pins -quiet -of_objects [get_cells -quiet -filter "is_macro==true" *] -filter "name==clk"]
lappend clock_nets {*}[get_nets -quiet -of_objects $macro_clock_pins]
lappend clock_nets {*}[get_nets -quiet -of_objects [get_ports clk]]
set_ideal_network $clock_nets

# The reset from the top's synchronizer reaches the units' reset pins on one unbuffered net
# (thousands of pins on one inverter), which only the layout buffers, so recovery checks are
# left out and data pins alone are timed, as before placement.
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}

synth_report $top $out_dir {}
