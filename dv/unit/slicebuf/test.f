-f rtl/common.f
-f rtl/models.f
+incdir+dv/unit/slicebuf
rtl/mvr_sb_fill.sv
rtl/mvr_sb_plane.sv
rtl/mvr_sb_drop.sv
rtl/mvr_sb_issue.sv
rtl/mvr_sb_select.sv
rtl/mvr_slicebuf.sv
dv/unit/slicebuf/tb_slicebuf.sv
