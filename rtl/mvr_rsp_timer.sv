// AXI response timer

module mvr_rsp_timer (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        handshake_i,
    input  logic        busy_i,
    input  logic [31:0] rsp_timeout_i,
    output logic        timeout_o
);

  localparam int CountW = 32;

  logic [CountW-1:0] idle_q;
  logic              timeout_q;
  logic              expired;

  // Restart at any handshake and while nothing is outstanding or waiting
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_q <= '0;
    end else if (handshake_i || !busy_i) begin
      idle_q <= '0;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + 32'd1;
    end
  end

  // Compare the count with the limit as a tree
  // Merge bit pairs in five levels, because synthesis maps >= to a ripple chain, which is
  // too slow from rsp_timeout_i to timeout_o. That path has no register, because a new
  // limit must act in the cycle after its write, and the timer does not see the write.
  function automatic logic reaches(logic [CountW-1:0] count, logic [CountW-1:0] limit);
    logic [CountW-1:0] greater;
    logic [CountW-1:0] equal;
    greater = count & ~limit;
    equal   = ~(count ^ limit);
    for (int width = 1; width < CountW; width *= 2) begin
      for (int base = 0; base < CountW; base += 2 * width) begin
        greater[base] = greater[base+width] | (equal[base+width] & greater[base]);
        equal[base]   = equal[base+width] & equal[base];
      end
    end
    return greater[0] | equal[0];
  endfunction

  // Expire in the cycle the count reaches the limit, and hold it
  assign expired = rsp_timeout_i != '0 && reaches(idle_q, rsp_timeout_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) timeout_q <= 1'b0;
    else if (expired) timeout_q <= 1'b1;
  end

  assign timeout_o = timeout_q || expired;

`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) timeout_o |=> timeout_o)
  else $error("response timeout cleared without a reset");

  assert property (@(posedge clk_i) disable iff (!rst_ni) handshake_i || !busy_i |=> idle_q == '0)
  else $error("response timer not restarted");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
