[gold]
read_slang -D SYNTHESIS @GOLD@/rtl/pkg/hum_pkg.sv @GOLD@/rtl/core/hum_wfq_pkg.sv @GOLD@/rtl/common/hum_ffs.sv @GOLD@/rtl/common/hum_ram_1r1w.sv @GOLD@/rtl/core/hum_wfq_selector.sv @GOLD@/rtl/rx/hum_rx_sched_pkg.sv @GOLD@/rtl/rx/hum_rx_sched_div.sv @GOLD@/rtl/rx/hum_rx_sched_wfq.sv @GOLD@/rtl/rx/hum_rx_sched_turn.sv @GOLD@/rtl/rx/hum_rx_host_sched.sv @GOLD@/dv/unit/host_sched/hum_hs_tb.sv --top hum_hs_tb
prep -auto-top -flatten
opt -full
opt_clean -purge

[gate]
read_slang -D SYNTHESIS @GATE@/rtl/pkg/hum_pkg.sv @GATE@/rtl/core/hum_wfq_pkg.sv @GATE@/rtl/common/hum_ffs.sv @GATE@/rtl/common/hum_ram_1r1w.sv @GATE@/rtl/core/hum_wfq_selector.sv @GATE@/rtl/rx/hum_rx_sched_pkg.sv @GATE@/rtl/rx/hum_rx_sched_div.sv @GATE@/rtl/rx/hum_rx_sched_wfq.sv @GATE@/rtl/rx/hum_rx_sched_turn.sv @GATE@/rtl/rx/hum_rx_host_sched.sv @GATE@/dv/unit/host_sched/hum_hs_tb.sv --top hum_hs_tb
prep -auto-top -flatten
opt -full
opt_clean -purge

[strategy sby]
use sby
depth 5
