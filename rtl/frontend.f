-f rtl/common.f
rtl/mvr_fe_ring.sv
rtl/mvr_fe_check.sv
rtl/mvr_fe_lutdma.sv
rtl/mvr_fe_recq.sv
rtl/mvr_frontend.sv
rtl/mvr_warp.sv
