# Verilog views of the ASAP7 cells from their Liberty functions, for the gate-level runs
# of the whole small build. Run as: yosys -c syn/pnr/gate_cells.tcl
# Environment: HUM_LIBS (cell libraries), HUM_GATE_CELLS (output).

yosys -import

# The cell models of the platform carry timing checks, and a table primitive and a dozen
# timing gates per flop. At the size of the small build Verilator ran out of memory on
# them, and Icarus took over 13 GB. These views hold only the function that STA times.
foreach lib $::env(HUM_LIBS) {
  yosys read_liberty -ignore_miss_func $lib
}
yosys opt_clean -purge
yosys write_verilog -noattr $::env(HUM_GATE_CELLS)
