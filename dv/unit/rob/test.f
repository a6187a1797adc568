-f rtl/common.f
-f rtl/models.f
rtl/mvr_vf_rob.sv
dv/tb/bind/mvr_fifo_check.sv
dv/tb/bind/mvr_vf_rob_check.sv
dv/unit/rob/tb_rob.sv
