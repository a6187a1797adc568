// Control-only dual-port RAM for the abort proof

// Stands in for the SECDED wrapper of the same name with its read latency and
// no storage. Read data and poison are constant, because the drain depends on
// the read valid alone.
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

  logic [Latency-1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[Latency-2:0], re_i};
  end

  assign rvalid_o     = valid_q[Latency-1];
  assign rdata_o      = '0;
  assign rpoison_o    = 1'b0;
  assign ecc_corr_o   = 1'b0;
  assign ecc_uncorr_o = 1'b0;
  assign ecc_addr_o   = '0;

  logic unused_inputs;
  assign unused_inputs = ^{we_i, waddr_i, wdata_i, raddr_i};

endmodule
