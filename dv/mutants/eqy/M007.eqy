[gold]
read_slang -D SYNTHESIS @GOLD_RTL@ --top hum_rx_sched_rows -G CFG=hum_pkg::HUM_CFG_SMALL
prep -auto-top -flatten
opt -full
opt_clean -purge

[gate]
read_slang -D SYNTHESIS @GATE_RTL@ --top hum_rx_sched_rows -G CFG=hum_pkg::HUM_CFG_SMALL
prep -auto-top -flatten
opt -full
opt_clean -purge

[strategy sby]
use sby
depth 5
