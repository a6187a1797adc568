-f rtl/mvr_top.f
-f rtl/models.f
+incdir+dv/tb
+incdir+dv/tests
dv/tb/mvr_tb_if.sv
dv/tb/mvr_tb_pkg.sv
dv/tb/mvr_tb_backdoor.sv
dv/tb/mvr_tb_perf.sv
dv/tb/mvr_tb_stages.sv
dv/tb/mvr_cover_points.sv
dv/tests/mvr_top_tests.sv
dv/tests/tb_top.sv
