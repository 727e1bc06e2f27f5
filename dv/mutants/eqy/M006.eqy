[gold]
read_slang -D SYNTHESIS @GOLD_RTL@ @GOLD@/dv/unit/host_sched/hum_hs_tb.sv --top hum_hs_tb
prep -auto-top -flatten
opt -full
opt_clean -purge

[gate]
read_slang -D SYNTHESIS @GATE_RTL@ @GATE@/dv/unit/host_sched/hum_hs_tb.sv --top hum_hs_tb
prep -auto-top -flatten
opt -full
opt_clean -purge

[strategy sby]
use sby
depth 5
