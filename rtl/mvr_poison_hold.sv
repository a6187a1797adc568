// Poisoned-brick report hold

module mvr_poison_hold #(
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   abort_i,
    input  logic                   pass_i,     // a slot leaves in this cycle
    input  logic                   end_i,      // that slot ends its strip
    input  mvr_pkg::block_poison_t report_i,
    output mvr_pkg::block_poison_t report_o   // carried by the leaving slot
);

  import mvr_pkg::*;

  localparam int unsigned IndexW = DEPTH > 1 ? $clog2(DEPTH) : 1;

  block_poison_t              held_q [DEPTH];
  logic          [CountW-1:0] count_q;
  logic                       take_held;
  logic                       hold_new;

  // Let a report wait when no slot leaves for it
  // A report without a poisoned brick tells nothing, so it does not wait. A strip end takes
  // the oldest waiting report, and none passes on into the next strip.
  assign take_held = pass_i && count_q != '0;
  assign hold_new = report_i.valid && report_i.mask != '0 && (!pass_i || count_q != '0) &&
      !(pass_i && end_i);

  always_comb begin
    report_o = '0;
    if (take_held) report_o = held_q[0];
    else if (pass_i) report_o = report_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      held_q  <= '{default: '0};
    end else if (abort_i || (pass_i && end_i)) begin
      count_q <= '0;
    end else begin
      logic [CountW-1:0] count;
      count = count_q;
      if (take_held) begin
        for (int unsigned index = 0; index + 1 < DEPTH; index++) held_q[index] <= held_q[index+1];
        count = count - 1'b1;
      end
      if (hold_new && 32'(count) < DEPTH) begin
        held_q[IndexW'(count)] <= report_i;
        count = count + 1'b1;
      end
      count_q <= count;
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i) hold_new && !take_held |->
                   32'(count_q) < DEPTH)
  else $warning("poisoned bricks of brick row %0d layer %0d dropped, no slot to carry them",
                $sampled(report_i.by), $sampled(report_i.bz));

  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i) pass_i && end_i |->
                   count_q <= 1 && !(report_i.valid && report_i.mask != '0 && count_q != '0))
  else $warning("poisoned bricks dropped at the strip end, no slot to carry them");
`endif

endmodule
