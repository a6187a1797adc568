// Bilinear reflectance and lighting lane

module mvr_il_light #(
    localparam int unsigned WEIGHT_W = 7,
    localparam int unsigned SUM_W = mvr_pkg::CHAN_W + WEIGHT_W,
    localparam int unsigned LATENCY = 2 * mvr_pkg::mul_latency(
        mvr_pkg::CHAN_W, mvr_pkg::CHAN_W, 1'b0
    ) + mvr_pkg::mul_latency(
        mvr_pkg::CHAN_W, WEIGHT_W, 1'b0
    ) + mvr_pkg::mul_latency(
        SUM_W, WEIGHT_W, 1'b0
    ) + mvr_pkg::mul_latency(
        mvr_pkg::CHAN_W + 1, mvr_pkg::CHAN_W, 1'b0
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

  localparam int unsigned TapLatency = mul_latency(CHAN_W, WEIGHT_W, 1'b0);
  localparam int unsigned RowLatency = mul_latency(SUM_W, WEIGHT_W, 1'b0);
  localparam int unsigned FactorLatency = mul_latency(CHAN_W, CHAN_W, 1'b0);
  localparam int unsigned ColorLatency = mul_latency(CHAN_W + 1, CHAN_W, 1'b0);
  localparam int unsigned StRow = TapLatency;
  localparam int unsigned StRefl = StRow + RowLatency;
  localparam int unsigned StFactor = StRefl + FactorLatency;
  localparam int unsigned StScale = StFactor + FactorLatency;
  localparam int unsigned StSpec = StScale + ColorLatency - FactorLatency;
  localparam int unsigned StLit = StScale + ColorLatency;
  localparam logic [31:0] Half = 32'd2048;
  localparam logic [WEIGHT_W-1:0] WeightOne = WEIGHT_W'(64);

  // Round a product of two 12-bit factors back to 12 bits
  function automatic chan_t round12(input logic [31:0] product);
    return chan_t'((product + Half) >> 12);
  endfunction

  lane_class_t class_q[1:StLit];
  logic [WEIGHT_W-1:0] fb_q[1:StRow];
  logic [StLit:1] valid_q;
  logic [CHAN_W+WEIGHT_W-1:0] tap_product[2][4];
  logic [SUM_W+WEIGHT_W-1:0] row_product[2][2];
  chan_t reflect[2];
  logic [2*CHAN_W-1:0] factor_product[2];
  logic [2*CHAN_W-1:0] scale_product[2];
  chan_t diffuse;
  chan_t specular;
  logic [CHAN_W:0] emissive_diffuse;
  chan_t specular_q[StScale+1:StSpec];
  chan_t specular_in;
  logic [2*CHAN_W:0] color_product[3];
  logic [2*CHAN_W-1:0] spec_product[3];
  chan_t spec12[3];
  logic [CHAN_W+1:0] lit_sum[3];
  chan_t lit[3];
  logic [15:0] unused_valid;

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
      mvr_mul #(
          .A_W   (CHAN_W),
          .B_W   (WEIGHT_W),
          .SIGNED(1'b0)
      ) u_tap_mul (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .valid_i(valid_i),
          .a_i    (entry),
          .b_i    (tap[0] ? fa_i : WeightOne - fa_i),
          .valid_o(unused_valid[channel*4+tap]),
          .p_o    (tap_product[channel][tap])
      );
    end

    for (genvar row = 0; row < 2; row++) begin : g_row
      mvr_mul #(
          .A_W   (SUM_W),
          .B_W   (WEIGHT_W),
          .SIGNED(1'b0)
      ) u_row_mul (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .valid_i(valid_q[StRow]),
          .a_i    (SUM_W'(tap_product[channel][2*row]) + SUM_W'(tap_product[channel][2*row+1])),
          .b_i    (row[0] ? fb_q[StRow] : WeightOne - fb_q[StRow]),
          .valid_o(unused_valid[8+channel*2+row]),
          .p_o    (row_product[channel][row])
      );
    end

    assign reflect[channel] = chan_t'((32'(row_product[channel][0]) +
        32'(row_product[channel][1]) + Half) >> 12);

    // Modulate by the gradient-magnitude factor, then scale by kd or ks
    mvr_mul #(
        .A_W   (CHAN_W),
        .B_W   (CHAN_W),
        .SIGNED(1'b0)
    ) u_factor_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[StRefl]),
        .a_i    (reflect[channel]),
        .b_i    (channel == 0 ? class_q[StRefl].gd : class_q[StRefl].gs),
        .valid_o(unused_valid[12+channel]),
        .p_o    (factor_product[channel])
    );

    mvr_mul #(
        .A_W   (CHAN_W),
        .B_W   (CHAN_W),
        .SIGNED(1'b0)
    ) u_scale_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[StFactor]),
        .a_i    (round12(32'(factor_product[channel]))),
        .b_i    (channel == 0 ? kd_i : ks_i),
        .valid_o(unused_valid[14+channel]),
        .p_o    (scale_product[channel])
    );
  end

  assign diffuse = round12(32'(scale_product[0]));
  assign specular = round12(32'(scale_product[1]));
  assign emissive_diffuse = {1'b0, ke_i} + {1'b0, diffuse};

  // Delay the specular term to meet the wider colour product
  if (StSpec > StScale) begin : g_spec_delay
    always_ff @(posedge clk_i) begin
      specular_q[StScale+1] <= specular;
      for (int unsigned stage = StScale + 2; stage <= StSpec; stage++) begin
        specular_q[stage] <= specular_q[stage-1];
      end
    end
    assign specular_in = specular_q[StSpec];
  end else begin : g_spec_direct
    assign specular_in = specular;
  end

  assign spec12[0] = {spec_rgb_i[7:0], spec_rgb_i[7:4]};
  assign spec12[1] = {spec_rgb_i[15:8], spec_rgb_i[15:12]};
  assign spec12[2] = {spec_rgb_i[23:16], spec_rgb_i[23:20]};

  // Light each channel and saturate
  for (genvar channel = 0; channel < 3; channel++) begin : g_color
    logic  unused_color_valid;
    logic  unused_spec_valid;
    chan_t base_color;
    assign base_color = channel == 0 ? class_q[StScale].red :
        channel == 1 ? class_q[StScale].green : class_q[StScale].blue;

    mvr_mul #(
        .A_W   (CHAN_W + 1),
        .B_W   (CHAN_W),
        .SIGNED(1'b0)
    ) u_color_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[StScale]),
        .a_i    (emissive_diffuse),
        .b_i    (base_color),
        .valid_o(unused_color_valid),
        .p_o    (color_product[channel])
    );

    mvr_mul #(
        .A_W   (CHAN_W),
        .B_W   (CHAN_W),
        .SIGNED(1'b0)
    ) u_spec_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[StSpec]),
        .a_i    (specular_in),
        .b_i    (spec12[channel]),
        .valid_o(unused_spec_valid),
        .p_o    (spec_product[channel])
    );

    assign lit_sum[channel] = (CHAN_W + 2)'((32'(color_product[channel]) + Half) >> 12) +
        (CHAN_W + 2)'((32'(spec_product[channel]) + Half) >> 12);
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
  assign unused_inputs = ^{unused_valid, valid_q[StLit]};

`ifndef SYNTHESIS
  initial begin
    assert (LATENCY == StLit + 1)
    else $fatal(1, "lighting latency mismatch");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> fa_i <= WeightOne &&
      fb_i <= WeightOne)
  else $error("bilinear weight above 64");
`endif

endmodule
