# Ardara-DDRC unit constraints for layout, ASAP7 (times in ps)

# Controller clock at 575 MHz
create_clock -name clk -period 1739 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

set unit_inputs [delete_from_list [all_inputs] [get_ports clk]]
set unit_outputs [all_outputs]

# Unit inputs
# max: a neighbouring unit's register and logic take about 500 ps before the wire to this unit
set_input_delay -clock clk -max 500 $unit_inputs
# min: a neighbouring register right at the pin
set_input_delay -clock clk -min 30 $unit_inputs

# Unit outputs
# max: the receiving unit keeps about 500 ps of logic ahead of its register
set_output_delay -clock clk -max 500 $unit_outputs
# min: the receiving register at the pin, with its own hold time only
set_output_delay -clock clk -min 10 $unit_outputs
