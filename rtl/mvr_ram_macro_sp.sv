// Single-port SRAM macro

module mvr_ram_macro_sp #(
    parameter int unsigned MACRO_DEPTH = 1024,
    parameter int unsigned MACRO_W = 64,
    localparam int unsigned ADDR_W = $clog2(MACRO_DEPTH)
) (
    input  logic               clk_i,
    input  logic               en_i,
    input  logic               we_i,
    input  logic [ ADDR_W-1:0] addr_i,
    input  logic [MACRO_W-1:0] wdata_i,
    output logic [MACRO_W-1:0] rdata_o
);

  // Pick the kit macro of this shape
  // Every branch is named g_macro, so the model is always at g_macro.u_sram.
  if (MACRO_DEPTH == 256 && MACRO_W == 32) begin : g_macro
    RM_IHPSG13_1P_256x32_c2_bm_bist u_sram (
        .A_CLK(clk_i),
        .A_MEN(en_i),
        .A_WEN(we_i),
        .A_REN(!we_i),
        .A_ADDR(addr_i),
        .A_DIN(wdata_i),
        .A_DLY(1'b1),
        .A_DOUT(rdata_o),
        .A_BM('1),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_W == 48) begin : g_macro
    RM_IHPSG13_1P_256x48_c2_bm_bist u_sram (
        .A_CLK(clk_i),
        .A_MEN(en_i),
        .A_WEN(we_i),
        .A_REN(!we_i),
        .A_ADDR(addr_i),
        .A_DIN(wdata_i),
        .A_DLY(1'b1),
        .A_DOUT(rdata_o),
        .A_BM('1),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else if (MACRO_DEPTH == 256 && MACRO_W == 64) begin : g_macro
    RM_IHPSG13_1P_256x64_c2_bm_bist u_sram (
        .A_CLK(clk_i),
        .A_MEN(en_i),
        .A_WEN(we_i),
        .A_REN(!we_i),
        .A_ADDR(addr_i),
        .A_DIN(wdata_i),
        .A_DLY(1'b1),
        .A_DOUT(rdata_o),
        .A_BM('1),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else if (MACRO_DEPTH == 512 && MACRO_W == 32) begin : g_macro
    RM_IHPSG13_1P_512x32_c2_bm_bist u_sram (
        .A_CLK(clk_i),
        .A_MEN(en_i),
        .A_WEN(we_i),
        .A_REN(!we_i),
        .A_ADDR(addr_i),
        .A_DIN(wdata_i),
        .A_DLY(1'b1),
        .A_DOUT(rdata_o),
        .A_BM('1),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else if (MACRO_DEPTH == 512 && MACRO_W == 64) begin : g_macro
    RM_IHPSG13_1P_512x64_c2_bm_bist u_sram (
        .A_CLK(clk_i),
        .A_MEN(en_i),
        .A_WEN(we_i),
        .A_REN(!we_i),
        .A_ADDR(addr_i),
        .A_DIN(wdata_i),
        .A_DLY(1'b1),
        .A_DOUT(rdata_o),
        .A_BM('1),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else if (MACRO_DEPTH == 1024 && MACRO_W == 32) begin : g_macro
    RM_IHPSG13_1P_1024x32_c2_bm_bist u_sram (
        .A_CLK(clk_i),
        .A_MEN(en_i),
        .A_WEN(we_i),
        .A_REN(!we_i),
        .A_ADDR(addr_i),
        .A_DIN(wdata_i),
        .A_DLY(1'b1),
        .A_DOUT(rdata_o),
        .A_BM('1),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else if (MACRO_DEPTH == 1024 && MACRO_W == 64) begin : g_macro
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_sram (
        .A_CLK(clk_i),
        .A_MEN(en_i),
        .A_WEN(we_i),
        .A_REN(!we_i),
        .A_ADDR(addr_i),
        .A_DIN(wdata_i),
        .A_DLY(1'b1),
        .A_DOUT(rdata_o),
        .A_BM('1),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else if (MACRO_DEPTH == 2048 && MACRO_W == 64) begin : g_macro
    RM_IHPSG13_1P_2048x64_c2_bm_bist u_sram (
        .A_CLK(clk_i),
        .A_MEN(en_i),
        .A_WEN(we_i),
        .A_REN(!we_i),
        .A_ADDR(addr_i),
        .A_DIN(wdata_i),
        .A_DLY(1'b1),
        .A_DOUT(rdata_o),
        .A_BM('1),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else if (MACRO_DEPTH == 4096 && MACRO_W == 16) begin : g_macro
    RM_IHPSG13_1P_4096x16_c3_bm_bist u_sram (
        .A_CLK(clk_i),
        .A_MEN(en_i),
        .A_WEN(we_i),
        .A_REN(!we_i),
        .A_ADDR(addr_i),
        .A_DIN(wdata_i),
        .A_DLY(1'b1),
        .A_DOUT(rdata_o),
        .A_BM('1),
        .A_BIST_CLK(1'b0),
        .A_BIST_EN(1'b0),
        .A_BIST_MEN(1'b0),
        .A_BIST_WEN(1'b0),
        .A_BIST_REN(1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN('0),
        .A_BIST_BM('0)
    );
  end else if (MACRO_DEPTH == 8192 && MACRO_W == 32) begin : g_macro
    RM_IHPSG13_1P_8192x32_c4 u_sram (
        .A_CLK (clk_i),
        .A_MEN (en_i),
        .A_WEN (we_i),
        .A_REN (!we_i),
        .A_ADDR(addr_i),
        .A_DIN (wdata_i),
        .A_DLY (1'b1),
        .A_DOUT(rdata_o)
    );
  end

`ifndef SYNTHESIS
  // Backdoor for ECC tests: <tile instance>.flip_bit(addr, bitpos)
  task automatic flip_bit(input int addr, input int bitpos);
    g_macro.u_sram.flip_bit(addr, bitpos);
  endtask
`endif

endmodule
