// Linear interpolation stage

module mvr_ip_lerp #(
    parameter  int unsigned N       = 4,
    parameter  int unsigned IN_W    = mvr_pkg::FINE_W,
    parameter  int unsigned IN_FRAC = mvr_pkg::SAMPLE_FRAC,
    parameter  type         side_t  = logic,
    localparam int unsigned OUT_W   = mvr_pkg::FINE_W
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                valid_i,
    input  logic             [N-1:0][ IN_W-1:0] a_i,
    input  logic             [N-1:0][ IN_W-1:0] b_i,
    input  mvr_pkg::weight_t                    f_i,
    input  side_t                               side_i,
    output logic                                valid_o,
    output logic             [N-1:0][OUT_W-1:0] r_o,
    output side_t                               side_o
);

  localparam int unsigned WeightW = mvr_pkg::WEIGHT_W;
  localparam int unsigned ProductW = IN_W + WeightW;
  localparam int unsigned SumW = ProductW + 2;
  localparam int unsigned Lift = mvr_pkg::SAMPLE_FRAC - IN_FRAC;
  localparam int unsigned Shift = WeightW - Lift;
  localparam int unsigned MulLatency = mvr_pkg::mul_latency(IN_W, WeightW, 1'b0);
  localparam logic [SumW-1:0] Half = SumW'(1) << (Shift - 1);

  logic [N-1:0] negative;
  logic [N-1:0][IN_W-1:0] distance;
  logic [N-1:0] mul_valid;
  logic [N-1:0][ProductW-1:0] product;
  logic [N-1:0][IN_W-1:0] a_delay[MulLatency];
  logic [N-1:0] negative_delay[MulLatency];
  side_t side_delay[MulLatency];
  logic valid_q;
  logic [N-1:0][OUT_W-1:0] result_q;
  side_t side_q;

  // Split each difference into sign and size
  // The multipliers then take unsigned operands, so the 12-bit weight stays one digit.
  always_comb begin
    for (int unsigned lane = 0; lane < N; lane++) begin
      negative[lane] = b_i[lane] < a_i[lane];
      distance[lane] = negative[lane] ? a_i[lane] - b_i[lane] : b_i[lane] - a_i[lane];
    end
  end

  // Multiply the differences by the weight
  for (genvar lane = 0; lane < N; lane++) begin : g_mul
    mvr_mul #(
        .A_W   (IN_W),
        .B_W   (WeightW),
        .SIGNED(1'b0)
    ) u_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_i),
        .a_i    (distance[lane]),
        .b_i    (f_i),
        .valid_o(mul_valid[lane]),
        .p_o    (product[lane])
    );
  end

  // Carry the start values, signs and side data alongside
  always_ff @(posedge clk_i) begin
    a_delay[0]        <= a_i;
    negative_delay[0] <= negative;
    side_delay[0]     <= side_i;
    for (int unsigned step = 1; step < MulLatency; step++) begin
      a_delay[step]        <= a_delay[step-1];
      negative_delay[step] <= negative_delay[step-1];
      side_delay[step]     <= side_delay[step-1];
    end
  end

  // Round and add
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= 1'b0;
    else valid_q <= mul_valid[0];
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid[0]) begin
      side_q <= side_delay[MulLatency-1];
      for (int unsigned lane = 0; lane < N; lane++) begin
        logic [ SumW-1:0] biased;
        logic [OUT_W-1:0] start;
        biased = negative_delay[MulLatency-1][lane] ? ~SumW'(product[lane]) + Half + SumW'(1) :
            SumW'(product[lane]) + Half;
        start = OUT_W'(a_delay[MulLatency-1][lane]) << Lift;
        result_q[lane] <= OUT_W'($signed({1'b0, start}) + ($signed(biased) >>> Shift));
      end
    end
  end

  assign valid_o = valid_q;
  assign r_o     = result_q;
  assign side_o  = side_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_valid == {N{mul_valid[0]}})
  else $error("multipliers out of step");
`endif

endmodule
