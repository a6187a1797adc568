rtl/mvr_pkg.sv
rtl/mvr_div_pipe.sv
dv/unit/div_pipe/tb_div_pipe.sv
