# port budgets of a unit inside frs_top

# Every port gets 40% of the period outside the unit. The budgets of two
# joined units overlap, because an even split would leave nothing for the
# paths that pass straight through a unit.
set unit_period [get_property [get_clocks clk] period]
set unit_outside [expr {0.4 * $unit_period}]
set unit_inputs [delete_from_list [all_inputs] [get_ports clk]]

set_input_delay -clock clk -max $unit_outside $unit_inputs
set_input_delay -clock clk -min 0 $unit_inputs
set_output_delay -clock clk -max $unit_outside [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $unit_inputs
set_load 2.0 [all_outputs]
