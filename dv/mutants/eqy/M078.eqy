[gold]
read_slang -D SYNTHESIS @GOLD@/rtl/pkg/hum_pkg.sv @GOLD@/rtl/common/hum_ram_1r1w.sv @GOLD@/rtl/stats/hum_stats_pkg.sv @GOLD@/rtl/stats/hum_stats_rmw.sv @GOLD@/rtl/stats/hum_stats.sv @GOLD@/dv/unit/stats/hum_stats_small.sv --top hum_stats_small
prep -auto-top -flatten
memory -nomap
opt -full
opt_clean -purge

[gate]
read_slang -D SYNTHESIS @GATE@/rtl/pkg/hum_pkg.sv @GATE@/rtl/common/hum_ram_1r1w.sv @GATE@/rtl/stats/hum_stats_pkg.sv @GATE@/rtl/stats/hum_stats_rmw.sv @GATE@/rtl/stats/hum_stats.sv @GATE@/dv/unit/stats/hum_stats_small.sv --top hum_stats_small
prep -auto-top -flatten
memory -nomap
opt -full
opt_clean -purge

[strategy sby]
use sby
depth 5
