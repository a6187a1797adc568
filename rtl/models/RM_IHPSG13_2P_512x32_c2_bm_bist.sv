// SRAM model RM_IHPSG13_2P_512x32_c2_bm_bist

// The delay and BIST pins are not modelled, and both ports run on A_CLK.
// verilator lint_off UNUSEDSIGNAL
module RM_IHPSG13_2P_512x32_c2_bm_bist (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 8:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic [31:0] A_BM,
    input  logic        A_BIST_CLK,
    input  logic        A_BIST_EN,
    input  logic        A_BIST_MEN,
    input  logic        A_BIST_WEN,
    input  logic        A_BIST_REN,
    input  logic [ 8:0] A_BIST_ADDR,
    input  logic [31:0] A_BIST_DIN,
    input  logic [31:0] A_BIST_BM,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 8:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT,
    input  logic [31:0] B_BM,
    input  logic        B_BIST_CLK,
    input  logic        B_BIST_EN,
    input  logic        B_BIST_MEN,
    input  logic        B_BIST_WEN,
    input  logic        B_BIST_REN,
    input  logic [ 8:0] B_BIST_ADDR,
    input  logic [31:0] B_BIST_DIN,
    input  logic [31:0] B_BIST_BM
);
  // verilator lint_on UNUSEDSIGNAL

  mvr_sram_2p_model #(
      .DEPTH(512),
      .WIDTH(32)
  ) u_core (
      .clk_i    (A_CLK),
      .a_men_i  (A_MEN),
      .a_wen_i  (A_WEN),
      .a_ren_i  (A_REN),
      .a_addr_i (A_ADDR),
      .a_din_i  (A_DIN),
      .a_bm_i   (A_BM),
      .a_dout_o (A_DOUT),
      .b_men_i  (B_MEN),
      .b_wen_i  (B_WEN),
      .b_ren_i  (B_REN),
      .b_addr_i (B_ADDR),
      .b_din_i  (B_DIN),
      .b_bm_i   (B_BM),
      .b_dout_o (B_DOUT),
      .bist_en_i(A_BIST_EN | B_BIST_EN)
  );

  // Backdoor for ECC tests: <macro instance>.flip_bit(addr, bitpos)
  task automatic flip_bit(input int addr, input int bitpos);
    u_core.flip_bit(addr, bitpos);
  endtask

endmodule
