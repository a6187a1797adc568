-f rtl/common.f
-f rtl/models.f
+incdir+dv/unit/slicebuf
rtl/mvr_sb_fill.sv
rtl/mvr_sb_plane.sv
rtl/mvr_sb_drop.sv
rtl/mvr_sb_issue.sv
rtl/mvr_sb_select.sv
rtl/mvr_slicebuf.sv
rtl/mvr_ip_lerp.sv
rtl/mvr_interp.sv
rtl/mvr_gr_delay.sv
rtl/mvr_gr_lane.sv
rtl/mvr_gradient.sv
dv/tb/bind/mvr_gr_store_check.sv
dv/unit/gradient/gr_model_pkg.sv
dv/unit/gradient/gr_lane_check.sv
dv/unit/gradient/gr_path_check.sv
dv/unit/gradient/gr_report_check.sv
dv/unit/gradient/tb_gradient.sv
