rtl/mvr_pkg.sv
rtl/mvr_fifo.sv
rtl/mvr_rr_arb.sv
rtl/mvr_ras.sv
dv/unit/ras/tb_ras.sv
