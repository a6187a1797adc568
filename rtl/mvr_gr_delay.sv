// Fixed delay line

module mvr_gr_delay #(
    parameter type T = logic,
    parameter int unsigned DEPTH = 1
) (
    input  logic clk_i,
    input  T     data_i,
    output T     data_o
);

  if (DEPTH == 0) begin : g_wire
    assign data_o = data_i;
  end else begin : g_regs
    T stage_q[DEPTH];

    always_ff @(posedge clk_i) begin
      stage_q[0] <= data_i;
      for (int unsigned index = 1; index < DEPTH; index++) stage_q[index] <= stage_q[index-1];
    end

    assign data_o = stage_q[DEPTH-1];
  end

endmodule
