-f rtl/common.f
-f rtl/models.f
rtl/mvr_fe_ring.sv
rtl/mvr_fe_check.sv
rtl/mvr_fe_lutdma.sv
rtl/mvr_fe_recq.sv
rtl/mvr_frontend.sv
rtl/mvr_axi_shared.sv
dv/unit/frontend/fe_axi_mem.sv
dv/unit/frontend/fe_shared_lut.sv
dv/unit/frontend/tb_frontend.sv
