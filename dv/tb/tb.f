-f rtl/mvr_top.f
-f rtl/models.f
dv/tb/bind/mvr_fifo_check.sv
dv/tb/bind/mvr_rr_arb_check.sv
dv/tb/bind/mvr_axi_shared_check.sv
dv/tb/bind/mvr_fe_recq_check.sv
dv/tb/bind/mvr_vf_rob_check.sv
dv/tb/bind/mvr_vf_bmp_check.sv
dv/tb/bind/mvr_vfetch_check.sv
dv/tb/bind/mvr_sb_issue_check.sv
dv/tb/bind/mvr_gr_store_check.sv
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
