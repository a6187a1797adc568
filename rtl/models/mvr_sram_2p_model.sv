// Dual-port SRAM model

module mvr_sram_2p_model #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              a_men_i,
    input  logic              a_wen_i,
    input  logic              a_ren_i,
    input  logic [ADDR_W-1:0] a_addr_i,
    input  logic [ WIDTH-1:0] a_din_i,
    input  logic [ WIDTH-1:0] a_bm_i,
    output logic [ WIDTH-1:0] a_dout_o,
    input  logic              b_men_i,
    input  logic              b_wen_i,
    input  logic              b_ren_i,
    input  logic [ADDR_W-1:0] b_addr_i,
    input  logic [ WIDTH-1:0] b_din_i,
    input  logic [ WIDTH-1:0] b_bm_i,
    output logic [ WIDTH-1:0] b_dout_o,
    input  logic              bist_en_i
);

  logic [WIDTH-1:0] memory[DEPTH];
  logic a_write;
  logic b_write;
  logic a_read;
  logic b_read;
  logic same_row;

  assign a_write  = a_men_i && a_wen_i;
  assign b_write  = b_men_i && b_wen_i;
  assign a_read   = a_men_i && a_ren_i && !a_wen_i;
  assign b_read   = b_men_i && b_ren_i && !b_wen_i;
  assign same_row = a_addr_i == b_addr_i;

  // Serve both ports
  // A read that meets a write to its row returns X, because the macro leaves it undefined.
  always @(posedge clk_i) begin
    if (bist_en_i !== 1'b0) $error("%m: BIST mode is not modelled");
    if (a_write && b_write && same_row) $error("%m: both ports write one row");
    if (a_write) memory[a_addr_i] <= (memory[a_addr_i] & ~a_bm_i) | (a_din_i & a_bm_i);
    if (b_write) memory[b_addr_i] <= (memory[b_addr_i] & ~b_bm_i) | (b_din_i & b_bm_i);
    if (a_read) a_dout_o <= b_write && same_row ? 'x : memory[a_addr_i];
    if (b_read) b_dout_o <= a_write && same_row ? 'x : memory[b_addr_i];
  end

  // Backdoor for ECC tests: <core instance>.flip_bit(addr, bitpos), also reached through the
  // flip_bit of the macro model that holds the core
  // The indices are plain ints for the testbench, so their upper bits go unused.
  // verilator lint_off UNUSEDSIGNAL
  task automatic flip_bit(input int addr, input int bitpos);
    memory[addr][bitpos] = ~memory[addr][bitpos];
  endtask
  // verilator lint_on UNUSEDSIGNAL

endmodule
