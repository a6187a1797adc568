-f rtl/common.f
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
