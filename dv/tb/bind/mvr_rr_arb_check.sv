// Arbiter fairness checks

module mvr_rr_arb_check #(
    parameter int unsigned N = 4,
    localparam int unsigned IdxW = N > 1 ? $clog2(N) : 1,
    localparam int unsigned WaitW = $clog2(N + 1) + 1
) (
    input logic            clk_i,
    input logic            rst_ni,
    input logic [   N-1:0] req_i,
    input logic [   N-1:0] grant_o,
    input logic [IdxW-1:0] grant_idx_o,
    input logic            advance_i
);

  // Grants that pass over each waiting requester
  logic [N-1:0][WaitW-1:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int index = 0; index < N; index++) begin
        if (!req_i[index] || (advance_i && grant_o[index])) begin
          passed_q[index] <= '0;
        end else if (advance_i && 32'(passed_q[index]) < N) begin
          passed_q[index] <= passed_q[index] + 1'b1;
        end
      end
    end
  end

  // Serve a requester that keeps asking within N grants
  for (genvar index = 0; index < N; index++) begin : g_requester
    a_starve :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(passed_q[index]) < N)
    else $error("requester %0d passed over %0d times", index, passed_q[index]);
  end

  // Grant one requester that asks, at its own index
  a_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & (grant_o - 1'b1)) == '0)
  else $error("more than one grant");

  a_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0)
  else $error("grant without a request");

  a_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i != '0) == (grant_o != '0))
  else $error("requests without a grant");

  a_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i != '0 |-> grant_o[grant_idx_o])
  else $error("grant index does not name the grant");

endmodule

bind mvr_rr_arb mvr_rr_arb_check #(
    .N(N)
) u_rr_arb_check (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (req_i),
    .grant_o    (grant_o),
    .grant_idx_o(grant_idx_o),
    .advance_i  (advance_i)
);
