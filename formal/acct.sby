[tasks]
funcs counters
pools counters
ports counters
pairs counters
depth bounded
cover bounded

[options]
counters: mode prove
counters: depth 3
depth: mode bmc
depth: depth 16
cover: mode cover
cover: depth 16
timeout 1500

[engines]
smtbmc boolector

[script]
funcs: read_slang -D SYNTHESIS -D FORMAL -G CHECK_POOLS=0 -G CHECK_PORTS=0 -G CHECK_PAIRS=0 -G CHECK_DEPTH=0 hum_pkg.sv hum_formal_pkg.sv hum_ram_1r1w.sv hum_acct.sv hum_acct_check.sv hum_acct_formal.sv --top hum_acct_formal
pools: read_slang -D SYNTHESIS -D FORMAL -G CHECK_FUNCS=0 -G CHECK_PORTS=0 -G CHECK_PAIRS=0 -G CHECK_DEPTH=0 hum_pkg.sv hum_formal_pkg.sv hum_ram_1r1w.sv hum_acct.sv hum_acct_check.sv hum_acct_formal.sv --top hum_acct_formal
ports: read_slang -D SYNTHESIS -D FORMAL -G CHECK_FUNCS=0 -G CHECK_POOLS=0 -G CHECK_PAIRS=0 -G CHECK_DEPTH=0 hum_pkg.sv hum_formal_pkg.sv hum_ram_1r1w.sv hum_acct.sv hum_acct_check.sv hum_acct_formal.sv --top hum_acct_formal
pairs: read_slang -D SYNTHESIS -D FORMAL -G CHECK_FUNCS=0 -G CHECK_POOLS=0 -G CHECK_PORTS=0 -G CHECK_DEPTH=0 hum_pkg.sv hum_formal_pkg.sv hum_ram_1r1w.sv hum_acct.sv hum_acct_check.sv hum_acct_formal.sv --top hum_acct_formal
bounded: read_slang -D SYNTHESIS -D FORMAL -G CHECK_FUNCS=0 -G CHECK_POOLS=0 -G CHECK_PORTS=0 -G CHECK_PAIRS=0 hum_pkg.sv hum_formal_pkg.sv hum_ram_1r1w.sv hum_acct.sv hum_acct_check.sv hum_acct_formal.sv --top hum_acct_formal
prep -top hum_acct_formal

[files]
rtl/pkg/hum_pkg.sv
formal/hum_formal_pkg.sv
rtl/common/hum_ram_1r1w.sv
rtl/core/hum_acct.sv
formal/hum_acct_check.sv
formal/hum_acct_formal.sv
