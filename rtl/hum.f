rtl/pkg/hum_pkg.sv
rtl/common/hum_ffs.sv
rtl/common/hum_rr_arb.sv
rtl/common/hum_fifo.sv
rtl/common/hum_ram_1rw.sv
rtl/common/hum_ram_1r1w.sv
rtl/top/hum_top.sv
