[gold]
read_slang -D SYNTHESIS @GOLD@/rtl/pkg/hum_pkg.sv @GOLD@/rtl/common/hum_fifo.sv @GOLD@/rtl/common/hum_rr_arb.sv @GOLD@/rtl/common/hum_ffs.sv @GOLD@/formal/hum_formal_pkg.sv @GOLD@/rtl/core/hum_cb_reclaim.sv --top hum_cb_reclaim -G CB=hum_pkg::cb_cfg_rx(hum_formal_pkg::FORMAL_CFG)
prep -auto-top -flatten
opt -full
opt_clean -purge

[gate]
read_slang -D SYNTHESIS @GATE@/rtl/pkg/hum_pkg.sv @GATE@/rtl/common/hum_fifo.sv @GATE@/rtl/common/hum_rr_arb.sv @GATE@/rtl/common/hum_ffs.sv @GATE@/formal/hum_formal_pkg.sv @GATE@/rtl/core/hum_cb_reclaim.sv --top hum_cb_reclaim -G CB=hum_pkg::cb_cfg_rx(hum_formal_pkg::FORMAL_CFG)
prep -auto-top -flatten
opt -full
opt_clean -purge

[strategy sby]
use sby
depth 5
