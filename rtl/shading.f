-f rtl/common.f
rtl/mvr_cl_region.sv
rtl/mvr_classify.sv
rtl/mvr_il_light.sv
rtl/mvr_illum.sv
rtl/mvr_co_bhash.sv
rtl/mvr_co_bsign.sv
rtl/mvr_co_blend.sv
rtl/mvr_co_opaque.sv
rtl/mvr_co_lane.sv
rtl/mvr_co_strips.sv
rtl/mvr_co_clear.sv
rtl/mvr_co_drain.sv
rtl/mvr_co_load.sv
rtl/mvr_co_bounds.sv
rtl/mvr_co_flag_port.sv
rtl/mvr_co_needmap.sv
rtl/mvr_co_ahead.sv
rtl/mvr_composite.sv
