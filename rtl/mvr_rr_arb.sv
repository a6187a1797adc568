// Round-robin arbiter

module mvr_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = N > 1 ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    output logic [   N-1:0] grant_o,
    output logic [IdxW-1:0] grant_idx_o,
    input  logic            advance_i
);

  logic [IdxW-1:0] next_first;
  logic [   N-1:0] eligible;
  logic            found_high;
  logic            found_any;
  logic [IdxW-1:0] high_idx;
  logic [IdxW-1:0] any_idx;
  logic [IdxW-1:0] grant_idx;

  // Mask requesters below the priority pointer
  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      eligible[index] = req_i[index] && IdxW'(index) >= next_first;
    end
  end

  // Pick lowest eligible, else lowest overall
  always_comb begin
    found_high = 1'b0;
    found_any  = 1'b0;
    high_idx   = '0;
    any_idx    = '0;
    for (int index = N - 1; index >= 0; index--) begin
      if (eligible[index]) begin
        found_high = 1'b1;
        high_idx   = IdxW'(index);
      end
      if (req_i[index]) begin
        found_any = 1'b1;
        any_idx   = IdxW'(index);
      end
    end
    grant_idx = found_high ? high_idx : any_idx;
  end

  always_comb begin
    grant_o = '0;
    if (found_any) grant_o[grant_idx] = 1'b1;
  end

  assign grant_idx_o = grant_idx;

  // Rotate priority past the granted requester
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_first <= '0;
    end else if (advance_i && found_any) begin
      next_first <= grant_idx == IdxW'(N - 1) ? '0 : grant_idx + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // The checks use the reset only to disable themselves
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      grant_o
  ) && (grant_o & ~req_i) == '0)
  else $error("grant not one-hot or not requested");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) == (grant_o != '0))
  else $error("request without grant");

  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i |-> grant_o != '0)
  else $error("advance without grant");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
