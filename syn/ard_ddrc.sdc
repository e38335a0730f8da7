# Ardara-DDRC timing constraints, ASAP7 (times in ps)

# Define the controller clock at 575 MHz
create_clock -name clk -period 1739 [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Constrain data inputs and outputs against the clock
set core_inputs [remove_from_collection [all_inputs] [get_ports {clk rst_n}]]
set_input_delay -clock clk -max 600 $core_inputs
set_input_delay -clock clk -min 50 $core_inputs
set_output_delay -clock clk -max 600 [all_outputs]
set_output_delay -clock clk -min 50 [all_outputs]

# Release of the asynchronous reset passes a synchronizer first
set_input_delay -clock clk -max 600 [get_ports rst_n]
set_input_delay -clock clk -min 50 [get_ports rst_n]
