rtl/mvr_pkg.sv
+incdir+dv/tb
dv/tb/mvr_tb_if.sv
dv/tb/mvr_tb_pkg.sv
dv/tests/mvr_top_tests.sv
dv/tests/mvr_tb_selfcheck.sv
dv/tests/tb_model_only.sv
