-f rtl/common.f
rtl/mvr_regs.sv
rtl/mvr_ras.sv
rtl/mvr_axi_shared.sv
