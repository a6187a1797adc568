// Compositor blend lane

module mvr_co_blend (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  mvr_pkg::render_mode_e        mode_i,
    input  mvr_pkg::chan_t               threshold_i,
    // Sample and ray state at the first blend stage
    input  logic                         valid_i,
    input  mvr_pkg::lane_shade_t         shade_i,
    input  mvr_pkg::acc_t                alpha_i,
    input  mvr_pkg::acc_t                red_i,
    // New alpha and red, four to seven cycles after valid_i
    output mvr_pkg::acc_t                early_alpha_o[4],
    output mvr_pkg::acc_t                early_red_o  [4],
    // Colour state six cycles after valid_i
    input  mvr_pkg::acc_t                base_red_i,
    input  mvr_pkg::acc_t                base_green_i,
    input  mvr_pkg::acc_t                base_blue_i,
    // New ray state seven cycles after valid_i
    output logic                  [63:0] result_o,
    // Sample taken, and taken with poisoned voxels, a cycle after valid_i
    output logic                         taken_o,
    output logic                         poison_used_o
);

  import mvr_pkg::*;

  localparam int unsigned AlphaLatency = mul_latency(ACC_W, CHAN_W, 1'b0);
  localparam int unsigned ColorLatency = mul_latency(ACC_W, CHAN_W, 1'b0);
  localparam int unsigned EarlyStage = AlphaLatency + 1;
  localparam int unsigned ColorStage = EarlyStage + ColorLatency - 1;
  localparam int unsigned Stages = ColorStage + 1;
  localparam logic [ACC_W+CHAN_W-1:0] Half = (ACC_W + CHAN_W)'(2048);

  typedef struct packed {
    logic   update;
    logic   poisoned;
    acc_t   alpha;
    acc_t   red;
    chan_t  color_r;
    chan_t  color_g;
    chan_t  color_b;
    index_t index;
  } stage_t;

  stage_t stage_q[1:Stages];
  logic [Stages:1] valid_q;
  acc_t early_alpha_q[EarlyStage:Stages];
  acc_t early_red_q[EarlyStage:Stages];
  logic taken;
  logic update;
  logic mip;
  acc_t transparency;
  logic [ACC_W+CHAN_W-1:0] alpha_product;
  acc_t weight;
  logic [ACC_W+CHAN_W-1:0] color_product[3];
  acc_t base[3];
  acc_t blended[3];
  logic unused_valid;
  logic [2:0] unused_color_valid;

  assign mip = mode_i != MODE_COMPOSITE;

  // Decide whether the sample is taken
  // MIP and MinIP take every sample, also one that leaves its ray as it is.
  assign taken = shade_i.take && (mip || alpha_i[ACC_W-1:4] < threshold_i);

  // Decide whether the sample changes the ray
  always_comb begin
    if (!mip || alpha_i == '0) update = taken;
    else if (mode_i == MODE_MIP) update = taken && shade_i.index > red_i[ACC_W-1:4];
    else update = taken && shade_i.index < red_i[ACC_W-1:4];
  end

  assign transparency = ACC_ONE - alpha_i;

  // Multiply transparency by opacity
  mvr_mul #(
      .A_W   (ACC_W),
      .B_W   (CHAN_W),
      .SIGNED(1'b0)
  ) u_alpha_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_i),
      .a_i    (transparency),
      .b_i    ((update && !mip) ? shade_i.alpha : '0),
      .valid_o(unused_valid),
      .p_o    (alpha_product)
  );

  // Carry the sample
  always_ff @(posedge clk_i) begin
    stage_q[1] <= '{
        update: update,
        poisoned: shade_i.poisoned,
        alpha: alpha_i,
        red: red_i,
        color_r: shade_i.red,
        color_g: shade_i.green,
        color_b: shade_i.blue,
        index: shade_i.index
    };
    for (int unsigned stage = 2; stage <= Stages; stage++) stage_q[stage] <= stage_q[stage-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      taken_o       <= 1'b0;
      poison_used_o <= 1'b0;
    end else begin
      valid_q       <= {valid_q[Stages-1:1], valid_i};
      taken_o       <= valid_i && taken;
      poison_used_o <= valid_i && taken && shade_i.poisoned;
    end
  end

  assign weight = ACC_W'((alpha_product + Half) >> 12);

  // Form the new alpha
  always_ff @(posedge clk_i) begin
    if (!mip) begin
      early_alpha_q[EarlyStage] <= stage_q[AlphaLatency].alpha + weight;
      early_red_q[EarlyStage]   <= stage_q[AlphaLatency].red;
    end else if (stage_q[AlphaLatency].update) begin
      early_alpha_q[EarlyStage] <= ACC_ONE;
      early_red_q[EarlyStage]   <= {stage_q[AlphaLatency].index, 4'h0};
    end else begin
      early_alpha_q[EarlyStage] <= stage_q[AlphaLatency].alpha;
      early_red_q[EarlyStage]   <= stage_q[AlphaLatency].red;
    end
    for (int unsigned stage = EarlyStage + 1; stage <= Stages; stage++) begin
      early_alpha_q[stage] <= early_alpha_q[stage-1];
      early_red_q[stage]   <= early_red_q[stage-1];
    end
  end

  for (genvar index = 0; index < 4; index++) begin : g_early
    assign early_alpha_o[index] = early_alpha_q[EarlyStage+index];
    assign early_red_o[index]   = early_red_q[EarlyStage+index];
  end

  // Multiply the weight by each colour
  for (genvar channel = 0; channel < 3; channel++) begin : g_color
    chan_t color;
    assign color = channel == 0 ? stage_q[AlphaLatency].color_r :
        channel == 1 ? stage_q[AlphaLatency].color_g : stage_q[AlphaLatency].color_b;
    mvr_mul #(
        .A_W   (ACC_W),
        .B_W   (CHAN_W),
        .SIGNED(1'b0)
    ) u_color_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[AlphaLatency]),
        .a_i    (weight),
        .b_i    (color),
        .valid_o(unused_color_valid[channel]),
        .p_o    (color_product[channel])
    );
  end

  assign base[0] = base_red_i;
  assign base[1] = base_green_i;
  assign base[2] = base_blue_i;

  // Accumulate colour, or replace it with the index in MIP and MinIP
  always_comb begin
    for (int unsigned channel = 0; channel < 3; channel++) begin
      if (!mip) blended[channel] = base[channel] + ACC_W'((color_product[channel] + Half) >> 12);
      else if (stage_q[ColorStage].update) blended[channel] = {stage_q[ColorStage].index, 4'h0};
      else blended[channel] = base[channel];
    end
  end

  always_ff @(posedge clk_i) begin
    result_o <= {early_alpha_q[ColorStage], blended[2], blended[1], blended[0]};
  end

`ifndef SYNTHESIS
  initial begin
    assert (EarlyStage <= 4)
    else $fatal(1, "new alpha is late for a ray returning after four cycles");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> alpha_i <= ACC_ONE)
  else $error("ray alpha above one");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_q[EarlyStage] |-> early_alpha_q[EarlyStage] >= stage_q[EarlyStage].alpha &&
      early_alpha_q[EarlyStage] <= ACC_ONE)
  else $error("alpha decreased or passed one");
`endif

endmodule
