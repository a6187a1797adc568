-f rtl/common.f
-f rtl/models.f
rtl/mvr_fe_ring.sv
rtl/mvr_fe_check.sv
rtl/mvr_fe_lutdma.sv
rtl/mvr_fe_recq.sv
rtl/mvr_frontend.sv
rtl/mvr_axi_shared.sv
dv/tb/bind/mvr_fifo_check.sv
dv/tb/bind/mvr_rr_arb_check.sv
dv/tb/bind/mvr_axi_shared_check.sv
dv/tb/bind/mvr_fe_recq_check.sv
dv/unit/frontend/fe_axi_mem.sv
dv/unit/frontend/fe_shared_lut.sv
dv/unit/frontend/tb_frontend.sv
