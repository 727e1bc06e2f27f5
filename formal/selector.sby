[tasks]
three
two
wide

[options]
mode prove
depth 8
timeout 1500

[engines]
smtbmc boolector

[script]
three: read_slang -D SYNTHESIS -D FORMAL -G N=5 -G KEY_W=6 -G SLICES=3 hum_pkg.sv hum_wfq_pkg.sv hum_ffs.sv hum_wfq_selector.sv hum_sel_check.sv hum_sel_formal.sv --top hum_sel_formal
wide: read_slang -D SYNTHESIS -D FORMAL -G N=9 -G KEY_W=8 -G SLICES=3 hum_pkg.sv hum_wfq_pkg.sv hum_ffs.sv hum_wfq_selector.sv hum_sel_check.sv hum_sel_formal.sv --top hum_sel_formal
two: read_slang -D SYNTHESIS -D FORMAL -G N=5 -G KEY_W=7 -G SLICES=2 hum_pkg.sv hum_wfq_pkg.sv hum_ffs.sv hum_wfq_selector.sv hum_sel_check.sv hum_sel_formal.sv --top hum_sel_formal
prep -top hum_sel_formal

[files]
rtl/pkg/hum_pkg.sv
rtl/core/hum_wfq_pkg.sv
rtl/common/hum_ffs.sv
rtl/core/hum_wfq_selector.sv
formal/hum_sel_check.sv
formal/hum_sel_formal.sv
