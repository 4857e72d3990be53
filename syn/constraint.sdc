set period 1667
create_clock -name clk -period $period [get_ports clk]

set inputs [all_inputs -no_clocks]
set outputs [all_outputs]

# inputs
# a neighbour launches from a flop, and its clock-to-q plus the wire across
# the die is budgeted at 30% of the period
set_input_delay -max 500 -clock clk $inputs
# half the clock-to-q of an ASAP7 flop at the fast corner, with no wire, so
# hold on input paths is checked with margin
set_input_delay -min 20 -clock clk $inputs

# outputs
# the receiver gets the same 30% for the wire and its own setup time
set_output_delay -max 500 -clock clk $outputs
# the receiver's flop hold time at the fast corner, with no wire in between
set_output_delay -min -20 -clock clk $outputs
