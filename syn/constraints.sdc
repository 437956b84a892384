# =============================================================================
# constraints.sdc : 425 MHz clock and port delays
# =============================================================================

# Clock
create_clock -name clk -period 2353 [get_ports clk]

# Ports
# Data pins only: the reset is unbuffered until placement.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set_input_delay  -max 400 -clock clk $data_inputs
set_input_delay  -min 50  -clock clk $data_inputs
set_output_delay -max 400 -clock clk [all_outputs]
set_output_delay -min 50  -clock clk [all_outputs]
