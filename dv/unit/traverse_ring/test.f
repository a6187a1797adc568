rtl/mvr_pkg.sv
rtl/mvr_fifo.sv
rtl/mvr_mul.sv
rtl/mvr_div.sv
rtl/mvr_tr_mac.sv
rtl/mvr_tr_quot.sv
rtl/mvr_tr_fit.sv
rtl/mvr_tr_setup.sv
rtl/mvr_tr_search.sv
rtl/mvr_tr_seq.sv
rtl/mvr_traverse.sv
dv/unit/traverse/tb_traverse.sv
dv/unit/traverse_ring/tb_traverse_ring.sv
