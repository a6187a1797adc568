-f rtl/common.f
rtl/mvr_tr_mac.sv
rtl/mvr_tr_quot.sv
rtl/mvr_tr_fit.sv
rtl/mvr_tr_setup.sv
rtl/mvr_tr_search.sv
rtl/mvr_tr_seq.sv
rtl/mvr_traverse.sv
