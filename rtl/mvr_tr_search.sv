// Traversal subvolume search

module mvr_tr_search
  import mvr_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned RING_ROWS = 2 * CFG.max_dim,
    parameter int unsigned WIN_W = 16,
    parameter type tile_t = logic
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         prep_i,
    input  logic                         stop_i,
    input  logic                         take_i,
    input  dim_t                         px_i,
    input  dim_t                         py_i,
    input  dim_t                         pz_i,
    input  logic       [            1:0] ss_log2_i,
    input  logic                         dir_neg_i,
    input  logic                         rows_up_i,
    input  logic                         cols_left_i,
    input  logic                         super_i,
    input  shear_t                       sx_i,
    input  shear_t                       sy_i,
    input  bp_coord_t                    bw_i,
    input  bp_coord_t                    bh_i,
    input  brick_idx_t                   brow_last_i,
    input  brick_idx_t                   bz_last_i,
    input  dim_t                         pad_i,
    input  dim_t                         x_last_org_i,
    input  dim_t                         y_last_org_i,
    input  dim_t                         y_first_end_i,
    input  logic                         short_z_i,
    input  pos_t                         fx_base_i,
    input  pos_t                         fy_base_i,
    output logic                         found_o,
    output logic                         none_o,
    output tile_t                        tile_o,
    output logic       [STRIP_IDX_W-1:0] strip_o
);

  localparam int unsigned STRIP_LOG2 = $clog2(CFG.strip_w);
  localparam int unsigned TILE = CFG.max_dim;
  localparam int unsigned RAY_W = BP_COORD_W + 3;  // signed ray and row bounds
  localparam int unsigned PLANE_OP_W = $bits(plane_idx_t) + 1;
  localparam int unsigned PRODUCT_W = PLANE_OP_W + SHEAR_W;
  localparam int unsigned PRODUCTS = 5;
  localparam int unsigned PRODUCT_IDX_W = 3;

  typedef logic signed [RAY_W-1:0] ray_t;
  typedef logic [PRODUCT_IDX_W-1:0] product_idx_t;

  typedef enum logic [2:0] {
    T_IDLE,
    T_BOUNDS,
    T_PRODUCTS,
    T_EXTREMES,
    T_RANGES,
    T_DECIDE,
    T_FOUND,
    T_NONE
  } search_e;

  // Products of the search, in issue order
  localparam product_idx_t P_FX_LO = 3'd0;
  localparam product_idx_t P_FX_HI = 3'd1;
  localparam product_idx_t P_FY_LO = 3'd2;
  localparam product_idx_t P_FY_HI = 3'd3;
  localparam product_idx_t P_FX_START = 3'd4;

  search_e search_q;
  dim_t cand_x_q;
  dim_t cand_y_q;
  dim_t cand_z0_q;
  dim_t cand_z1_q;
  dim_t end_x_q;
  dim_t end_y_q;
  pos_t x_lo_q;
  pos_t x_hi_q;
  pos_t y_lo_q;
  pos_t y_hi_q;
  plane_idx_t m_lo_q;
  plane_idx_t m_hi_q;
  plane_idx_t m_start_q;
  dim_t walk_w0_q;
  product_idx_t issue_q;
  product_idx_t return_q;
  pos_t plane_pos_q[PRODUCTS];
  pos_t fx_min_q;
  pos_t fx_max_q;
  pos_t fy_min_q;
  pos_t fy_max_q;
  ray_t u_lo_q;
  ray_t u_hi_q;
  ray_t v_lo_q;
  ray_t v_hi_q;
  tile_t found_q;
  logic [STRIP_IDX_W-1:0] found_strip_q;
  dim_t walk_start;
  logic x_wrap;
  logic y_wrap;
  logic z_wrap;
  dim_t x_next;
  dim_t y_next;
  dim_t y_after;
  logic search_step;
  logic mul_valid;
  logic signed [PLANE_OP_W-1:0] mul_a;
  shear_t mul_b;
  logic mul_out_valid;
  logic signed [PRODUCT_W-1:0] mul_p;
  pos_t mul_scaled;

  // The search runs one subvolume ahead of the walk, so the last strip of a subvolume knows
  // whether another subvolume with samples follows. Subvolumes without samples are passed
  // over here.

  // Step x tiles, then y tiles, in the drift direction, then z tiles front to back
  // Short tiles end the first y tile a brick early, and every later y tile follows on.
  assign y_after = (cand_y_q == '0) ? y_first_end_i : cand_y_q + DIM_W'(TILE);

  always_comb begin
    if (cols_left_i) begin
      x_wrap = (cand_x_q == '0);
      x_next = x_wrap ? x_last_org_i : cand_x_q - DIM_W'(TILE);
    end else begin
      x_wrap = (cand_x_q + DIM_W'(TILE) >= px_i);
      x_next = x_wrap ? '0 : cand_x_q + DIM_W'(TILE);
    end
    if (rows_up_i) begin
      y_wrap = (cand_y_q == '0);
      y_next = y_wrap ? y_last_org_i : (cand_y_q < DIM_W'(TILE)) ? '0 : cand_y_q - DIM_W'(TILE);
    end else begin
      y_wrap = (y_after >= py_i);
      y_next = y_wrap ? '0 : y_after;
    end
    z_wrap = (cand_z1_q == pz_i);
  end

  assign search_step = (search_q == T_FOUND && take_i) ||
      (search_q == T_DECIDE && (u_lo_q > u_hi_q || v_lo_q > v_hi_q) && super_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      search_q <= T_IDLE;
      issue_q  <= '0;
      return_q <= '0;
    end else if (stop_i) begin
      search_q <= T_IDLE;
    end else begin
      unique case (search_q)
        T_IDLE: if (prep_i) search_q <= T_BOUNDS;
        T_BOUNDS: begin
          issue_q  <= '0;
          return_q <= '0;
          search_q <= T_PRODUCTS;
        end
        T_PRODUCTS: begin
          if (mul_valid) issue_q <= issue_q + 1'b1;
          if (mul_out_valid) return_q <= return_q + 1'b1;
          if (mul_out_valid && return_q == product_idx_t'(PRODUCTS - 1)) search_q <= T_EXTREMES;
        end
        T_EXTREMES: search_q <= T_RANGES;
        T_RANGES: search_q <= T_DECIDE;
        T_DECIDE: begin
          if (!search_step) search_q <= T_FOUND;
          else if (x_wrap && y_wrap && z_wrap) search_q <= T_NONE;
          else search_q <= T_BOUNDS;
        end
        T_FOUND: begin
          if (search_step) search_q <= (x_wrap && y_wrap && z_wrap) ? T_NONE : T_BOUNDS;
        end
        default: ;
      endcase
    end
  end

  // Move to the next candidate
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_x_q  <= '0;
      cand_y_q  <= '0;
      cand_z0_q <= '0;
      cand_z1_q <= '0;
    end else if (prep_i) begin
      cand_x_q  <= cols_left_i ? x_last_org_i : '0;
      cand_y_q  <= rows_up_i ? y_last_org_i : '0;
      cand_z0_q <= '0;
      if (short_z_i) cand_z1_q <= DIM_W'(TILE - 4);
      else if (dir_neg_i) cand_z1_q <= ((pz_i - 1'b1) & DIM_W'(TILE - 1)) + 1'b1;
      else cand_z1_q <= (pz_i > DIM_W'(TILE)) ? DIM_W'(TILE) : pz_i;
    end else if (search_step) begin
      cand_x_q <= x_next;
      if (x_wrap) cand_y_q <= y_next;
      if (x_wrap && y_wrap && !z_wrap) begin
        cand_z0_q <= cand_z1_q;
        cand_z1_q <= (pz_i - cand_z1_q > DIM_W'(TILE)) ? cand_z1_q + DIM_W'(TILE) : pz_i;
      end
    end
  end

  assign walk_start = (cand_z0_q >= DIM_W'(4)) ? cand_z0_q - DIM_W'(4) : '0;

  // Bound the candidate's cells and planes
  // A cell of -1 belongs to the first tile, and samples stop half a voxel short of the
  // far face, so the outer edges of the volume are -1/2 and N - 1/2.
  always_ff @(posedge clk_i) begin
    if (search_q == T_BOUNDS) begin
      end_x_q <= (px_i - cand_x_q > DIM_W'(TILE)) ? cand_x_q + DIM_W'(TILE) : px_i;
      end_y_q <= (y_after < py_i) ? y_after : py_i;
      x_lo_q <= (cand_x_q == '0) ? -(POS_W'(1) <<< (POS_FRAC - 1)) : POS_W'(cand_x_q) <<< POS_FRAC;
      y_lo_q <= (cand_y_q == '0) ? -(POS_W'(1) <<< (POS_FRAC - 1)) : POS_W'(cand_y_q) <<< POS_FRAC;
      x_hi_q <= (px_i - cand_x_q > DIM_W'(TILE)) ? POS_W'(cand_x_q + DIM_W'(TILE)) <<< POS_FRAC :
          (POS_W'(px_i) <<< POS_FRAC) - (POS_W'(1) <<< (POS_FRAC - 1));
      y_hi_q <= (y_after < py_i) ? POS_W'(y_after) <<< POS_FRAC :
          (POS_W'(py_i) <<< POS_FRAC) - (POS_W'(1) <<< (POS_FRAC - 1));
      m_lo_q <= (cand_z0_q == '0) ? '0 :
          (plane_idx_t'(cand_z0_q) << ss_log2_i) + ((plane_idx_t'(1) << ss_log2_i) >> 1);
      m_hi_q <= (cand_z1_q == pz_i) ? (plane_idx_t'(pz_i) << ss_log2_i) - 1'b1 :
          (plane_idx_t'(cand_z1_q) << ss_log2_i) + ((plane_idx_t'(1) << ss_log2_i) >> 1) - 1'b1;
      walk_w0_q <= walk_start;
      m_start_q <= plane_idx_t'(walk_start) << ss_log2_i;
    end
  end

  // Shift offsets of the bounding planes, m * sx and m * sy, one product a cycle
  always_comb begin
    mul_valid = (search_q == T_PRODUCTS) && (issue_q < product_idx_t'(PRODUCTS));
    unique case (issue_q)
      P_FX_LO: begin
        mul_a = PLANE_OP_W'(m_lo_q);
        mul_b = sx_i;
      end
      P_FX_HI: begin
        mul_a = PLANE_OP_W'(m_hi_q);
        mul_b = sx_i;
      end
      P_FY_LO: begin
        mul_a = PLANE_OP_W'(m_lo_q);
        mul_b = sy_i;
      end
      P_FY_HI: begin
        mul_a = PLANE_OP_W'(m_hi_q);
        mul_b = sy_i;
      end
      default: begin
        mul_a = PLANE_OP_W'(m_start_q);
        mul_b = sx_i;
      end
    endcase
  end

  mvr_mul #(
      .A_W   (PLANE_OP_W),
      .B_W   (SHEAR_W),
      .SIGNED(1'b1)
  ) u_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mul_valid),
      .a_i    (mul_a),
      .b_i    (mul_b),
      .valid_o(mul_out_valid),
      .p_o    (mul_p)
  );

  // m * 16 * s / SS is exact, because 16 / SS is a whole number
  assign mul_scaled = POS_W'(mul_p) <<< (3'd4 - 3'(ss_log2_i));

  always_ff @(posedge clk_i) begin
    if (search_q == T_PRODUCTS && mul_out_valid) begin
      plane_pos_q[return_q] <= ((return_q == P_FY_LO || return_q == P_FY_HI) ? fy_base_i : fx_base_i) +
          mul_scaled;
    end
  end

  // Find the rays and rows that can hold the candidate's samples
  always_ff @(posedge clk_i) begin
    if (search_q == T_EXTREMES) begin
      fx_min_q <= (plane_pos_q[P_FX_LO] < plane_pos_q[P_FX_HI]) ? plane_pos_q[P_FX_LO] : plane_pos_q[P_FX_HI];
      fx_max_q <= (plane_pos_q[P_FX_LO] < plane_pos_q[P_FX_HI]) ? plane_pos_q[P_FX_HI] : plane_pos_q[P_FX_LO];
      fy_min_q <= (plane_pos_q[P_FY_LO] < plane_pos_q[P_FY_HI]) ? plane_pos_q[P_FY_LO] : plane_pos_q[P_FY_HI];
      fy_max_q <= (plane_pos_q[P_FY_LO] < plane_pos_q[P_FY_HI]) ? plane_pos_q[P_FY_HI] : plane_pos_q[P_FY_LO];
    end
    if (search_q == T_RANGES) begin
      u_lo_q <= -RAY_W'((fx_max_q - x_lo_q) >>> POS_FRAC);
      u_hi_q <= -RAY_W'((fx_min_q - x_hi_q) >>> POS_FRAC) - 1'b1;
      v_lo_q <= -RAY_W'((fy_max_q - y_lo_q) >>> POS_FRAC);
      v_hi_q <= -RAY_W'((fy_min_q - y_hi_q) >>> POS_FRAC) - 1'b1;
    end
  end

  // Record a subvolume with samples
  // A plain job is one subvolume over the whole base plane, whatever the ranges say.
  always_ff @(posedge clk_i) begin
    if (search_q == T_DECIDE) begin
      found_q.org_x <= cand_x_q;
      found_q.end_x <= end_x_q;
      found_q.org_y <= cand_y_q;
      found_q.end_y <= end_y_q;
      found_q.org_z <= cand_z0_q;
      found_q.end_z <= cand_z1_q;
      if (super_i) begin
        found_strip_q <= STRIP_IDX_W'(u_lo_q >>> STRIP_LOG2);
        found_q.strip_last <= STRIP_IDX_W'(u_hi_q >>> STRIP_LOG2);
        found_q.v_first <= BP_COORD_W'(v_lo_q);
        found_q.v_last <= BP_COORD_W'(v_hi_q);
      end else begin
        found_strip_q <= '0;
        found_q.strip_last <= STRIP_IDX_W'((bw_i - 1'b1) >> STRIP_LOG2);
        found_q.v_first <= '0;
        found_q.v_last <= bh_i - 1'b1;
      end
      found_q.row_first <= (cand_y_q == '0) ? '0 : BRICK_IDX_W'(cand_y_q >> 2) - 1'b1;
      found_q.row_last <= (BRICK_IDX_W'((end_y_q + 1'b1) >> 2) > brow_last_i) ? brow_last_i :
          BRICK_IDX_W'((end_y_q + 1'b1) >> 2);
      found_q.col_first <= WIN_W'(cand_x_q) - 1'b1;
      found_q.col_last <= WIN_W'(end_x_q) + 1'b1;
      found_q.layer_first <= BRICK_IDX_W'((walk_w0_q + pad_i) >> 2);
      found_q.bz_first <= dir_neg_i ? bz_last_i - BRICK_IDX_W'((walk_w0_q + pad_i) >> 2) :
          BRICK_IDX_W'((walk_w0_q + pad_i) >> 2);
      found_q.w_first <= walk_w0_q;
      found_q.w_first_end <= (((walk_w0_q + pad_i) | DIM_W'(3)) - pad_i > pz_i - 1'b1) ?
          pz_i - 1'b1 : ((walk_w0_q + pad_i) | DIM_W'(3)) - pad_i;
      found_q.w_last <= (pz_i - cand_z1_q > DIM_W'(3)) ? cand_z1_q + DIM_W'(3) : pz_i - 1'b1;
      found_q.fx_start <= plane_pos_q[P_FX_START];
    end
  end

  assign found_o = search_q == T_FOUND;
  assign none_o  = search_q == T_NONE;
  assign tile_o  = found_q;
  assign strip_o = found_strip_q;

`ifndef SYNTHESIS
  // The ranges of a subvolume with samples lie inside the base plane
  ranges_inside_plane :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    search_q == T_DECIDE && super_i && !search_step |->
      u_lo_q >= 0 && u_hi_q < RAY_W'(bw_i) && v_lo_q >= 0 && v_hi_q < RAY_W'(bh_i));

  // Tiles hold at most MAX_DIM cells per axis, and every subvolume strip fits the
  // accumulator ring, in short tiles too
  tiles_within_max_dim :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    search_q == T_DECIDE |-> end_x_q - cand_x_q <= DIM_W'(TILE) &&
      end_y_q - cand_y_q <= DIM_W'(TILE) && cand_z1_q - cand_z0_q <= DIM_W'(TILE));

  rows_fit_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    search_q == T_DECIDE && super_i && !search_step |->
      v_hi_q - v_lo_q < ray_t'(RING_ROWS));
`endif

endmodule
