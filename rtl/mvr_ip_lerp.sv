// Linear interpolation stage

module mvr_ip_lerp #(
    parameter int unsigned N = 4,
    parameter type side_t = logic
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic             [N-1:0][15:0] a_i,
    input  logic             [N-1:0][15:0] b_i,
    input  mvr_pkg::weight_t               f_i,
    input  side_t                          side_i,
    output logic                           valid_o,
    output logic             [N-1:0][15:0] r_o,
    output side_t                          side_o
);

  localparam int unsigned DiffW = 17;
  localparam int unsigned WeightW = mvr_pkg::WEIGHT_W + 1;
  localparam int unsigned ProductW = DiffW + WeightW;
  localparam int unsigned MulLatency = mvr_pkg::mul_latency(DiffW, WeightW, 1'b1);
  localparam logic signed [ProductW:0] Half = (ProductW + 1)'(2048);

  logic [N-1:0] mul_valid;
  logic [N-1:0][ProductW-1:0] product;
  logic [N-1:0][15:0] a_delay[MulLatency];
  side_t side_delay[MulLatency];
  logic valid_q;
  logic [N-1:0][15:0] result_q;
  side_t side_q;

  // Multiply the differences by the weight
  for (genvar lane = 0; lane < N; lane++) begin : g_mul
    mvr_mul #(
        .A_W   (DiffW),
        .B_W   (WeightW),
        .SIGNED(1'b1)
    ) u_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_i),
        .a_i    (DiffW'({1'b0, b_i[lane]}) - DiffW'({1'b0, a_i[lane]})),
        .b_i    ({1'b0, f_i}),
        .valid_o(mul_valid[lane]),
        .p_o    (product[lane])
    );
  end

  // Carry the start values and side data alongside
  always_ff @(posedge clk_i) begin
    a_delay[0]    <= a_i;
    side_delay[0] <= side_i;
    for (int unsigned step = 1; step < MulLatency; step++) begin
      a_delay[step]    <= a_delay[step-1];
      side_delay[step] <= side_delay[step-1];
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
        result_q[lane] <= 16'(($signed({1'b0, a_delay[MulLatency-1][lane]}) +
                               (($signed(product[lane]) + Half) >>> mvr_pkg::WEIGHT_W)));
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
