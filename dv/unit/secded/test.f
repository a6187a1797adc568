rtl/mvr_pkg.sv
rtl/mvr_secded_enc.sv
rtl/mvr_secded_dec.sv
dv/unit/secded/tb_secded.sv
