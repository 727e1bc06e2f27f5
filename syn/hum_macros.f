rtl/common/hum_ram_1rw_tiles.sv
rtl/common/hum_ram_1r1w_tiles.sv
