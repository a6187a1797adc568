// Crop slab and cut plane test

module mvr_cl_region #(
    localparam int unsigned CUT_P_W = mvr_pkg::POS_W - 24,
    localparam int unsigned LATENCY = mvr_pkg::mul_latency(16, CUT_P_W, 1'b1) + 3
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  mvr_pkg::job_cfg_t                         job_i,
    input  logic                                      valid_i,
    input  mvr_pkg::bp_coord_t                        u_i,
    input  mvr_pkg::bp_coord_t                        v_i,
    input  logic               [mvr_pkg::PLANE_W-1:0] m_i,
    input  mvr_pkg::pos_t                             fx_i,
    input  mvr_pkg::pos_t                             fy_i,
    output logic                                      remove_o
);

  import mvr_pkg::*;

  localparam int unsigned CutLatency = mul_latency(16, CUT_P_W, 1'b1);
  localparam int unsigned ProductW = 16 + CUT_P_W;
  localparam int unsigned SumW = ProductW + 2;

  pos_t x;
  pos_t y;
  pos_t z;
  pos_t step;
  pos_t object_q[3];
  logic valid_q;
  logic [LATENCY:2] crop_remove_q;
  logic signed [ProductW-1:0] product[3];
  logic signed [SumW-1:0] distance_q;
  logic cut_remove_q;
  logic [2:0] unused_valid;
  logic signed [PLANE_W+2:0] offset;

  // Place the sample on its plane in permuted axes
  always_comb begin
    x = pos_t'({u_i, 28'h0}) + fx_i;
    y = pos_t'({v_i, 28'h0}) + fy_i;
    offset = $signed({2'b00, m_i, 1'b1}) - $signed((PLANE_W + 3)'(1) << job_i.desc.ss_log2);
    step = pos_t'(offset) <<< (27 - 32'(job_i.desc.ss_log2));
    if (job_i.setup.dir_neg) z = pos_t'({job_i.setup.pz - 1'b1, 28'h0}) - step;
    else z = step;
  end

  // Return to object axes
  always_ff @(posedge clk_i) begin
    case (job_i.setup.major)
      AXIS_X: begin
        object_q[0] <= z;
        object_q[1] <= x;
        object_q[2] <= y;
      end
      AXIS_Y: begin
        object_q[0] <= y;
        object_q[1] <= z;
        object_q[2] <= x;
      end
      default: begin
        object_q[0] <= x;
        object_q[1] <= y;
        object_q[2] <= z;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= valid_i;
  end

  // Crop slab against Q12.4 bounds
  always_ff @(posedge clk_i) begin
    logic in_slab;
    crop_range_t range;
    in_slab = 1'b1;
    for (int unsigned axis = 0; axis < 3; axis++) begin
      range = axis == 0 ? job_i.desc.crop_x : axis == 1 ? job_i.desc.crop_y : job_i.desc.crop_z;
      if (object_q[axis] < (pos_t'(range.lo) <<< 24) || object_q[axis] > (pos_t'(range.hi) <<< 24))
        in_slab = 1'b0;
    end
    case (job_i.desc.crop_mode)
      CROP_INSIDE: crop_remove_q[2] <= !in_slab;
      CROP_OUTSIDE: crop_remove_q[2] <= in_slab;
      default: crop_remove_q[2] <= 1'b0;
    endcase
    for (int unsigned stage = 3; stage <= LATENCY; stage++) begin
      crop_remove_q[stage] <= crop_remove_q[stage-1];
    end
  end

  // Cut plane distance from floor(p * 16)
  for (genvar axis = 0; axis < 3; axis++) begin : g_cut
    logic signed [15:0] coefficient;
    assign coefficient = axis == 0 ? job_i.desc.cut_a : axis == 1 ? job_i.desc.cut_b :
        job_i.desc.cut_c;
    mvr_mul #(
        .A_W   (16),
        .B_W   (CUT_P_W),
        .SIGNED(1'b1)
    ) u_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q),
        .a_i    (coefficient),
        .b_i    (object_q[axis][POS_W-1:24]),
        .valid_o(unused_valid[axis]),
        .p_o    (product[axis])
    );
  end

  always_ff @(posedge clk_i) begin
    distance_q <= SumW'(product[0]) + SumW'(product[1]) + SumW'(product[2]);
    case (job_i.desc.cut_mode)
      CUT_BETWEEN:
      cut_remove_q <= distance_q < SumW'(job_i.desc.cut_near) ||
          distance_q > SumW'(job_i.desc.cut_far);
      CUT_OUTSIDE:
      cut_remove_q <= distance_q >= SumW'(job_i.desc.cut_near) &&
          distance_q <= SumW'(job_i.desc.cut_far);
      default: cut_remove_q <= 1'b0;
    endcase
  end

  assign remove_o = crop_remove_q[LATENCY] || cut_remove_q;

  logic unused_job;
  assign unused_job = ^{job_i.ring_slot, unused_valid};

`ifndef SYNTHESIS
  initial begin
    assert (LATENCY == CutLatency + 3)
    else $fatal(1, "region latency mismatch");
  end
`endif

endmodule
