rtl/mvr_pkg.sv
rtl/mvr_fifo.sv
rtl/mvr_skid.sv
rtl/mvr_rr_arb.sv
rtl/mvr_rsp_timer.sv
rtl/mvr_mul.sv
rtl/mvr_mul_parts.sv
rtl/mvr_div.sv
rtl/mvr_div_pipe.sv
rtl/mvr_sqrt.sv
rtl/mvr_crc32.sv
rtl/mvr_secded_enc.sv
rtl/mvr_secded_dec.sv
rtl/mvr_ram_flops.sv
rtl/mvr_ram_macro_sp.sv
rtl/mvr_ram_macro_dp.sv
rtl/mvr_ram_sp.sv
rtl/mvr_ram_dp.sv
