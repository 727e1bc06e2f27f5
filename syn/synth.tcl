# Synthesis of one unit onto the ASAP7 RVT cells of the slow corner.
# Run from the repository root as: yosys -c syn/synth.tcl
# Environment: HUM_UNIT (module, with .tx for the TX instance), HUM_TOP (module), HUM_BUILD (small or large), HUM_OUT, HUM_LIBS (cell
# libraries, uncompressed), HUM_MACRO_LIBS.

yosys -import

set unit $::env(HUM_UNIT)
set top $::env(HUM_TOP)
set build $::env(HUM_BUILD)
set out $::env(HUM_OUT)
set libs $::env(HUM_LIBS)
set macro_libs $::env(HUM_MACRO_LIBS)
set period_ps 2777

# BUILD CONFIGURATION
# slang sets the struct parameter from the command line, so no wrapper is needed.
switch $build {
  small {set cfg hum_pkg::HUM_CFG_SMALL}
  large {set cfg hum_pkg::HUM_CFG_LARGE}
  default {error "unknown build $build"}
}
switch $unit {
  hum_wfq_selector {set override "SEL=hum_pkg::sel_cfg_rx($cfg)"}
  hum_cell_buffer {set override "CB=hum_pkg::cb_cfg_rx($cfg)"}
  hum_cell_buffer.tx {set override "CB=hum_pkg::cb_cfg_tx($cfg)"}
  hum_queue_mgr {set override "QM=hum_pkg::qm_cfg_rx($cfg)"}
  hum_queue_mgr.tx {set override "QM=hum_pkg::qm_cfg_tx($cfg)"}
  hum_read_engine.tx {set override "CFG=hum_pkg::cfg_tx_view($cfg)"}
  default {set override "CFG=$cfg"}
}

# READ
foreach lib $macro_libs {
  yosys read_liberty -lib $lib
}
yosys read_slang -D HUM_RAM_MACROS -f rtl/hum.f -f syn/hum_macros.f \
  --top $top -G $override
yosys hierarchy -check -top $top

# GENERIC SYNTHESIS
# These are the steps of synth -flatten -booth -noabc without its two early
# check passes. On the unflattened port scheduler of the large build those
# checks alone ran for over 20 minutes, so the design is checked once, after
# mapping.
yosys proc
yosys flatten
yosys opt_expr
yosys opt_clean
yosys opt -nodffe -nosdff
yosys fsm
yosys opt
yosys wreduce
yosys peepopt
yosys opt_clean
yosys booth
yosys alumacc
yosys share
yosys opt
yosys memory -nomap
yosys opt_clean
yosys synth -top $top -noabc -run fine:check
yosys opt_clean -purge
yosys check -assert

# TECHNOLOGY MAPPING
# Cells the ASAP7 flow never places are kept out of the mapping.
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
set liberty_args {}
foreach lib $libs {
  lappend liberty_args -liberty $lib
}
# Registers take the names of the signals they hold.
yosys rename -wire -suffix _reg t:*DFF*
yosys dfflibmap {*}$liberty_args {*}$dont_use
yosys opt -purge
yosys abc {*}$liberty_args {*}$dont_use -D $period_ps \
  -constr $::env(HUM_ABC_CONSTR)
yosys setundef -zero
yosys hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
yosys opt_clean -purge

# REPORTS AND NETLIST
yosys tee -o $out/stat.txt stat {*}$liberty_args
yosys write_verilog -noattr -noexpr -nohex -nodec $out/netlist.v
