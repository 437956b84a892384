# =============================================================================
# constraints.sdc : 425 MHz clock and port delays
# =============================================================================

# Clock
create_clock -name clk -period 2353 [get_ports clk]

# Before placement, 235 ps (10% of the period) of every setup path is held
# back for wire delay and clock skew. Synthesis trades any slack it is given
# for area, so the margin must be asked for here to be kept.
set_clock_uncertainty -setup 235 [get_clocks clk]

# Ports
# Data pins only: the reset is unbuffered until placement.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  -max 400 -clock clk $data_inputs
set_input_delay  -min 50  -clock clk $data_inputs
set_output_delay -max 400 -clock clk [all_outputs]
set_output_delay -min 50  -clock clk [all_outputs]
