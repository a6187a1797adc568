// Gradient lane

module mvr_gr_lane #(
    localparam int unsigned LATENCY = mvr_pkg::gr_lane_latency()
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  mvr_pkg::job_cfg_t    job_cfg_i,
    input  logic                 valid_i,
    input  mvr_pkg::gr_stencil_t stencil_i,
    output logic                 valid_o,
    output mvr_pkg::lane_grad_t  grad_o
);

  import mvr_pkg::*;

  localparam int unsigned DiffW = GR_DIFF_W;
  localparam int unsigned WideW = GR_DIFF_W + 2;
  localparam int unsigned AbsW = GR_ABS_W;
  localparam int unsigned StepW = GR_STEP_W;
  localparam int unsigned SumW = GR_SQ_SUM_W;
  localparam int unsigned RootW = (SumW + 1) / 2;
  localparam int unsigned ShearProductW = SHEAR_W + DiffW;
  localparam int unsigned NumeratorW = AbsW + 1 + 9;
  localparam int unsigned ShearLatency = mul_latency(SHEAR_W, DiffW, 1'b1);
  localparam int unsigned SquareLatency = mul_latency(StepW, StepW, 1'b0);
  localparam int unsigned SqrtLatency = sqrt_latency(SumW);
  localparam int unsigned DivLatency = div_pipe_latency(CUBE_Q_W);
  localparam int unsigned MagnitudePath = SquareLatency + 1 + SqrtLatency + 1;
  localparam logic signed [ShearProductW-1:0] ShearHalf = ShearProductW'(1) <<< (SHEAR_FRAC - 1);
  localparam logic [AbsW-1:0] StepHalf = AbsW'(1) << (SAMPLE_FRAC - 1);

  typedef logic signed [DiffW-1:0] diff_t;
  typedef logic signed [WideW-1:0] wide_t;
  typedef logic [AbsW-1:0] abs_t;
  typedef logic [StepW-1:0] step_t;

  typedef struct packed {
    lane_sample_t centre;
    diff_t        gx;
    diff_t        gy;
    wide_t        gw;
  } diff_stage_t;

  typedef struct packed {
    lane_sample_t centre;
    logic [2:0]   face;
    logic         zero;
  } object_stage_t;

  // Differences
  logic                              valid1_q;
  diff_stage_t                       diff1_q;
  fine_t                             centre_fine;
  fine_t                             x_low;
  fine_t                             x_high;
  fine_t                             y_low;
  fine_t                             y_high;
  fine_t                             w_low;
  fine_t                             w_high;
  diff_t                             w_diff;

  // Shear removal
  logic                              shear_valid_x;
  logic                              shear_valid_y;
  logic          [ShearProductW-1:0] shear_x;
  logic          [ShearProductW-1:0] shear_y;
  diff_stage_t                       diff2;
  logic                              round_valid_q;
  diff_stage_t                       round_q;
  grad_t                             shear_x_round_q;
  grad_t                             shear_y_round_q;
  logic                              valid3_q;
  lane_sample_t                      centre3_q;
  grad_t                             gx3_q;
  grad_t                             gy3_q;
  grad_t                             gz3_q;
  grad_t                             gz_removed;

  // Object axes and major component
  logic                              valid4_q;
  object_stage_t                     object4_q;
  step_t                             step4_q         [3];
  logic          [   NumeratorW-1:0] numerator_a4_q;
  logic          [   NumeratorW-1:0] numerator_b4_q;
  abs_t                              major4_q;
  grad_t                             object_grad     [3];
  abs_t                              object_abs      [3];
  logic          [              1:0] major_axis;
  grad_t                             major_grad;
  abs_t                              major_abs;
  grad_t                             minor_a;
  grad_t                             minor_b;

  // Magnitude and cube map
  logic          [              2:0] square_valid;
  logic          [      2*StepW-1:0] square          [3];
  logic                              valid6_q;
  logic          [         SumW-1:0] sum6_q;
  logic                              root_valid;
  logic          [        RootW-1:0] root;
  logic          [              1:0] div_valid;
  logic          [     CUBE_Q_W-1:0] quotient_a;
  logic          [     CUBE_Q_W-1:0] quotient_b;
  logic          [   2*CUBE_Q_W-1:0] cube_aligned;
  object_stage_t                     object_aligned;
  logic                              valid8_q;
  lane_grad_t                        grad8_q;
  logic          [        RootW-1:0] scaled;

  // Replace missing neighbours by the centre
  assign centre_fine = {stencil_i.centre.value, stencil_i.centre.frac};
  assign x_low = stencil_i.x_low.exists ? stencil_i.x_low.fine : centre_fine;
  assign x_high = stencil_i.x_high.exists ? stencil_i.x_high.fine : centre_fine;
  assign y_low = stencil_i.y_low.exists ? stencil_i.y_low.fine : centre_fine;
  assign y_high = stencil_i.y_high.exists ? stencil_i.y_high.fine : centre_fine;
  assign w_low = stencil_i.w_low.exists ? stencil_i.w_low.fine : centre_fine;
  assign w_high = stencil_i.w_high.exists ? stencil_i.w_high.fine : centre_fine;
  assign w_diff = diff_t'({1'b0, w_high}) - diff_t'({1'b0, w_low});

  // Take central differences
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid1_q <= 1'b0;
    else valid1_q <= valid_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      diff1_q.centre <= stencil_i.centre;
      diff1_q.gx     <= diff_t'({1'b0, x_high}) - diff_t'({1'b0, x_low});
      diff1_q.gy     <= diff_t'({1'b0, y_high}) - diff_t'({1'b0, y_low});
      diff1_q.gw     <= wide_t'(w_diff) <<< job_cfg_i.desc.ss_log2;
    end
  end

  // Multiply by the shear
  mvr_mul #(
      .A_W   (SHEAR_W),
      .B_W   (DiffW),
      .SIGNED(1'b1)
  ) u_shear_x (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid1_q),
      .a_i    (job_cfg_i.setup.sx),
      .b_i    (diff1_q.gx),
      .valid_o(shear_valid_x),
      .p_o    (shear_x)
  );

  mvr_mul #(
      .A_W   (SHEAR_W),
      .B_W   (DiffW),
      .SIGNED(1'b1)
  ) u_shear_y (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid1_q),
      .a_i    (job_cfg_i.setup.sy),
      .b_i    (diff1_q.gy),
      .valid_o(shear_valid_y),
      .p_o    (shear_y)
  );

  mvr_gr_delay #(
      .T    (diff_stage_t),
      .DEPTH(ShearLatency)
  ) u_diff_delay (
      .clk_i (clk_i),
      .data_i(diff1_q),
      .data_o(diff2)
  );

  // Round the shear terms
  // They take a cycle of their own, because the 28-bit differences left too little time
  // for rounding, both subtractions and the sign in one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) round_valid_q <= 1'b0;
    else round_valid_q <= shear_valid_x;
  end

  always_ff @(posedge clk_i) begin
    if (shear_valid_x) begin
      round_q         <= diff2;
      shear_x_round_q <= grad_t'(($signed(shear_x) + ShearHalf) >>> SHEAR_FRAC);
      shear_y_round_q <= grad_t'(($signed(shear_y) + ShearHalf) >>> SHEAR_FRAC);
    end
  end

  // Remove the shear from the step difference
  always_comb begin
    gz_removed = grad_t'(round_q.gw) - shear_x_round_q - shear_y_round_q;
    if (job_cfg_i.setup.dir_neg) gz_removed = -gz_removed;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid3_q <= 1'b0;
    else valid3_q <= round_valid_q;
  end

  always_ff @(posedge clk_i) begin
    if (round_valid_q) begin
      centre3_q <= round_q.centre;
      gx3_q     <= grad_t'(round_q.gx);
      gy3_q     <= grad_t'(round_q.gy);
      gz3_q     <= gz_removed;
    end
  end

  // Permute back to object axes
  always_comb begin
    case (job_cfg_i.setup.major)
      AXIS_X: begin
        object_grad[0] = gz3_q;
        object_grad[1] = gx3_q;
        object_grad[2] = gy3_q;
      end
      AXIS_Y: begin
        object_grad[0] = gy3_q;
        object_grad[1] = gz3_q;
        object_grad[2] = gx3_q;
      end
      default: begin
        object_grad[0] = gx3_q;
        object_grad[1] = gy3_q;
        object_grad[2] = gz3_q;
      end
    endcase
    for (int unsigned axis = 0; axis < 3; axis++) begin
      object_abs[axis] = object_grad[axis][GRAD_W-1] ? abs_t'(-object_grad[axis]) :
          abs_t'(object_grad[axis]);
    end
  end

  // Pick the major component, ties to Z and then Y
  always_comb begin
    if (object_abs[2] >= object_abs[0] && object_abs[2] >= object_abs[1]) major_axis = 2'd2;
    else if (object_abs[1] >= object_abs[0]) major_axis = 2'd1;
    else major_axis = 2'd0;
    case (major_axis)
      2'd0: begin
        major_grad = object_grad[0];
        major_abs  = object_abs[0];
        minor_a    = object_grad[1];
        minor_b    = object_grad[2];
      end
      2'd1: begin
        major_grad = object_grad[1];
        major_abs  = object_abs[1];
        minor_a    = object_grad[2];
        minor_b    = object_grad[0];
      end
      default: begin
        major_grad = object_grad[2];
        major_abs  = object_abs[2];
        minor_a    = object_grad[0];
        minor_b    = object_grad[1];
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid4_q <= 1'b0;
    else valid4_q <= valid3_q;
  end

  always_ff @(posedge clk_i) begin
    if (valid3_q) begin
      object4_q.centre <= centre3_q;
      object4_q.face   <= {major_axis, major_grad[GRAD_W-1]};
      object4_q.zero   <= major_abs == '0;
      for (int unsigned axis = 0; axis < 3; axis++) begin
        step4_q[axis] <= StepW'((object_abs[axis] + StepHalf) >> SAMPLE_FRAC);
      end
      major4_q       <= major_abs;
      numerator_a4_q <= NumeratorW'(GRAD_W'(minor_a) + GRAD_W'(major_abs)) << 9;
      numerator_b4_q <= NumeratorW'(GRAD_W'(minor_b) + GRAD_W'(major_abs)) << 9;
    end
  end

  // Square and sum the components rounded to whole steps
  for (genvar axis = 0; axis < 3; axis++) begin : g_square
    mvr_mul #(
        .A_W   (StepW),
        .B_W   (StepW),
        .SIGNED(1'b0)
    ) u_square (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid4_q),
        .a_i    (step4_q[axis]),
        .b_i    (step4_q[axis]),
        .valid_o(square_valid[axis]),
        .p_o    (square[axis])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid6_q <= 1'b0;
    else valid6_q <= square_valid[0];
  end

  always_ff @(posedge clk_i) begin
    if (square_valid[0]) sum6_q <= SumW'(square[0]) + SumW'(square[1]) + SumW'(square[2]);
  end

  mvr_sqrt #(
      .IN_W(SumW)
  ) u_sqrt (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid6_q),
      .radicand_i(sum6_q),
      .valid_o   (root_valid),
      .root_o    (root)
  );

  // Divide the minor components by the major one
  mvr_div_pipe #(
      .N_W(NumeratorW),
      .D_W(AbsW),
      .Q_W(CUBE_Q_W)
  ) u_div_a (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid4_q),
      .dividend_i(numerator_a4_q),
      .divisor_i (major4_q),
      .valid_o   (div_valid[0]),
      .quotient_o(quotient_a)
  );

  mvr_div_pipe #(
      .N_W(NumeratorW),
      .D_W(AbsW),
      .Q_W(CUBE_Q_W)
  ) u_div_b (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid4_q),
      .dividend_i(numerator_b4_q),
      .divisor_i (major4_q),
      .valid_o   (div_valid[1]),
      .quotient_o(quotient_b)
  );

  // Line up the quotients and the components with the root
  mvr_gr_delay #(
      .T    (logic [2*CUBE_Q_W-1:0]),
      .DEPTH(MagnitudePath - 1 - DivLatency)
  ) u_cube_delay (
      .clk_i (clk_i),
      .data_i({quotient_a, quotient_b}),
      .data_o(cube_aligned)
  );

  mvr_gr_delay #(
      .T    (object_stage_t),
      .DEPTH(MagnitudePath - 1)
  ) u_object_delay (
      .clk_i (clk_i),
      .data_i(object4_q),
      .data_o(object_aligned)
  );

  // Scale the magnitude to the GM index
  assign scaled = root >> job_cfg_i.desc.gm_shift;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid8_q <= 1'b0;
    else valid8_q <= root_valid;
  end

  always_ff @(posedge clk_i) begin
    if (root_valid) begin
      grad8_q.s <= object_aligned.centre;
      grad8_q.gm_index <= scaled > RootW'(255) ? 8'd255 : 8'(scaled);
      grad8_q.face <= object_aligned.face;
      grad8_q.qa <= object_aligned.zero ? CUBE_Q_W'(512) : cube_aligned[2*CUBE_Q_W-1-:CUBE_Q_W];
      grad8_q.qb <= object_aligned.zero ? CUBE_Q_W'(512) : cube_aligned[CUBE_Q_W-1:0];
    end
  end

  assign valid_o = valid8_q;
  assign grad_o  = grad8_q;

  // Fields read elsewhere
  logic unused_inputs;
  assign unused_inputs = ^{job_cfg_i, shear_valid_y, square_valid[2:1], div_valid};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##(LATENCY) valid_o)
  else $error("gradient lane lost a sample");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid4_q |->
                   numerator_a4_q <= NumeratorW'(major4_q) << 10 &&
                   numerator_b4_q <= NumeratorW'(major4_q) << 10)
  else $error("minor component larger than the major one");
`endif

endmodule
