# The synthesized netlist as plain gates and flops for Verilator.
# Run as: yosys -c syn/pnr/gate_flat.tcl
# Environment: HUM_GATE_NETLIST, HUM_GATE_OUT, HUM_LIBS (cell libraries), HUM_MACRO_LIBS.

yosys -import

# CELLS AND MACROS
# Each cell becomes the function of its Liberty description, the one that STA times.
# The cell models in Verilog carry timing checks and a table primitive per flop, and
# Verilator ran out of memory on them at the size of the small build. The macros stay
# instances, for the behavioural views of syn/pnr/asap7_macros_sim.v.
foreach lib $::env(HUM_LIBS) {
  yosys read_liberty -ignore_miss_func $lib
}
foreach lib $::env(HUM_MACRO_LIBS) {
  yosys read_liberty -lib $lib
}

# NETLIST
yosys read_verilog $::env(HUM_GATE_NETLIST)
yosys hierarchy -check -top hum_top
yosys flatten
yosys opt_clean -purge
yosys stat
yosys write_verilog -noattr $::env(HUM_GATE_OUT)
