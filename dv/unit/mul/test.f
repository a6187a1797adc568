rtl/mvr_pkg.sv
rtl/mvr_mul.sv
dv/unit/mul/tb_mul.sv
