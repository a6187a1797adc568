// Multiplier in parts of one factor

module mvr_mul_parts #(
    parameter int unsigned A_W = 12,
    parameter int unsigned B_W = 12,
    parameter int unsigned PARTS = 2,
    parameter int unsigned OUT_W = 32,
    localparam int unsigned LATENCY = mvr_pkg::mul_latency((A_W + PARTS - 1) / PARTS, B_W, 1'b0)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [  A_W-1:0] a_i,
    input  logic [  B_W-1:0] b_i,
    output logic [OUT_W-1:0] parts_o[PARTS]
);

  // Find the lowest bit of a part when the factor is cut into nearly equal parts
  function automatic int unsigned part_lsb(int unsigned part);
    return (part * A_W + PARTS - 1) / PARTS;
  endfunction

  // Multiply each part and shift it into place for the adder of the next stage
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    localparam int unsigned Lsb = part_lsb(part);
    localparam int unsigned PartW = part_lsb(part + 1) - Lsb;
    logic unused_valid;
    logic [PartW+B_W-1:0] product;

    mvr_mul #(
        .A_W   (PartW),
        .B_W   (B_W),
        .SIGNED(1'b0)
    ) u_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_i),
        .a_i    (a_i[Lsb+:PartW]),
        .b_i    (b_i),
        .valid_o(unused_valid),
        .p_o    (product)
    );

    assign parts_o[part] = OUT_W'(product) << Lsb;
  end

`ifndef SYNTHESIS
  initial begin
    assert (g_part[0].u_mul.LATENCY == LATENCY)
    else $fatal(1, "%m: parts of unequal latency");
  end
`endif

endmodule
