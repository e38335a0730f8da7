# Ardara-DDRC unit constraints for layout, ASAP7 (times in ps)

# Controller clock at 575 MHz
# A unit of logic alone with no clock pin (ard_sch_any2) is timed from a virtual clock of the same period.
if {[llength [get_ports -quiet clk]] > 0} {
  create_clock -name clk -period 1739 [get_ports clk]
} else {
  create_clock -name clk -period 1739
}

# Leave room for jitter on setup. Hold compares one edge with itself, so it keeps only a margin for
# the skew between this unit's tree and a neighbour's.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

set unit_inputs [delete_from_list [all_inputs] [get_ports -quiet clk]]
set unit_outputs [all_outputs]

# Count port delays from the clock at one of the unit's own registers, because the neighbouring
# units hang on the same tree and launch and capture that much after the ideal edge. Timed from the
# ideal edge, every input register would show a hold miss the size of the tree's insertion delay.
set leaf_clock_pin [lindex [all_registers -clock_pins] 0]
set reference {}
if {$leaf_clock_pin ne ""} {
  set reference [list -reference_pin $leaf_clock_pin]
}

# Unit inputs
# max: a neighbouring unit's register and logic take about 500 ps before the wire to this unit
set_input_delay -clock clk -max 500 {*}$reference $unit_inputs
# min: a neighbouring register right at the pin
set_input_delay -clock clk -min 30 {*}$reference $unit_inputs

# Unit outputs
# max: the receiving unit keeps about 500 ps of logic ahead of its register
set_output_delay -clock clk -max 500 {*}$reference $unit_outputs
# min: the receiving register at the pin, with its own hold time only
set_output_delay -clock clk -min 10 {*}$reference $unit_outputs
