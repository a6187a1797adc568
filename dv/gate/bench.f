+incdir+dv/tb
+incdir+dv/tests
+incdir+dv/gate
dv/tb/mvr_tb_if.sv
dv/tb/mvr_tb_pkg.sv
dv/tests/mvr_top_tests.sv
dv/gate/tb_gate.sv
