-f rtl/common.f
-f rtl/models.f
rtl/mvr_vf_opq.sv
rtl/mvr_vf_addr.sv
rtl/mvr_vf_bmp.sv
rtl/mvr_vf_rob.sv
rtl/mvr_vf_pack.sv
rtl/mvr_vfetch.sv
dv/tb/bind/mvr_fifo_check.sv
dv/tb/bind/mvr_vf_rob_check.sv
dv/tb/bind/mvr_vf_bmp_check.sv
dv/tb/bind/mvr_vfetch_check.sv
dv/unit/vfetch/vf_tb_pkg.sv
dv/unit/vfetch/vf_axi_mem.sv
dv/unit/vfetch/tb_vfetch.sv
