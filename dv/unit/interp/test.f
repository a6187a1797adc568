rtl/mvr_pkg.sv
rtl/mvr_mul.sv
rtl/mvr_ip_lerp.sv
rtl/mvr_interp.sv
dv/unit/interp/tb_interp.sv
