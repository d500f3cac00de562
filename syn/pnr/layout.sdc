# Layout constraints of one unit at 400 MHz, times in picoseconds
set clock_period 2500
set io_latency 400
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# The flops beyond our ports hang on the same clock tree as the flops inside.
# We time the ports against a virtual clock whose source latency stands for
# that tree, so that the router does not pad every input for hold against a
# neighbour it assumes has no tree. Only a source latency outlasts the clock
# tree step. The ideal latency on clk keeps the budgets before it the same.
create_clock -name clk_io -period $clock_period
set_clock_latency -source $io_latency [get_clocks clk_io]
set_clock_latency $io_latency [get_clocks clk]

# Every port but the clock, rst_n included
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk_io $data_inputs
set_input_delay -min $input_delay_min -clock clk_io $data_inputs
set_output_delay -max $output_delay_max -clock clk_io [all_outputs]
set_output_delay -min $output_delay_min -clock clk_io [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
