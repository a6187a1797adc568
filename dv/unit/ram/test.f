rtl/mvr_pkg.sv
rtl/mvr_secded_enc.sv
rtl/mvr_secded_dec.sv
rtl/mvr_ram_flops.sv
rtl/mvr_ram_macro_sp.sv
rtl/mvr_ram_macro_dp.sv
rtl/mvr_ram_sp.sv
rtl/mvr_ram_dp.sv
-f rtl/models.f
dv/unit/ram/tb_ram.sv
