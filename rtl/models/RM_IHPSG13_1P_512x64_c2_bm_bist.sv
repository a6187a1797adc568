// SRAM model RM_IHPSG13_1P_512x64_c2_bm_bist

// The delay and BIST pins are not modelled.
// verilator lint_off UNUSEDSIGNAL
module RM_IHPSG13_1P_512x64_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [63:0] A_DIN,
    input  logic        A_DLY,
    output logic [63:0] A_DOUT,
    input  logic [63:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [63:0] A_BIST_DIN,
    input  logic [63:0] A_BIST_BM
);
  // verilator lint_on UNUSEDSIGNAL

  mvr_sram_1p_model #(
      .DEPTH(512),
      .WIDTH(64)
  ) u_core (
      .clk_i    (A_CLK),
      .men_i    (A_MEN),
      .wen_i    (A_WEN),
      .ren_i    (A_REN),
      .addr_i   (A_ADDR),
      .din_i    (A_DIN),
      .bm_i     (A_BM),
      .bist_en_i(A_BIST_EN),
      .dout_o   (A_DOUT)
  );

  // Backdoor for ECC tests: <macro instance>.flip_bit(addr, bitpos)
  task automatic flip_bit(input int addr, input int bitpos);
    u_core.flip_bit(addr, bitpos);
  endtask

endmodule
