rtl/mvr_pkg.sv
rtl/mvr_skid.sv
dv/unit/skid/tb_skid.sv
