// Flop array

module mvr_ram_flops #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] memory[DEPTH];

  // Write row
  // A plain always block, because the backdoor below also writes the array in simulation.
  always @(posedge clk_i) begin
    if (we_i) memory[waddr_i] <= wdata_i;
  end

  // Register read row
  // Past the last row of a depth that is not a power of two the read returns row 0. The
  // compare stays inside the index, because the elaboration check bounds only that form.
  always_ff @(posedge clk_i) begin
    if (re_i) rdata_o <= memory[32'(raddr_i) < DEPTH ? raddr_i : ADDR_W'(0)];
  end

`ifndef SYNTHESIS
  // Backdoor for ECC tests: <flop array instance>.flip_bit(addr, bitpos)
  // The indices are plain ints for the testbench, so their upper bits go unused.
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic flip_bit(input int addr, input int bitpos);
    memory[addr][bitpos] = ~memory[addr][bitpos];
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  assert property (@(posedge clk_i) we_i |-> 32'(waddr_i) < DEPTH)
  else $error("write address out of range");

  assert property (@(posedge clk_i) re_i |-> 32'(raddr_i) < DEPTH)
  else $error("read address out of range");
`endif

endmodule
