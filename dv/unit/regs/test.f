rtl/mvr_pkg.sv
rtl/mvr_fifo.sv
rtl/mvr_rr_arb.sv
rtl/mvr_regs.sv
dv/unit/regs/tb_regs.sv
