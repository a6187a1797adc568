// SRAM model RM_IHPSG13_2P_64x32_c2

// The delay and BIST pins are not modelled, and both ports run on A_CLK.
// verilator lint_off UNUSEDSIGNAL
module RM_IHPSG13_2P_64x32_c2 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 5:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT
);
  // verilator lint_on UNUSEDSIGNAL

  mvr_sram_2p_model #(
      .DEPTH(64),
      .WIDTH(32)
  ) u_core (
      .clk_i    (A_CLK),
      .a_men_i  (A_MEN),
      .a_wen_i  (A_WEN),
      .a_ren_i  (A_REN),
      .a_addr_i (A_ADDR),
      .a_din_i  (A_DIN),
      .a_bm_i   ('1),
      .a_dout_o (A_DOUT),
      .b_men_i  (B_MEN),
      .b_wen_i  (B_WEN),
      .b_ren_i  (B_REN),
      .b_addr_i (B_ADDR),
      .b_din_i  (B_DIN),
      .b_bm_i   ('1),
      .b_dout_o (B_DOUT),
      .bist_en_i(1'b0)
  );

  // Backdoor for ECC tests: <macro instance>.flip_bit(addr, bitpos)
  task automatic flip_bit(input int addr, input int bitpos);
    u_core.flip_bit(addr, bitpos);
  endtask

endmodule
