rtl/mvr_pkg.sv
rtl/mvr_crc32.sv
rtl/mvr_warp.sv
dv/unit/frontend/fe_axi_mem.sv
dv/unit/warp/tb_warp.sv
