rtl/mvr_pkg.sv
rtl/mvr_fifo.sv
dv/unit/fifo/tb_fifo.sv
dv/tb/bind/mvr_fifo_check.sv
