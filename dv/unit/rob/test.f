-f rtl/common.f
-f rtl/models.f
rtl/mvr_vf_rob.sv
dv/unit/rob/tb_rob.sv
