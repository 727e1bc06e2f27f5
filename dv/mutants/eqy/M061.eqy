[gold]
read_slang -D SYNTHESIS @GOLD@/rtl/pkg/hum_pkg.sv @GOLD@/formal/hum_formal_pkg.sv @GOLD@/rtl/common/hum_ram_1r1w.sv @GOLD@/rtl/tx/hum_tx_fetch_sched_db.sv --top hum_tx_fetch_sched_db -G CFG=hum_formal_pkg::MUTANT_CFG
prep -auto-top -flatten
opt -full
opt_clean -purge

[gate]
read_slang -D SYNTHESIS @GATE@/rtl/pkg/hum_pkg.sv @GATE@/formal/hum_formal_pkg.sv @GATE@/rtl/common/hum_ram_1r1w.sv @GATE@/rtl/tx/hum_tx_fetch_sched_db.sv --top hum_tx_fetch_sched_db -G CFG=hum_formal_pkg::MUTANT_CFG
prep -auto-top -flatten
opt -full
opt_clean -purge

[strategy sby]
use sby
depth 5
