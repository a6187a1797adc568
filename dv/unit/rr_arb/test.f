rtl/mvr_pkg.sv
rtl/mvr_rr_arb.sv
dv/unit/rr_arb/tb_rr_arb.sv
dv/tb/bind/mvr_rr_arb_check.sv
