# Layout constraints of one unit at 400 MHz, times in picoseconds
set clock_period 2500
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# The flops beyond our ports hang on the same clock tree as the flops inside,
# so every port delay counts from the clock's arrival at one of our own flops
# (the first by name). After the tree that is the propagated arrival at each
# corner. A fixed source latency on a virtual clock fits one corner only, and
# the tree is built to wait for it.
set flops {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {[string match DFF* [get_property [get_cells -of_objects $pin] ref_name]]} {
    lappend flops [list [get_full_name $pin] $pin]
  }
}
set reference_pin [lindex [lsort -dictionary -index 0 $flops] 0 1]
if {$reference_pin eq {}} {
  error "layout.sdc: no flop to count the port delays from"
}

# Every port but the clock, rst_n included
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk -reference_pin $reference_pin $data_inputs
set_input_delay -min $input_delay_min -clock clk -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $reference_pin [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
