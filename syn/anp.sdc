# ASAP7 libraries count time in ps
set clock_period 2500
set input_delay_max 750
set input_delay_min 50
set output_delay_max 750
set output_delay_min 25

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set clock_index [lsearch [all_inputs] [get_ports clk]]
set data_inputs [lreplace [all_inputs] $clock_index $clock_index]

# port timing
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# rst_n feeds only the reset synchronizer, whose first flops take it
# asynchronously and release it on the clock, so the pin itself is not timed
set_false_path -from [get_ports rst_n]
