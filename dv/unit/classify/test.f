-f rtl/common.f
-f rtl/models.f
rtl/mvr_cl_region.sv
rtl/mvr_classify.sv
dv/unit/classify/tb_classify.sv
