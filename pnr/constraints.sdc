# =============================================================================
# constraints.sdc : layout constraints over the synthesis ones
# =============================================================================

source $::env(PNR_SYNTH_SDC)

# Clock uncertainty
# Layout times the built clock tree and the extracted wires, so the 235 ps
# that synthesis holds back for them is replaced by the clock's own jitter.
set_clock_uncertainty -setup 50 [get_clocks clk]
set_clock_uncertainty -hold  20 [get_clocks clk]

# Reset port
# The reset tree is buffered from placement on, so rst_n is timed like the
# data pins.
set_input_delay -max 400 -clock clk [get_ports rst_n]
set_input_delay -min 50  -clock clk [get_ports rst_n]
