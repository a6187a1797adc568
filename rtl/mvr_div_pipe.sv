// Pipelined restoring divider

module mvr_div_pipe #(
    parameter int unsigned N_W = 32,
    parameter int unsigned D_W = 16,
    parameter int unsigned Q_W = 16,
    // Cycles from valid_i to valid_o (also mvr_pkg::div_pipe_latency)
    localparam int unsigned LATENCY = mvr_pkg::div_pipe_latency(Q_W)
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           valid_i,
    input  logic [N_W-1:0] dividend_i,
    input  logic [D_W-1:0] divisor_i,
    output logic           valid_o,
    output logic [Q_W-1:0] quotient_o
);

  localparam int unsigned HighW = N_W > Q_W ? N_W - Q_W : 1;
  localparam int unsigned CompareW = HighW > D_W ? HighW : D_W;
  localparam int unsigned WideW = N_W > Q_W ? N_W : Q_W;

  logic [WideW-1:0] dividend_q;
  logic [D_W-1:0] divisor_q;
  logic [HighW-1:0] high_part;
  logic [LATENCY-1:0] valid_q;

  // Per-stage state, index 0 feeds the first stage
  logic [D_W-1:0] remainder[Q_W+1];
  logic [Q_W-1:0] work[Q_W+1];
  logic [D_W-1:0] divisor[Q_W+1];
  logic overflow[Q_W+1];

  // Register operands
  always_ff @(posedge clk_i) begin
    dividend_q <= WideW'(dividend_i);
    divisor_q  <= divisor_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:0], valid_i};
  end

  // Seed the partial remainder with the dividend bits above the quotient
  if (N_W > Q_W) begin : g_high
    assign high_part = dividend_q[WideW-1:Q_W];
  end else begin : g_no_high
    assign high_part = '0;
  end

  assign remainder[0] = D_W'(high_part);
  assign work[0]      = dividend_q[Q_W-1:0];
  assign divisor[0]   = divisor_q;
  assign overflow[0]  = CompareW'(high_part) >= CompareW'(divisor_q);

  // Resolve one quotient bit per stage
  for (genvar stage = 1; stage <= Q_W; stage++) begin : g_stage
    logic [D_W:0] shifted;
    logic [D_W:0] trial;

    assign shifted = {remainder[stage-1], work[stage-1][Q_W-1]};
    assign trial   = shifted - {1'b0, divisor[stage-1]};

    always_ff @(posedge clk_i) begin
      divisor[stage]  <= divisor[stage-1];
      overflow[stage] <= overflow[stage-1];
      if (!trial[D_W]) begin
        remainder[stage] <= trial[D_W-1:0];
        work[stage]      <= {work[stage-1][Q_W-2:0], 1'b1};
      end else begin
        remainder[stage] <= shifted[D_W-1:0];
        work[stage]      <= {work[stage-1][Q_W-2:0], 1'b0};
      end
    end
  end

  assign valid_o    = valid_q[LATENCY-1];
  assign quotient_o = overflow[Q_W] ? '1 : work[Q_W];

`ifndef SYNTHESIS
  // The checks use the reset only to disable themselves
  // verilator lint_off SYNCASYNCNET
  initial begin
    assert (Q_W >= 2 && D_W >= 1 && N_W >= 1)
    else $fatal(1, "unsupported widths");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown(
      {dividend_i, divisor_i}
  ))
  else $error("unknown operand");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
