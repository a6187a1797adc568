-f rtl/common.f
rtl/mvr_tr_setup.sv
rtl/mvr_tr_seq.sv
rtl/mvr_traverse.sv
