rtl/mvr_pkg.sv
rtl/mvr_crc32.sv
dv/unit/crc32/tb_crc32.sv
