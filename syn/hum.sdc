# 360 MHz, in the picoseconds of the ASAP7 libraries
create_clock -name clk -period 2780 [get_ports clk]

# The reset is not buffered before placement, so its pins are left untimed.
set_false_path -from [get_ports rst_n]
