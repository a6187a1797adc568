-f rtl/common.f
rtl/mvr_fe_ring.sv
rtl/mvr_fe_check.sv
rtl/mvr_fe_lutdma.sv
rtl/mvr_fe_recq.sv
rtl/mvr_frontend.sv
rtl/mvr_wp_walk.sv
rtl/mvr_wp_fill.sv
rtl/mvr_wp_cache.sv
rtl/mvr_wp_filter.sv
rtl/mvr_wp_write.sv
rtl/mvr_warp.sv
