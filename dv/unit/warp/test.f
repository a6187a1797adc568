-f rtl/common.f
-f rtl/models.f
rtl/mvr_wp_walk.sv
rtl/mvr_wp_fill.sv
rtl/mvr_wp_cache.sv
rtl/mvr_wp_filter.sv
rtl/mvr_wp_write.sv
rtl/mvr_warp.sv
dv/unit/frontend/fe_axi_mem.sv
dv/unit/warp/tb_warp.sv
