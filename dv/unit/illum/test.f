-f rtl/common.f
-f rtl/models.f
rtl/mvr_il_light.sv
rtl/mvr_illum.sv
dv/unit/illum/tb_illum.sv
