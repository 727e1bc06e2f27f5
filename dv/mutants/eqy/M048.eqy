[gold]
read_slang -D SYNTHESIS @GOLD@/rtl/pkg/hum_pkg.sv @GOLD@/formal/hum_formal_pkg.sv @GOLD@/rtl/rx/hum_rx_rep_reserve.sv --top hum_rx_rep_reserve -G CFG=hum_formal_pkg::FORMAL_CFG
prep -auto-top -flatten
opt -full
opt_clean -purge

[gate]
read_slang -D SYNTHESIS @GATE@/rtl/pkg/hum_pkg.sv @GATE@/formal/hum_formal_pkg.sv @GATE@/rtl/rx/hum_rx_rep_reserve.sv --top hum_rx_rep_reserve -G CFG=hum_formal_pkg::FORMAL_CFG
prep -auto-top -flatten
opt -full
opt_clean -purge

[strategy sby]
use sby
depth 5
