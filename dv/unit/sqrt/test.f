rtl/mvr_pkg.sv
rtl/mvr_sqrt.sv
dv/unit/sqrt/tb_sqrt.sv
