# Clematis-dToF constraints, ASAP7 (times in ps, loads in fF)

# The same file serves clm_top and every unit run on its own. Ports are
# found by query, so only the clock port name is fixed.

set clock_port i_clk
set clock_period 2604.0

# Clock
create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]
set_clock_transition 20 [get_clocks clk]

# Port budgets
# Every port meets a register of the neighbouring block, which takes a
# fifth of the period on its side. The minimum values keep a small hold
# margin at the inputs and model a 20 ps hold time at the outputs.
set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set input_max [expr {0.2 * $clock_period}]
set input_min 50
set output_max [expr {0.2 * $clock_period}]
set output_min -20

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
