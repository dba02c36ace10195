set clk_period 2778
create_clock -name aclk -period $clk_period [get_ports aclk]

# inputs and outputs are registered at the boundary of every unit, so one
# fifth of the period is left for the wiring outside on each side
set io_max [expr $clk_period * 0.2]
set io_min 20
set data_inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock aclk $data_inputs
set_input_delay -min $io_min -clock aclk $data_inputs
set_output_delay -max $io_max -clock aclk [all_outputs]
set_output_delay -min $io_min -clock aclk [all_outputs]
