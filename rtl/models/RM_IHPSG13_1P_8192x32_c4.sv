// SRAM model RM_IHPSG13_1P_8192x32_c4

// The delay and BIST pins are not modelled.
// verilator lint_off UNUSEDSIGNAL
module RM_IHPSG13_1P_8192x32_c4 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [12:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT
);
  // verilator lint_on UNUSEDSIGNAL

  mvr_sram_1p_model #(
      .DEPTH(8192),
      .WIDTH(32)
  ) u_core (
      .clk_i    (A_CLK),
      .men_i    (A_MEN),
      .wen_i    (A_WEN),
      .ren_i    (A_REN),
      .addr_i   (A_ADDR),
      .din_i    (A_DIN),
      .bm_i     ('1),
      .bist_en_i(1'b0),
      .dout_o   (A_DOUT)
  );

  // Backdoor for ECC tests: <macro instance>.flip_bit(addr, bitpos)
  task automatic flip_bit(input int addr, input int bitpos);
    u_core.flip_bit(addr, bitpos);
  endtask

endmodule
