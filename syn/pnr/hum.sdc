# 360 MHz is 2,777.8 ps, rounded down to the whole picoseconds of the ASAP7
# libraries. ORFS reads the period for abc from the first line that sets
# clk_period, so the name must stay.
set clk_period 2777
create_clock -name clk -period $clk_period [get_ports clk]

# CLOCK INSERTION DELAY
# The neighbouring units hang off the same clock tree, so their flops see the
# clock about as late as ours. Port delays are therefore taken from a virtual
# clock whose source latency is that insertion delay. Only a source latency
# survives on a virtual clock once the flow propagates every clock after CTS.
# Before CTS our own clock gets the late figure as an ideal network latency,
# which the propagated tree then replaces.
#
# Setup takes the late figure for a neighbour's launch and the early one for
# its capture, and hold the other way round. The early figure must not exceed
# the unit's own insertion delay at the fast corner, where a neighbour on one
# balanced tree launches soonest. HUM_IO_EARLY sets it per unit, and the check
# compares it with the tree the run built.
set insertion_late 450
set insertion_early $::env(HUM_IO_EARLY)
create_clock -name clk_io -period $clk_period
set_clock_latency -source -late $insertion_late [get_clocks clk_io]
set_clock_latency -source -early $insertion_early [get_clocks clk_io]
set_clock_latency $insertion_late [get_clocks clk]

# PORT BUDGETS
# A unit port meets a neighbouring unit in the same clock domain, so each side
# gets 30% of the period for its logic behind the port and the wires between
# keep the rest. The minimum delays stand for the fastest neighbour, a flop
# output at the fast corner on the way in and a flop hold on the way out.
set inputs [all_inputs -no_clocks]
set io_max [expr {0.3 * $clk_period}]
set in_min 20
set out_min -20

set_input_delay -clock clk_io -max $io_max $inputs
set_input_delay -clock clk_io -min $in_min $inputs
set_output_delay -clock clk_io -max $io_max [all_outputs]
set_output_delay -clock clk_io -min $out_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $inputs
set_load 1.0 [all_outputs]
