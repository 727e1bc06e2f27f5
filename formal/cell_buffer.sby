[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 19
cover: mode cover
cover: depth 19
timeout 1500

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL hum_pkg.sv hum_formal_pkg.sv hum_ffs.sv hum_rr_arb.sv hum_fifo.sv hum_ram_1rw.sv hum_ram_1r1w.sv hum_cb_copy_count.sv hum_cb_link_bank.sv hum_cb_reclaim.sv hum_cell_buffer.sv hum_cb_check.sv hum_cb_formal.sv --top hum_cb_formal
prep -top hum_cb_formal
flatten
opt_clean

[files]
rtl/pkg/hum_pkg.sv
formal/hum_formal_pkg.sv
rtl/common/hum_ffs.sv
rtl/common/hum_rr_arb.sv
rtl/common/hum_fifo.sv
rtl/common/hum_ram_1rw.sv
rtl/common/hum_ram_1r1w.sv
rtl/core/hum_cb_copy_count.sv
rtl/core/hum_cb_link_bank.sv
rtl/core/hum_cb_reclaim.sv
rtl/core/hum_cell_buffer.sv
formal/hum_cb_check.sv
formal/hum_cb_formal.sv
