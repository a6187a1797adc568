// Pipelined integer square root

module mvr_sqrt #(
    parameter int unsigned IN_W = 40,
    localparam int unsigned ROOT_W = (IN_W + 1) / 2,
    // Cycles from valid_i to valid_o (also mvr_pkg::sqrt_latency)
    localparam int unsigned LATENCY = mvr_pkg::sqrt_latency(IN_W)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              valid_i,
    input  logic [  IN_W-1:0] radicand_i,
    output logic              valid_o,
    output logic [ROOT_W-1:0] root_o
);

  localparam int unsigned PairsW = 2 * ROOT_W;
  localparam int unsigned RemW = ROOT_W + 2;

  logic [LATENCY-1:0] valid_q;

  // Per-stage state, index 0 feeds the first stage
  logic [PairsW-1:0] pending[ROOT_W+1];
  logic [RemW-1:0] remainder[ROOT_W+1];
  logic [ROOT_W-1:0] root[ROOT_W+1];

  // Register the radicand
  always_ff @(posedge clk_i) begin
    pending[0] <= PairsW'(radicand_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:0], valid_i};
  end

  assign remainder[0] = '0;
  assign root[0]      = '0;

  // Resolve one root bit per stage, most significant first
  for (genvar stage = 1; stage <= ROOT_W; stage++) begin : g_stage
    logic [RemW+1:0] shifted;
    logic [RemW+1:0] trial;
    logic [RemW-1:0] difference;

    assign shifted    = {remainder[stage-1], pending[stage-1][PairsW-1-:2]};
    assign trial      = (RemW + 2)'({root[stage-1], 2'b01});
    assign difference = RemW'(shifted - trial);

    always_ff @(posedge clk_i) begin
      pending[stage] <= pending[stage-1] << 2;
      if (shifted >= trial) begin
        remainder[stage] <= difference;
        root[stage]      <= {root[stage-1][ROOT_W-2:0], 1'b1};
      end else begin
        remainder[stage] <= shifted[RemW-1:0];
        root[stage]      <= {root[stage-1][ROOT_W-2:0], 1'b0};
      end
    end
  end

  assign valid_o = valid_q[LATENCY-1];
  assign root_o  = root[ROOT_W];

`ifndef SYNTHESIS
  // The checks use the reset only to disable themselves
  // verilator lint_off SYNCASYNCNET
  initial begin
    assert (IN_W >= 4)
    else $fatal(1, "IN_W must be at least 4");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(radicand_i))
  else $error("unknown radicand");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
