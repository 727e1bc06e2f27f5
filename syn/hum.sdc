# 360 MHz is 2,777.8 ps. The period is rounded down to whole picoseconds, the
# unit of the ASAP7 libraries.
create_clock -name clk -period 2777 [get_ports clk]

# The reset is not buffered before placement, so its pins are left untimed.
set_false_path -from [get_ports rst_n]
