# Local tone mapper timing constraints, times in picoseconds
set period 3000.0
create_clock -name clk -period $period [get_ports clk]
# Setup keeps 50 ps for jitter and on-chip variation. Hold is checked on a
# single edge, where jitter does not apply, and the propagated clock tree
# carries its own skew after clock tree synthesis, so hold keeps 20 ps for
# variation of the tree only.
set_clock_uncertainty -setup 50.0 [get_clocks clk]
set_clock_uncertainty -hold 20.0 [get_clocks clk]

# I/O budget: a fifth of the period is taken outside the block at most, and
# the hold-side minimum assumes a registered neighbour with a short clock-to-q.
set data_inputs [all_inputs -no_clocks]
set_input_delay  -max 600.0 -clock clk $data_inputs
set_input_delay  -min 50.0  -clock clk $data_inputs
set_output_delay -max 600.0 -clock clk [all_outputs]
set_output_delay -min 50.0  -clock clk [all_outputs]

# The reset input only feeds the two-flop synchronizer's asynchronous clears,
# so it has no timing relation to the clock.
set_false_path -from [get_ports rst_n]

set_load 2.0 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
