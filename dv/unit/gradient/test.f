rtl/mvr_pkg.sv
rtl/mvr_mul.sv
rtl/mvr_sqrt.sv
rtl/mvr_div_pipe.sv
rtl/mvr_gr_delay.sv
rtl/mvr_gr_lane.sv
dv/unit/gradient/tb_gradient.sv
