[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 13
cover: mode cover
cover: depth 13
timeout 1500

[engines]
smtbmc boolector

[script]
read_slang -D SYNTHESIS -D FORMAL hum_pkg.sv hum_formal_pkg.sv hum_ffs.sv hum_rr_arb.sv hum_fifo.sv hum_ram_1rw.sv hum_ram_1r1w.sv hum_qm_free_list.sv hum_qm_pd_store.sv hum_qm_tables.sv hum_qm_grant_search.sv hum_qm_grant_engine.sv hum_queue_mgr.sv hum_qm_check.sv hum_qm_formal.sv --top hum_qm_formal
prep -top hum_qm_formal
flatten
memory_map
opt -fast
splitnets -driver
opt_clean

[files]
rtl/pkg/hum_pkg.sv
formal/hum_formal_pkg.sv
rtl/common/hum_ffs.sv
rtl/common/hum_rr_arb.sv
rtl/common/hum_fifo.sv
rtl/common/hum_ram_1rw.sv
rtl/common/hum_ram_1r1w.sv
rtl/core/hum_qm_free_list.sv
rtl/core/hum_qm_pd_store.sv
rtl/core/hum_qm_tables.sv
rtl/core/hum_qm_grant_search.sv
rtl/core/hum_qm_grant_engine.sv
rtl/core/hum_queue_mgr.sv
formal/hum_qm_check.sv
formal/hum_qm_formal.sv
