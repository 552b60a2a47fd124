# times in ps, loads in fF
set clock_period 3125
set input_delay_max [expr {0.30 * $clock_period}]
set input_delay_min 50
set output_delay_max [expr {0.30 * $clock_period}]
set output_delay_min -20

create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty 60 [get_clocks clk_i]

# the crossbar, memory and apb sides sit on the same clock
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -max $input_delay_max -clock clk_i $inputs
set_input_delay -min $input_delay_min -clock clk_i $inputs
set_output_delay -max $output_delay_max -clock clk_i [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i [all_outputs]

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# rst_ni carries no exception, because one SDC serves the top and each unit.
# In a unit it is the output of the reset synchronizer, whose release has to
# meet recovery and removal like data. At the top it reaches only the
# synchronizer flops, where the check costs nothing.
