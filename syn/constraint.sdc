# Clock and port constraints

set clk_name core_clock
set clk_port_name i_clk
set clk_period 3125

create_clock -name $clk_name -period $clk_period [get_ports $clk_port_name]

# Port delays as fractions of the period
# Every interface faces a register in the neighbouring block, so 30% of the
# cycle is left outside for its clock-to-output and wiring at the slow corner.
# The minimum input delay is the fastest clock-to-output of that register, so
# hold is checked at the input registers. The minimum output delay is negative
# to cover the hold time of the receiving register.
set input_max_fraction 0.30
set input_min_fraction 0.05
set output_max_fraction 0.30
set output_min_fraction -0.02

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay -max [expr {$clk_period * $input_max_fraction}] -clock $clk_name $data_inputs
set_input_delay -min [expr {$clk_period * $input_min_fraction}] -clock $clk_name $data_inputs
set_output_delay -max [expr {$clk_period * $output_max_fraction}] -clock $clk_name $data_outputs
set_output_delay -min [expr {$clk_period * $output_min_fraction}] -clock $clk_name $data_outputs
