# ASAP7 libraries count time in ps
set clock_period 2500
set input_delay_max 750
set input_delay_min 50
set output_delay_max 750
set output_delay_min 25

create_clock -name clk -period $clock_period [get_ports clk]

# setup and hold before the tree, hold is lowered once the tree is built
set_clock_uncertainty 50 [all_clocks]

# data pins only, the clock and the reset pin get no port timing
set data_inputs [all_inputs]
foreach name {clk rst_n} {
  set index [lsearch $data_inputs [get_ports $name]]
  set data_inputs [lreplace $data_inputs $index $index]
}

# port timing
# The registers that launch the inputs and take the outputs sit on the same
# chip's tree as the block's own. The clock is ideal until the tree is built,
# and then syn/pnr/post_cts.tcl counts these delays from the clock arrival at
# a register of the block.
set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

# rst_n feeds only the reset synchronizer, whose first flops take it
# asynchronously and release it on the clock, so the pin itself is not timed.
# A unit's rst_n stands for that synchronizer's output, whose release is
# timed inside the top-level layout
set_false_path -from [get_ports rst_n]
