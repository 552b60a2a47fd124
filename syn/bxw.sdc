# times in ps, loads in fF
set clock_period 3125

# Every port of the slice and of the sm l1 faces a port of the crossbar, the
# memory, the apb master or an sm on the same clock, so the maximum delays of
# the two sides of a boundary add up to the period. The driving side gets the
# short share, because a block output is meant to leave a register. A port
# that reaches another port without a register cannot meet this split and has
# to be registered.
set input_delay_max [expr {0.30 * $clock_period}]
set output_delay_max [expr {$clock_period - $input_delay_max}]

# The input minimum is the output minimum negated, so that the 20 ps of hold
# uncertainty stays free for the skew between blocks. Both sides take 20 ps,
# because nearly every block output leaves a register through the port buffer
# in less than 50 ps at the fast corner, while few input paths are that short.
set output_delay_min -20
set input_delay_min [expr {-$output_delay_min}]

# Layout sources this file a second time once the clock tree is built, with
# port_reference naming the clock pin of the block's register of median clock
# arrival. The clocks are then kept as the tree left them.
if {![info exists port_reference]} {
  create_clock -name clk_i -period $clock_period [get_ports clk_i]

  # Setup takes jitter and skew. A hold check launches and captures on one
  # edge, so jitter drops out, and 20 ps is kept for the skew between the tree
  # branches of two blocks, which the layout of one block does not see.
  set setup_uncertainty 60
  set hold_uncertainty 20
  set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk_i]
  set_clock_uncertainty -hold $hold_uncertainty [get_clocks clk_i]
}

# The crossbar, memory and apb sides sit on the same clock, and the flops that
# drive and receive the ports sit on the same tree as the block's own. Once the
# tree is built, every port delay therefore counts from the arrival of the
# clock at port_reference, which is the block's clock insertion at each corner.
# Before it, the clock is ideal and the delays count from its edge.
set inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set reference {}
if {[info exists port_reference]} {
  set reference [list -reference_pin $port_reference]
}
set_input_delay -max $input_delay_max -clock clk_i {*}$reference $inputs
set_input_delay -min $input_delay_min -clock clk_i {*}$reference $inputs
set_output_delay -max $output_delay_max -clock clk_i {*}$reference [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i {*}$reference [all_outputs]

set_driving_cell -lib_cell BUFx4_ASAP7_75t_R -pin Y $inputs
set_load 4 [all_outputs]

# rst_ni carries no exception. In the slice and in the sm l1 it reaches only
# the flops of the reset synchronizer, where the check costs nothing.
