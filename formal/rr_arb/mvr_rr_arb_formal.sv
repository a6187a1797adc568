// Round-robin arbiter proof harness

module mvr_rr_arb_formal #(
    parameter int unsigned N = 3
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         advance_i
);

  localparam int unsigned IdxW = N > 1 ? $clog2(N) : 1;
  localparam int unsigned WaitW = $clog2(N + 1) + 1;

  logic                       started_q = 1'b0;
  logic [   N-1:0]            grant;
  logic [IdxW-1:0]            grant_idx;
  logic [   N-1:0][WaitW-1:0] passed_q;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Advance only on a grant, as every user does
  always_comb begin
    if (req_i == '0) assume (!advance_i);
  end

  mvr_rr_arb #(
      .N(N)
  ) dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .advance_i  (advance_i)
  );

  // Count grants that pass over each waiting requester
  always_ff @(posedge clk_i) begin
    for (int index = 0; index < N; index++) begin
      if (!rst_ni || !req_i[index] || (advance_i && grant[index])) begin
        passed_q[index] <= '0;
      end else if (advance_i) begin
        passed_q[index] <= passed_q[index] + 1'b1;
      end
    end
  end

  // A requester that keeps asking is served within N grants
  for (genvar index = 0; index < N; index++) begin : g_requester
    ap_starve :
    assert property (@(posedge clk_i) !rst_ni || 32'(passed_q[index]) < N);

    cp_wait :
    cover property (@(posedge clk_i)
        rst_ni && advance_i && grant[index] && 32'(passed_q[index]) == N - 1);
  end

  // One grant, to a requester, whenever any asks, and its index
  ap_onehot :
  assert property (@(posedge clk_i) !rst_ni || (grant & (grant - 1'b1)) == '0);
  ap_requested :
  assert property (@(posedge clk_i) !rst_ni || (grant & ~req_i) == '0);
  ap_granted :
  assert property (@(posedge clk_i) !rst_ni || (req_i != '0) == (grant != '0));
  ap_index :
  assert property (@(posedge clk_i) !rst_ni || req_i == '0 || grant[grant_idx]);

endmodule
