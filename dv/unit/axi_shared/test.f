rtl/mvr_pkg.sv
rtl/mvr_fifo.sv
rtl/mvr_rr_arb.sv
rtl/mvr_axi_shared.sv
dv/tb/bind/mvr_fifo_check.sv
dv/tb/bind/mvr_rr_arb_check.sv
dv/tb/bind/mvr_axi_shared_check.sv
dv/unit/axi_shared/shared_tb_pkg.sv
dv/unit/axi_shared/shared_client.sv
dv/unit/axi_shared/shared_memory.sv
dv/unit/axi_shared/tb_axi_shared.sv
