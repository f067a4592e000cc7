# Layout constraints for a unit harness (times in ps)

# Clock, as for the block
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Unit budget
# A unit port meets a register of the next unit, so each side gets 40% of the period.
set unit_budget [expr {0.4 * $clock_period}]
set unit_inputs [all_inputs -no_clocks]
set unit_outputs [all_outputs]
set_input_delay -clock clk -max $unit_budget $unit_inputs
set_input_delay -clock clk -min 50 $unit_inputs
set_output_delay -clock clk -max $unit_budget $unit_outputs
set_output_delay -clock clk -min -50 $unit_outputs
