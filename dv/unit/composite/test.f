-f rtl/common.f
-f rtl/models.f
rtl/mvr_co_bhash.sv
rtl/mvr_co_bsign.sv
rtl/mvr_co_blend.sv
rtl/mvr_co_drain.sv
rtl/mvr_co_load.sv
rtl/mvr_co_opaque.sv
rtl/mvr_co_lane.sv
rtl/mvr_co_strips.sv
rtl/mvr_co_clear.sv
rtl/mvr_co_bounds.sv
rtl/mvr_co_flag_port.sv
rtl/mvr_co_needmap.sv
rtl/mvr_co_ahead.sv
rtl/mvr_composite.sv
dv/unit/composite/tb_composite.sv
