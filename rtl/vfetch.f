-f rtl/common.f
rtl/mvr_vf_opq.sv
rtl/mvr_vf_addr.sv
rtl/mvr_vf_bmp.sv
rtl/mvr_vf_rob.sv
rtl/mvr_vf_pack.sv
rtl/mvr_vfetch.sv
