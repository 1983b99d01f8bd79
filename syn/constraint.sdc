# ============================================================================
# constraint.sdc : 320 MHz clock and port delays
# ============================================================================

# ---- Clock ------------------------------------------------------------------
# ASAP7 libraries count time in picoseconds.
set clock_period 3125
create_clock -name core_clock -period $clock_period [get_ports clk]

# ---- Port delays ------------------------------------------------------------
# Neighbours sit on the same clock tree, so their flops see the clock when ours
# do. Every port delay is taken from the clock arrival at one of our own
# register clock pins, which carries the insertion delay of the built tree, at
# each corner, into both the minimum and the maximum values. Before the tree
# exists that arrival is the ideal clock edge.
set reference [lindex [all_registers -clock_pins] 0]
set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

# Inputs
# max: a neighbour's clock-to-output and logic take a quarter period
# min: a neighbour flop may drive the port directly, and an ASAP7 flop takes
#      about 29 ps from clock to output at the fast corner
set input_max [expr {0.25 * $clock_period}]
set input_min 20
set_input_delay -clock core_clock -reference_pin $reference -max $input_max $data_inputs
set_input_delay -clock core_clock -reference_pin $reference -min $input_min $data_inputs

# Outputs
# max: a neighbour's logic and setup take a fifth of the period
# min: a neighbour flop may capture the port directly, and an ASAP7 flop needs
#      about 11 ps of hold at the fast corner
set output_max [expr {0.20 * $clock_period}]
set output_min -15
set_output_delay -clock core_clock -reference_pin $reference -max $output_max $data_outputs
set_output_delay -clock core_clock -reference_pin $reference -min $output_min $data_outputs
