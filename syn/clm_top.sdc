# Clematis-dToF constraints, ASAP7 (times in ps, loads in fF)

# The same file serves synthesis and layout of clm_top and of every unit
# run on its own. Ports are found by query, so only the clock port name is
# fixed.

set clock_port i_clk
set clock_period 2604.0

# Clock
create_clock -name clk -period $clock_period [get_ports $clock_port]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]
set_clock_transition 20 [get_clocks clk]

# Port budgets
# These are our assumption of the integration, because the blocks around
# clm_top are not known yet. We take every port to meet a register of the
# neighbouring block on the same clock tree, with a fifth of the period
# spent on that side. The minimum input delay is a clock-to-output time of
# the fastest register there, and the minimum output delay models its
# 20 ps hold time.
set data_inputs [delete_from_list [all_inputs] [get_ports $clock_port]]
set input_max [expr {0.2 * $clock_period}]
set input_min 50
set output_max [expr {0.2 * $clock_period}]
set output_min -20

set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Resets
# Every reset is synchronous and reaches its registers at the data pins,
# so the reset pin is timed like any other input. Synthesis builds the
# tree behind the last reset stage from inverters, which global placement
# keeps, so the reset is buffered before placement and needs no exception.

# Drive and load
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4.0 [all_outputs]
