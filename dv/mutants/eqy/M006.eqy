[gold]
read_slang -D SYNTHESIS @GOLD_RTL@ @GOLD@/formal/hum_formal_pkg.sv --top hum_rx_host_sched -G CFG=hum_formal_pkg::MUTANT_CFG --best-effort-hierarchy
blackbox hum_rx_sched_wfq* hum_rx_sched_turn*
hierarchy -top hum_rx_host_sched
prep -auto-top -flatten
opt -full
opt_clean -purge

[gate]
read_slang -D SYNTHESIS @GATE_RTL@ @GATE@/formal/hum_formal_pkg.sv --top hum_rx_host_sched -G CFG=hum_formal_pkg::MUTANT_CFG --best-effort-hierarchy
blackbox hum_rx_sched_wfq* hum_rx_sched_turn*
hierarchy -top hum_rx_host_sched
prep -auto-top -flatten
opt -full
opt_clean -purge

[strategy sby]
use sby
depth 5
