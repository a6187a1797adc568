// Pipelined multiplier

module mvr_mul #(
    parameter int unsigned A_W = 12,
    parameter int unsigned B_W = 12,
    parameter bit SIGNED = 1'b0,
    localparam int unsigned P_W = A_W + B_W,
    // Cycles from valid_i to valid_o (also mvr_pkg::mul_latency)
    localparam int unsigned LATENCY = mvr_pkg::mul_latency(A_W, B_W, SIGNED)
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           valid_i,
    input  logic [A_W-1:0] a_i,
    input  logic [B_W-1:0] b_i,
    output logic           valid_o,
    output logic [P_W-1:0] p_o
);

  localparam int unsigned DigitW = mvr_pkg::MUL_DIGIT_W;
  localparam int unsigned LowW = SIGNED ? DigitW - 1 : DigitW;
  localparam int unsigned DigitsA = mvr_pkg::mul_digits(A_W, SIGNED);
  localparam int unsigned DigitsB = mvr_pkg::mul_digits(B_W, SIGNED);
  localparam int unsigned Terms = DigitsA * DigitsB;
  localparam int unsigned Levels = LATENCY - 2;
  localparam int unsigned StepA = DigitsA > 1 ? LowW : A_W;
  localparam int unsigned StepB = DigitsB > 1 ? LowW : B_W;
  localparam int unsigned DigitAW = DigitsA > 1 ? DigitW : A_W;
  localparam int unsigned DigitBW = DigitsB > 1 ? DigitW : B_W;
  localparam int unsigned PartialW = DigitAW + DigitBW;
  localparam int unsigned WideA = StepA * DigitsA;
  localparam int unsigned WideB = StepB * DigitsB;

  typedef logic [P_W-1:0] sum_t;

  // Keep each instance's operand registers apart. Synthesis would otherwise join those of
  // multipliers that share an operand, and the joined register's load missed the clock in
  // the large units.
  (* keep *) logic [A_W-1:0] a_q;
  (* keep *) logic [B_W-1:0] b_q;
  logic [LATENCY-1:0] valid_q;
  logic [WideA-1:0] a_wide;
  logic [WideB-1:0] b_wide;
  logic [DigitAW-1:0] digit_a[DigitsA];
  logic [DigitBW-1:0] digit_b[DigitsB];
  sum_t tree[Levels+1][Terms];

  // Register operands
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      a_q <= a_i;
      b_q <= b_i;
    end
  end

  // Track valid through the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[LATENCY-2:0], valid_i};
  end

  // Split operands into digits
  // Signed operands use 11-bit low digits padded with a zero, so every partial
  // product is one signed 12x12 multiply.
  if (SIGNED) begin : g_extend_signed
    assign a_wide = WideA'($signed(a_q));
    assign b_wide = WideB'($signed(b_q));
  end else begin : g_extend_unsigned
    assign a_wide = WideA'(a_q);
    assign b_wide = WideB'(b_q);
  end

  always_comb begin
    for (int unsigned index = 0; index < DigitsA; index++) begin
      if (DigitsA == 1 || !SIGNED) digit_a[index] = DigitAW'(a_wide[index*StepA+:StepA]);
      else if (index == DigitsA - 1) digit_a[index] = DigitAW'($signed(a_wide[index*StepA+:StepA]));
      else digit_a[index] = DigitAW'({1'b0, a_wide[index*StepA+:StepA]});
    end
    for (int unsigned index = 0; index < DigitsB; index++) begin
      if (DigitsB == 1 || !SIGNED) digit_b[index] = DigitBW'(b_wide[index*StepB+:StepB]);
      else if (index == DigitsB - 1) digit_b[index] = DigitBW'($signed(b_wide[index*StepB+:StepB]));
      else digit_b[index] = DigitBW'({1'b0, b_wide[index*StepB+:StepB]});
    end
  end

  // Register partial products
  for (genvar index_a = 0; index_a < DigitsA; index_a++) begin : g_row
    for (genvar index_b = 0; index_b < DigitsB; index_b++) begin : g_col
      localparam int unsigned Slot = index_a * DigitsB + index_b;
      localparam int unsigned Shift = index_a * StepA + index_b * StepB;
      logic [PartialW-1:0] partial;
      if (SIGNED) begin : g_signed
        assign partial = $signed(digit_a[index_a]) * $signed(digit_b[index_b]);
      end else begin : g_unsigned
        assign partial = digit_a[index_a] * digit_b[index_b];
      end
      always_ff @(posedge clk_i) begin
        if (SIGNED) tree[0][Slot] <= sum_t'($signed(partial)) << Shift;
        else tree[0][Slot] <= sum_t'(partial) << Shift;
      end
    end
  end

  // Sum partial products, one registered level per pair
  for (genvar level = 1; level <= Levels; level++) begin : g_level
    localparam int unsigned Inputs = (Terms + (1 << (level - 1)) - 1) >> (level - 1);
    localparam int unsigned Outputs = (Inputs + 1) / 2;
    for (genvar slot = 0; slot < Outputs; slot++) begin : g_add
      if (2 * slot + 1 < Inputs) begin : g_pair
        always_ff @(posedge clk_i) begin
          tree[level][slot] <= tree[level-1][2*slot] + tree[level-1][2*slot+1];
        end
      end else begin : g_pass
        always_ff @(posedge clk_i) begin
          tree[level][slot] <= tree[level-1][2*slot];
        end
      end
    end
  end

  assign p_o     = tree[Levels][0];
  assign valid_o = valid_q[LATENCY-1];

`ifndef SYNTHESIS
  // The checks use the reset only to disable themselves
  // verilator lint_off SYNCASYNCNET
  initial begin
    assert (A_W >= 2 && B_W >= 2)
    else $fatal(1, "operands need at least two bits");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> !$isunknown({a_i, b_i}))
  else $error("unknown operand");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
