rtl/mvr_pkg.sv
rtl/mvr_div.sv
dv/unit/div/tb_div.sv
