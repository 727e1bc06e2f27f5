# 360 MHz is 2,777.8 ps, rounded down to the whole picoseconds of the ASAP7
# libraries.
set period 2777
create_clock -name clk -period $period [get_ports clk]

# PORT BUDGETS
# A unit port meets a neighbouring unit in the same clock domain, so each side
# gets 30% of the period for its logic behind the port and the wires between
# keep the rest. The minimum delays stand for the fastest neighbour, a flop
# output at the fast corner on the way in and a flop hold on the way out.
set inputs [all_inputs -no_clocks]
set io_max [expr {0.3 * $period}]
set in_min 20
set out_min -20

set_input_delay -clock clk -max $io_max $inputs
set_input_delay -clock clk -min $in_min $inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R $inputs
set_load 1.0 [all_outputs]
