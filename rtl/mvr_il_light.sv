// Bilinear reflectance and lighting lane

module mvr_il_light #(
    localparam int unsigned WEIGHT_W = 7,
    localparam int unsigned SUM_W = mvr_pkg::CHAN_W + WEIGHT_W,
    localparam int unsigned LATENCY = 5 * mvr_pkg::mul_latency(
        mvr_pkg::MUL_DIGIT_W, mvr_pkg::MUL_DIGIT_W, 1'b0
    ) + 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  mvr_pkg::chan_t                      ke_i,
    input  mvr_pkg::chan_t                      kd_i,
    input  mvr_pkg::chan_t                      ks_i,
    input  logic                 [        23:0] spec_rgb_i,
    // Taps E00, E10, E01, E11 and their weights
    input  logic                                valid_i,
    input  mvr_pkg::refl_entry_t                taps_i    [4],
    input  logic                 [WEIGHT_W-1:0] fa_i,
    input  logic                 [WEIGHT_W-1:0] fb_i,
    input  mvr_pkg::lane_class_t                class_i,
    output mvr_pkg::lane_shade_t                shade_o
);

  import mvr_pkg::*;

  // Every product is built from one-digit multiplies of the parts of one factor, and the
  // next stage adds the shifted parts. Synthesis joins the operand registers of
  // multipliers that share an operand, and a whole 12 x 12 or 19 x 7 product behind
  // such a register does not fit one cycle.
  localparam int unsigned PartLatency = mul_latency(MUL_DIGIT_W, MUL_DIGIT_W, 1'b0);
  localparam int unsigned ChanParts = 2;
  localparam int unsigned RowParts = 3;
  localparam int unsigned ColorParts = 3;
  localparam int unsigned StRow = PartLatency;
  localparam int unsigned StRefl = StRow + PartLatency;
  localparam int unsigned StFactor = StRefl + PartLatency;
  localparam int unsigned StScale = StFactor + PartLatency;
  localparam int unsigned StLit = StScale + PartLatency;
  localparam logic [31:0] Half = 32'd2048;
  localparam logic [WEIGHT_W-1:0] WeightOne = WEIGHT_W'(64);

  // Round a product of two 12-bit factors back to 12 bits
  function automatic chan_t round12(input logic [31:0] product);
    return chan_t'((product + Half) >> 12);
  endfunction

  lane_class_t class_q[1:StLit];
  logic [WEIGHT_W-1:0] fb_q[1:StRow];
  logic [StLit:1] valid_q;
  logic [31:0] tap_part[2][4][ChanParts];
  logic [31:0] tap_product[2][4];
  logic [31:0] row_part[2][2][RowParts];
  logic [31:0] reflect_sum[2];
  chan_t reflect[2];
  logic [31:0] factor_part[2][ChanParts];
  logic [31:0] factor_product[2];
  chan_t factor[2];
  logic [31:0] scale_part[2][ChanParts];
  logic [31:0] scale_product[2];
  chan_t diffuse;
  chan_t specular;
  logic [CHAN_W:0] emissive_diffuse;
  chan_t spec12[3];
  logic [31:0] color_part[3][ColorParts];
  logic [31:0] spec_part[3][ChanParts];
  logic [31:0] color_product[3];
  logic [31:0] spec_product[3];
  logic [CHAN_W+1:0] lit_sum[3];
  chan_t lit[3];

  // Carry the sample
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[StLit-1:1], valid_i};
  end

  always_ff @(posedge clk_i) begin
    class_q[1] <= class_i;
    fb_q[1] <= fb_i;
    for (int unsigned stage = 2; stage <= StLit; stage++) class_q[stage] <= class_q[stage-1];
    for (int unsigned stage = 2; stage <= StRow; stage++) fb_q[stage] <= fb_q[stage-1];
  end

  // Weight the taps along a, then the two rows along b, for Id and Is
  for (genvar channel = 0; channel < 2; channel++) begin : g_reflect
    for (genvar tap = 0; tap < 4; tap++) begin : g_tap
      chan_t entry;
      assign entry = channel == 0 ? taps_i[tap].id : taps_i[tap].is;

      mvr_mul_parts #(
          .A_W  (CHAN_W),
          .B_W  (WEIGHT_W),
          .PARTS(ChanParts)
      ) u_tap_mul (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .valid_i(valid_i),
          .a_i    (entry),
          .b_i    (tap[0] ? fa_i : WeightOne - fa_i),
          .parts_o(tap_part[channel][tap])
      );
    end

    for (genvar row = 0; row < 2; row++) begin : g_row
      logic [SUM_W-1:0] row_sum;
      assign row_sum = SUM_W'(tap_product[channel][2*row] + tap_product[channel][2*row+1]);

      mvr_mul_parts #(
          .A_W  (SUM_W),
          .B_W  (WEIGHT_W),
          .PARTS(RowParts)
      ) u_row_mul (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .valid_i(valid_q[StRow]),
          .a_i    (row_sum),
          .b_i    (row[0] ? fb_q[StRow] : WeightOne - fb_q[StRow]),
          .parts_o(row_part[channel][row])
      );
    end

    // Modulate by the gradient-magnitude factor, then scale by kd or ks
    mvr_mul_parts #(
        .A_W  (CHAN_W),
        .B_W  (CHAN_W),
        .PARTS(ChanParts)
    ) u_factor_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[StRefl]),
        .a_i    (reflect[channel]),
        .b_i    (channel == 0 ? class_q[StRefl].gd : class_q[StRefl].gs),
        .parts_o(factor_part[channel])
    );

    mvr_mul_parts #(
        .A_W  (CHAN_W),
        .B_W  (CHAN_W),
        .PARTS(ChanParts)
    ) u_scale_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[StFactor]),
        .a_i    (factor[channel]),
        .b_i    (channel == 0 ? kd_i : ks_i),
        .parts_o(scale_part[channel])
    );
  end

  // Add the shifted parts of each product
  always_comb begin
    for (int unsigned channel = 0; channel < 2; channel++) begin
      reflect_sum[channel] = Half;
      factor_product[channel] = '0;
      scale_product[channel] = '0;
      for (int unsigned tap = 0; tap < 4; tap++) begin
        tap_product[channel][tap] = '0;
        for (int unsigned part = 0; part < ChanParts; part++) begin
          tap_product[channel][tap] += tap_part[channel][tap][part];
        end
      end
      for (int unsigned row = 0; row < 2; row++) begin
        for (int unsigned part = 0; part < RowParts; part++) begin
          reflect_sum[channel] += row_part[channel][row][part];
        end
      end
      for (int unsigned part = 0; part < ChanParts; part++) begin
        factor_product[channel] += factor_part[channel][part];
        scale_product[channel] += scale_part[channel][part];
      end
      reflect[channel] = chan_t'(reflect_sum[channel] >> 12);
      factor[channel]  = round12(factor_product[channel]);
    end
    for (int unsigned channel = 0; channel < 3; channel++) begin
      color_product[channel] = '0;
      spec_product[channel]  = '0;
      for (int unsigned part = 0; part < ColorParts; part++) begin
        color_product[channel] += color_part[channel][part];
      end
      for (int unsigned part = 0; part < ChanParts; part++) begin
        spec_product[channel] += spec_part[channel][part];
      end
    end
  end

  assign diffuse = round12(scale_product[0]);
  assign specular = round12(scale_product[1]);
  assign emissive_diffuse = {1'b0, ke_i} + {1'b0, diffuse};

  assign spec12[0] = {spec_rgb_i[7:0], spec_rgb_i[7:4]};
  assign spec12[1] = {spec_rgb_i[15:8], spec_rgb_i[15:12]};
  assign spec12[2] = {spec_rgb_i[23:16], spec_rgb_i[23:20]};

  // Light each channel and saturate
  for (genvar channel = 0; channel < 3; channel++) begin : g_color
    chan_t base_color;
    assign base_color = channel == 0 ? class_q[StScale].red :
        channel == 1 ? class_q[StScale].green : class_q[StScale].blue;

    mvr_mul_parts #(
        .A_W  (CHAN_W + 1),
        .B_W  (CHAN_W),
        .PARTS(ColorParts)
    ) u_color_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[StScale]),
        .a_i    (emissive_diffuse),
        .b_i    (base_color),
        .parts_o(color_part[channel])
    );

    mvr_mul_parts #(
        .A_W  (CHAN_W),
        .B_W  (CHAN_W),
        .PARTS(ChanParts)
    ) u_spec_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[StScale]),
        .a_i    (specular),
        .b_i    (spec12[channel]),
        .parts_o(spec_part[channel])
    );

    assign lit_sum[channel] = (CHAN_W + 2)'((color_product[channel] + Half) >> 12) +
        (CHAN_W + 2)'((spec_product[channel] + Half) >> 12);
    assign lit[channel] = lit_sum[channel][CHAN_W+1:CHAN_W] != '0 ? '1 :
        lit_sum[channel][CHAN_W-1:0];
  end

  always_ff @(posedge clk_i) begin
    shade_o <= '{
        take: class_q[StLit].take,
        poisoned: class_q[StLit].poisoned,
        index: class_q[StLit].index,
        alpha: class_q[StLit].alpha,
        red: lit[0],
        green: lit[1],
        blue: lit[2]
    };
  end

  logic unused_inputs;
  assign unused_inputs = valid_q[StLit];

`ifndef SYNTHESIS
  initial begin
    assert (LATENCY == StLit + 1)
    else $fatal(1, "lighting latency mismatch");
    assert (g_reflect[0].g_row[0].u_row_mul.LATENCY == PartLatency &&
            g_color[0].u_color_mul.LATENCY == PartLatency)
    else $fatal(1, "a part of a product takes more than one digit");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> fa_i <= WeightOne &&
      fb_i <= WeightOne)
  else $error("bilinear weight above 64");
`endif

endmodule
