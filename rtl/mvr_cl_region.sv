// Crop slab and cut plane test

module mvr_cl_region #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    localparam int unsigned CUT_P_W = mvr_pkg::POS_W - 24,
    localparam int unsigned LATENCY = mvr_pkg::mul_latency(16, CUT_P_W, 1'b1) + 5
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  mvr_pkg::job_cfg_t                         job_i,
    input  logic                                      valid_i,
    input  mvr_pkg::bp_coord_t                        u0_i,
    input  mvr_pkg::bp_coord_t                        v_i,
    input  logic               [mvr_pkg::PLANE_W-1:0] m_i,
    input  mvr_pkg::pos_t                             fx_i,
    input  mvr_pkg::pos_t                             fy_i,
    output logic               [       CFG.npipe-1:0] remove_o
);

  import mvr_pkg::*;

  localparam int unsigned Npipe = CFG.npipe;
  localparam int unsigned CutLatency = mul_latency(16, CUT_P_W, 1'b1);
  localparam int unsigned ProductW = 16 + CUT_P_W;
  localparam int unsigned LowW = 17;
  localparam int unsigned HighW = ProductW - LowW;
  localparam int unsigned PartSumW = HighW + 4;
  localparam int unsigned LaneOffsetW = 24;
  localparam int unsigned OffsetW = PLANE_W + 3;
  localparam int unsigned StPosition = 2;
  localparam int unsigned StCrop = StPosition + 2;
  localparam int unsigned StProduct = StPosition + CutLatency;

  typedef logic signed [PartSumW-1:0] part_t;

  // ---------------------------------------------------------------------
  // Job constants in permuted axes and per lane
  // ---------------------------------------------------------------------

  // Lanes differ only in x, by whole voxels, so the lane's share of the cut distance and its
  // x bounds are job constants. They settle three cycles after the job changes, long before
  // the first sample of a job arrives.
  logic signed [15:0] coefficient[3];
  crop_range_t range[3];
  logic signed [15:0] x_coefficient_q;
  pos_t y_lo_q;
  pos_t y_hi_q;
  pos_t z_lo_q;
  pos_t z_hi_q;
  pos_t x_lo_q[Npipe];
  pos_t x_hi_q[Npipe];
  logic signed [LaneOffsetW-1:0] lane_offset_q[Npipe];
  part_t near_low_q[Npipe];
  part_t near_high_q[Npipe];
  part_t far_low_q[Npipe];
  part_t far_high_q[Npipe];

  // Map the object axes to x, y and z
  always_comb begin
    case (job_i.setup.major)
      AXIS_X: begin
        coefficient = '{job_i.desc.cut_b, job_i.desc.cut_c, job_i.desc.cut_a};
        range = '{job_i.desc.crop_y, job_i.desc.crop_z, job_i.desc.crop_x};
      end
      AXIS_Y: begin
        coefficient = '{job_i.desc.cut_c, job_i.desc.cut_a, job_i.desc.cut_b};
        range = '{job_i.desc.crop_z, job_i.desc.crop_x, job_i.desc.crop_y};
      end
      default: begin
        coefficient = '{job_i.desc.cut_a, job_i.desc.cut_b, job_i.desc.cut_c};
        range = '{job_i.desc.crop_x, job_i.desc.crop_y, job_i.desc.crop_z};
      end
    endcase
  end

  always_ff @(posedge clk_i) begin
    x_coefficient_q <= coefficient[0];
    y_lo_q <= pos_t'(range[1].lo) <<< 24;
    y_hi_q <= pos_t'(range[1].hi) <<< 24;
    z_lo_q <= pos_t'(range[2].lo) <<< 24;
    z_hi_q <= pos_t'(range[2].hi) <<< 24;
    for (int unsigned lane = 0; lane < Npipe; lane++) begin
      x_lo_q[lane] <= (pos_t'(range[0].lo) <<< 24) - (pos_t'(lane) <<< 28);
      x_hi_q[lane] <= (pos_t'(range[0].hi) <<< 24) - (pos_t'(lane) <<< 28);
    end
  end

  // Find each lane's cut offset, 16 * lane * the x coefficient
  always_ff @(posedge clk_i) begin
    logic signed [LaneOffsetW-1:0] sum;
    for (int unsigned lane = 0; lane < Npipe; lane++) begin
      sum = '0;
      for (int unsigned position = 0; position < 4; position++) begin
        if (lane[position]) sum = sum + (LaneOffsetW'(x_coefficient_q) <<< (position + 4));
      end
      lane_offset_q[lane] <= sum;
    end
  end

  // Fold each lane's offset into the two bounds, in low and high halves
  always_ff @(posedge clk_i) begin
    logic signed [ProductW-1:0] lane_distance;
    for (int unsigned lane = 0; lane < Npipe; lane++) begin
      lane_distance = ProductW'(lane_offset_q[lane]);
      near_low_q[lane] <= part_t'(lane_distance[LowW-1:0]) - part_t'(job_i.desc.cut_near[LowW-1:0]);
      near_high_q[lane] <= part_t'($signed(
          lane_distance[ProductW-1:LowW]
      )) - part_t'($signed(
          job_i.desc.cut_near[31:LowW]
      ));
      far_low_q[lane] <= part_t'(job_i.desc.cut_far[LowW-1:0]) - part_t'(lane_distance[LowW-1:0]);
      far_high_q[lane] <= part_t'($signed(
          job_i.desc.cut_far[31:LowW]
      )) - part_t'($signed(
          lane_distance[ProductW-1:LowW]
      ));
    end
  end

  // ---------------------------------------------------------------------
  // Sample position of lane 0 in permuted axes
  // ---------------------------------------------------------------------

  bp_coord_t u0_q;
  bp_coord_t v_q;
  pos_t fx_q;
  pos_t fy_q;
  logic signed [OffsetW-1:0] offset;
  pos_t step_q;
  pos_t z_front_q;
  pos_t x_q;
  pos_t y_q;
  pos_t z_q;
  logic [StPosition:1] valid_q;

  assign offset = $signed({2'b00, m_i, 1'b1}) - $signed(OffsetW'(1) << job_i.desc.ss_log2);

  // Find the step of the plane and the front slice position
  always_ff @(posedge clk_i) begin
    u0_q <= u0_i;
    v_q  <= v_i;
    fx_q <= fx_i;
    fy_q <= fy_i;
    case (job_i.desc.ss_log2)
      2'd0: step_q <= pos_t'(offset) <<< 27;
      2'd1: step_q <= pos_t'(offset) <<< 26;
      default: step_q <= pos_t'(offset) <<< 25;
    endcase
    z_front_q <= pos_t'({job_i.setup.pz - 1'b1, 28'h0});
  end

  // Place the sample on its plane
  always_ff @(posedge clk_i) begin
    x_q <= pos_t'({u0_q, 28'h0}) + fx_q;
    y_q <= pos_t'({v_q, 28'h0}) + fy_q;
    if (job_i.setup.dir_neg) z_q <= z_front_q - step_q;
    else z_q <= step_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else valid_q <= {valid_q[StPosition-1:1], valid_i};
  end

  // ---------------------------------------------------------------------
  // Crop slab against Q12.4 bounds
  // ---------------------------------------------------------------------

  logic inside_yz_q;
  logic [Npipe-1:0] inside_x_q;
  logic [Npipe-1:0] crop_remove_q[StCrop:LATENCY];

  always_ff @(posedge clk_i) begin
    inside_yz_q <= y_q >= y_lo_q && y_q <= y_hi_q && z_q >= z_lo_q && z_q <= z_hi_q;
    for (int unsigned lane = 0; lane < Npipe; lane++) begin
      inside_x_q[lane] <= x_q >= x_lo_q[lane] && x_q <= x_hi_q[lane];
    end
  end

  always_ff @(posedge clk_i) begin
    case (job_i.desc.crop_mode)
      CROP_INSIDE: crop_remove_q[StCrop] <= ~({Npipe{inside_yz_q}} & inside_x_q);
      CROP_OUTSIDE: crop_remove_q[StCrop] <= {Npipe{inside_yz_q}} & inside_x_q;
      default: crop_remove_q[StCrop] <= '0;
    endcase
    for (int unsigned stage = StCrop + 1; stage <= LATENCY; stage++) begin
      crop_remove_q[stage] <= crop_remove_q[stage-1];
    end
  end

  // ---------------------------------------------------------------------
  // Cut plane distance from floor(p * 16)
  // ---------------------------------------------------------------------

  logic signed [ProductW-1:0] product[3];
  logic [2:0] unused_valid;
  part_t product_low;
  part_t product_high;
  part_t near_low_sum_q[Npipe];
  part_t near_high_sum_q[Npipe];
  part_t far_low_sum_q[Npipe];
  part_t far_high_sum_q[Npipe];
  logic [Npipe-1:0] below_q;
  logic [Npipe-1:0] above_q;
  logic [Npipe-1:0] cut_remove_q;
  pos_t position[3];

  assign position = '{x_q, y_q, z_q};

  for (genvar axis = 0; axis < 3; axis++) begin : g_cut
    mvr_mul #(
        .A_W   (16),
        .B_W   (CUT_P_W),
        .SIGNED(1'b1)
    ) u_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_q[StPosition]),
        .a_i    (coefficient[axis]),
        .b_i    (position[axis][POS_W-1:24]),
        .valid_o(unused_valid[axis]),
        .p_o    (product[axis])
    );
  end

  // Sum the products of lane 0 in low and high halves
  // A full-width sum and compare does not fit one cycle, so the halves are summed apart with
  // each lane's constants, and only the high half takes the low half's carry, one cycle later.
  always_comb begin
    product_low  = '0;
    product_high = '0;
    for (int unsigned axis = 0; axis < 3; axis++) begin
      product_low  = product_low + part_t'(product[axis][LowW-1:0]);
      product_high = product_high + part_t'($signed(product[axis][ProductW-1:LowW]));
    end
  end

  // Compare each lane's distance with both bounds
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < Npipe; lane++) begin
      near_low_sum_q[lane] <= product_low + near_low_q[lane];
      near_high_sum_q[lane] <= product_high + near_high_q[lane];
      far_low_sum_q[lane] <= far_low_q[lane] - product_low;
      far_high_sum_q[lane] <= far_high_q[lane] - product_high;
      below_q[lane] <= near_high_sum_q[lane] + (near_low_sum_q[lane] >>> LowW) < 0;
      above_q[lane] <= far_high_sum_q[lane] + (far_low_sum_q[lane] >>> LowW) < 0;
    end
    case (job_i.desc.cut_mode)
      CUT_BETWEEN: cut_remove_q <= below_q | above_q;
      CUT_OUTSIDE: cut_remove_q <= ~below_q & ~above_q;
      default: cut_remove_q <= '0;
    endcase
  end

  assign remove_o = crop_remove_q[LATENCY] | cut_remove_q;

  logic unused_job;
  assign unused_job = ^{job_i.ring_slot, unused_valid};

`ifndef SYNTHESIS
  initial begin
    assert (LATENCY == StProduct + 3 && Npipe <= 16)
    else $fatal(1, "region latency mismatch or too many lanes");
  end
`endif

endmodule
