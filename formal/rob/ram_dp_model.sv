// Ideal dual-port RAM for the proof

// Stands in for the SECDED wrapper of the same name, with the same ports and
// read latency, so the proof covers the buffer logic alone.
module mvr_ram_dp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned DATA_W = 32,
    parameter mvr_pkg::array_id_e ARRAY_ID = mvr_pkg::ARR_SLICE,
    localparam int unsigned ADDR_W = DEPTH > 1 ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [DATA_W-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic              rvalid_o,
    output logic [DATA_W-1:0] rdata_o,
    output logic              rpoison_o,
    output logic              ecc_corr_o,
    output logic              ecc_uncorr_o,
    output logic [ADDR_W-1:0] ecc_addr_o
);

  localparam int unsigned Latency = mvr_pkg::RAM_READ_LATENCY;

  logic [DATA_W-1:0] words   [  DEPTH];
  logic [DATA_W-1:0] read_q  [Latency];
  logic [Latency-1:0] valid_q;

  // Write and read in the same cycle
  // A read of the row being written returns the new word, as the wrapper's bypass does.
  always_ff @(posedge clk_i) begin
    if (we_i) words[waddr_i] <= wdata_i;
    if (re_i) read_q[0] <= we_i && waddr_i == raddr_i ? wdata_i : words[raddr_i];
    for (int unsigned stage = 1; stage < Latency; stage++) read_q[stage] <= read_q[stage-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[Latency-2:0], re_i};
  end

  assign rdata_o      = read_q[Latency-1];
  assign rvalid_o     = valid_q[Latency-1];
  assign rpoison_o    = 1'b0;
  assign ecc_corr_o   = 1'b0;
  assign ecc_uncorr_o = 1'b0;
  assign ecc_addr_o   = '0;

endmodule
