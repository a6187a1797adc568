// Single-port SRAM model

module mvr_sram_1p_model #(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk_i,
    input  logic              men_i,
    input  logic              wen_i,
    input  logic              ren_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] din_i,
    input  logic [ WIDTH-1:0] bm_i,
    input  logic              bist_en_i,
    output logic [ WIDTH-1:0] dout_o
);

  logic [WIDTH-1:0] memory [DEPTH];
  logic [WIDTH-1:0] merged;

  assign merged = (memory[addr_i] & ~bm_i) | (din_i & bm_i);

  // Write through the bit mask, read with write-through
  always @(posedge clk_i) begin
    if (bist_en_i !== 1'b0) begin
      $error("%m: BIST mode is not modelled");
    end else if (men_i && wen_i) begin
      memory[addr_i] <= merged;
      if (ren_i) dout_o <= merged;
    end else if (men_i && ren_i) begin
      dout_o <= memory[addr_i];
    end else if (men_i === 1'bx || (men_i && (wen_i === 1'bx || ren_i === 1'bx))) begin
      dout_o <= 'x;
    end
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
