# One 400 MHz clock, times in picoseconds as in the ASAP7 cell libraries
set clock_period 2500
set input_delay_max 500
set input_delay_min 50
set output_delay_max 500
set output_delay_min 50

create_clock -name clk -period $clock_period [get_ports clk]

# Every port but the clock, rst_n included, sees a neighbouring flop and a
# short wire. The minimum values keep hold checked at the ports.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
