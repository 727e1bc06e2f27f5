# Register-to-register setup timing of one synthesized unit at the slow corner,
# before and after fanout buffering.
# Run from the repository root as: openroad -no_init -no_splash -exit syn/sta.tcl
# Environment: HUM_TOP, HUM_OUT, HUM_LIBS, HUM_MACRO_LIBS, HUM_LEFS.

set unit $::env(HUM_TOP)
set out $::env(HUM_OUT)

# LIBRARIES AND NETLIST
foreach lef $::env(HUM_LEFS) {
  read_lef $lef
}
# The cell libraries come first, so the design is timed in picoseconds.
foreach lib [concat $::env(HUM_LIBS) $::env(HUM_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $out/netlist.v
link_design $unit

# link_design turns an unknown cell into a black box with a warning only.
set cells [get_cells *]
set refs [dict create]
foreach cell $cells {
  dict set refs [get_property $cell ref_name] [get_full_name $cell]
}
dict for {ref cell} $refs {
  if {[llength [get_lib_cells -quiet */$ref]] == 0} {
    error "cell $ref of $cell has no Liberty timing"
  }
}
set macros [get_cells -quiet -filter "ref_name =~ fake*" *]

# CONSTRAINTS
source syn/hum.sdc

# REPORTS
# Ports carry no delays, so only paths that start and end at a register or a RAM
# macro are timed.
proc timing_report {out tag} {
  set paths_shown 10
  set worst [find_timing_paths -path_delay max -group_path_count 1]
  if {[llength $worst] == 0} {
    error "no register-to-register path"
  }
  set failing [find_timing_paths -path_delay max -slack_max 0 \
                 -group_path_count 1000000 -endpoint_path_count 1]

  report_checks -path_delay max -group_path_count $paths_shown \
    -endpoint_path_count 1 -format json > $out/paths_$tag.json

  set rpt [open $out/timing_$tag.rpt w]
  puts $rpt "clock period [get_property [get_clocks clk] period] ps"
  close $rpt
  report_worst_slack -max -digits 1 >> $out/timing_$tag.rpt
  report_tns -max -digits 1 >> $out/timing_$tag.rpt
  report_checks -path_delay max -group_path_count $paths_shown \
    -endpoint_path_count 1 -format summary -digits 1 >> $out/timing_$tag.rpt
  report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
    -fields {fanout cap slew net} -digits 1 >> $out/timing_$tag.rpt

  return [list \
    wns_${tag}_ps [format %.1f [worst_slack -max]] \
    tns_${tag}_ps [format %.1f [total_negative_slack -max]] \
    failing_${tag} [llength $failing]]
}

set summary [list cells [llength $cells] macros [llength $macros]]
lappend summary {*}[timing_report $out raw]

# FANOUT BUFFERING
# abc buffers only inside the logic it maps and sees every output net as one
# light load, so a net that fans out to hundreds of RAM macro pins is left with
# one small driver. Gain buffering adds the trees that any layout flow would,
# with no wire load because nothing is placed. The synthesis buffers stay,
# because removing them first makes the largest units take over ten minutes.
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
repair_design -pre_placement
lappend summary cells_buffered [llength [get_cells *]]
lappend summary {*}[timing_report $out buffered]

set file [open $out/sta.txt w]
foreach {key value} $summary {
  puts $file "$key $value"
}
close $file
