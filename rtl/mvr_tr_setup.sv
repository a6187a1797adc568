// Traversal view setup

module mvr_tr_setup
  import mvr_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned RING_ROWS = 2 * CFG.max_dim
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                setup_valid_i,
    output logic                setup_ready_o,
    // verilator lint_off UNUSEDSIGNAL
    // Only the dimensions, the supersampling factor and the supervolume flag matter to
    // the setup.
    input  job_desc_t           setup_desc_i,
    // verilator lint_on UNUSEDSIGNAL
    input  view_matrix_t        setup_matrix_i,
    input  logic         [31:0] setup_bp_w_max_i,
    input  logic         [31:0] setup_bp_h_max_i,
    output logic                setup_done_o,
    output job_setup_t          setup_o,
    output status_e             setup_status_o
);

  localparam int unsigned MAT_W = 24;  // |m| < 128 in Q15.16
  localparam int unsigned LIMB_W = 12;
  localparam int unsigned X_LIMBS = 6;
  localparam int unsigned Y_LIMBS = 2;
  localparam int unsigned XMAG_W = X_LIMBS * LIMB_W;
  localparam int unsigned YMAG_W = Y_LIMBS * LIMB_W;
  localparam int unsigned XSRC_W = XMAG_W + 1;
  localparam int unsigned YSRC_W = YMAG_W + 1;
  localparam int unsigned SUM_W = 96;
  localparam int unsigned CROSS_W = 48;
  localparam int unsigned SHEAR_N_W = 40;  // sx * Nz
  localparam int unsigned TERM_IDX_W = 5;
  localparam int unsigned WARP_W = 32;
  localparam int unsigned WARP_T_W = 48;

  typedef enum logic [3:0] {
    S_IDLE,
    S_MAC_LOAD,
    S_MAC_RUN,
    S_MAC_DRAIN,
    S_ORIENT,
    S_PERMUTE,
    S_DIVIDE,
    S_SHEAR,
    S_SPAN,
    S_ORIGIN,
    S_EXTENT,
    S_FIT,
    S_TILES,
    S_DONE
  } state_e;

  typedef enum logic [3:0] {
    XS_M00,
    XS_M01,
    XS_M02,
    XS_D0,
    XS_D1,
    XS_D2,
    XS_SX,
    XS_SY,
    XS_X0,
    XS_Y0,
    XS_ZF,
    XS_T0,
    XS_T1,
    XS_C0,
    XS_C1
  } x_sel_e;

  typedef enum logic [3:0] {
    YS_M10,
    YS_M11,
    YS_M12,
    YS_M20,
    YS_M21,
    YS_M22,
    YS_PZ,
    YS_A00,
    YS_A01,
    YS_A10,
    YS_A11,
    YS_MZ0,
    YS_MZ1,
    YS_ONE
  } y_sel_e;

  typedef struct packed {
    x_sel_e     x_sel;
    y_sel_e     y_sel;
    logic       negate;
    logic [2:0] x_limbs;
    logic [1:0] y_limbs;
    logic       last;
  } term_t;

  // Terms of every sum the engine forms, in program order. Products are in units of
  // 2^-32 for the cross product, 2^-44 for c = A (X0, Y0) + m_z z_front + t and 2^-60
  // for the adjugate products n = adj(A) c.
  localparam logic [TERM_IDX_W-1:0] TERM_S = 5'd8;
  localparam logic [TERM_IDX_W-1:0] TERM_SXN = 5'd9;
  localparam logic [TERM_IDX_W-1:0] TERM_SYN = 5'd10;
  localparam logic [TERM_IDX_W-1:0] TERM_C0 = 5'd11;
  localparam logic [TERM_IDX_W-1:0] TERM_LAST = 5'd22;

  function automatic term_t term_at(logic [TERM_IDX_W-1:0] index);
    term_t t;
    unique case (index)
      5'd0: t = '{XS_M01, YS_M12, 1'b0, 3'd2, 2'd2, 1'b0};
      5'd1: t = '{XS_M02, YS_M11, 1'b1, 3'd2, 2'd2, 1'b1};
      5'd2: t = '{XS_M02, YS_M10, 1'b0, 3'd2, 2'd2, 1'b0};
      5'd3: t = '{XS_M00, YS_M12, 1'b1, 3'd2, 2'd2, 1'b1};
      5'd4: t = '{XS_M00, YS_M11, 1'b0, 3'd2, 2'd2, 1'b0};
      5'd5: t = '{XS_M01, YS_M10, 1'b1, 3'd2, 2'd2, 1'b1};
      5'd6: t = '{XS_D0, YS_M20, 1'b0, 3'd4, 2'd2, 1'b0};
      5'd7: t = '{XS_D1, YS_M21, 1'b0, 3'd4, 2'd2, 1'b0};
      5'd8: t = '{XS_D2, YS_M22, 1'b0, 3'd4, 2'd2, 1'b1};
      5'd9: t = '{XS_SX, YS_PZ, 1'b0, 3'd3, 2'd1, 1'b1};
      5'd10: t = '{XS_SY, YS_PZ, 1'b0, 3'd3, 2'd1, 1'b1};
      5'd11: t = '{XS_X0, YS_A00, 1'b0, 3'd4, 2'd2, 1'b0};
      5'd12: t = '{XS_Y0, YS_A01, 1'b0, 3'd4, 2'd2, 1'b0};
      5'd13: t = '{XS_ZF, YS_MZ0, 1'b0, 3'd4, 2'd2, 1'b0};
      5'd14: t = '{XS_T0, YS_ONE, 1'b0, 3'd5, 2'd1, 1'b1};
      5'd15: t = '{XS_X0, YS_A10, 1'b0, 3'd4, 2'd2, 1'b0};
      5'd16: t = '{XS_Y0, YS_A11, 1'b0, 3'd4, 2'd2, 1'b0};
      5'd17: t = '{XS_ZF, YS_MZ1, 1'b0, 3'd4, 2'd2, 1'b0};
      5'd18: t = '{XS_T1, YS_ONE, 1'b0, 3'd5, 2'd1, 1'b1};
      5'd19: t = '{XS_C0, YS_A11, 1'b0, 3'd6, 2'd2, 1'b0};
      5'd20: t = '{XS_C1, YS_A01, 1'b1, 3'd6, 2'd2, 1'b1};
      5'd21: t = '{XS_C0, YS_A10, 1'b1, 3'd6, 2'd2, 1'b0};
      default: t = '{XS_C1, YS_A00, 1'b0, 3'd6, 2'd2, 1'b1};
    endcase
    return t;
  endfunction

  state_e state_q;
  status_e status_q;

  // Job inputs
  logic signed [MAT_W-1:0] mat_q[3][3];
  logic signed [31:0] trans_q[2];
  dim_t dim_q[3];
  logic [1:0] ss_log2_q;
  logic super_q;
  logic [31:0] bp_w_max_q;
  logic [31:0] bp_h_max_q;
  logic range_ok;

  // Direction and permutation
  logic signed [CROSS_W-1:0] cross_q[3];
  logic [CROSS_W-1:0] cross_abs_q[3];
  logic flip_q;
  logic [CROSS_W-1:0] dx_abs_q;
  logic [CROSS_W-1:0] dy_abs_q;
  logic [CROSS_W-1:0] dz_abs_q;
  logic dx_neg_q;
  logic dy_neg_q;
  axis_e major_q;
  axis_e major;
  logic dir_neg_q;
  logic det_neg_q;
  logic signed [MAT_W-1:0] a00_q;
  logic signed [MAT_W-1:0] a01_q;
  logic signed [MAT_W-1:0] a10_q;
  logic signed [MAT_W-1:0] a11_q;
  logic signed [MAT_W-1:0] mz0_q;
  logic signed [MAT_W-1:0] mz1_q;
  dim_t px_q;
  dim_t py_q;
  dim_t pz_q;
  dim_t z_front_q;

  // Shear and base plane
  shear_t sx_q;
  shear_t sy_q;
  logic signed [SHEAR_N_W-1:0] sxn_q;
  logic signed [SHEAR_N_W-1:0] syn_q;
  pos_t dax_q;
  pos_t day_q;
  pos_t ax0_q;
  pos_t ay0_q;
  pos_t span_x_q;
  pos_t span_y_q;
  pos_t axl_q;
  pos_t ayl_q;
  pos_t span_x_abs_q;
  pos_t span_y_abs_q;
  pos_t x0_q;
  pos_t y0_q;
  bp_coord_t extent_x_q;
  bp_coord_t extent_y_q;
  bp_coord_t bw_q;
  bp_coord_t bh_q;
  logic fit_bad;

  // Tile fit of supervolumes
  pos_t fy_base;
  pos_t fy_end;
  logic fit_done;
  logic fit_reject;
  logic tile_short;

  // Inverse warp
  logic signed [XSRC_W-1:0] c0_q;
  logic signed [XSRC_W-1:0] c1_q;
  logic signed [SUM_W-1:0] n0_q;
  logic signed [SUM_W-1:0] n1_q;
  logic signed [WARP_W-1:0] warp_q[4];
  logic signed [WARP_T_W-1:0] warp_t_q[2];

  // Multiply-accumulate
  logic [TERM_IDX_W-1:0] term_q;
  term_t term;
  logic signed [XSRC_W-1:0] x_src;
  logic signed [YSRC_W-1:0] y_src;
  logic signed [SUM_W-1:0] sum_q;
  logic issue;
  logic last_limb;
  logic mac_drained;

  // Division
  logic quot_start;
  logic quot_done;
  logic quot_reject;

  assign term = term_at(term_q);

  // Check the 3x3 entries fit 24 bits
  always_comb begin
    range_ok = 1'b1;
    for (int r = 0; r < 3; r++) begin
      for (int c = 0; c < 3; c++) begin
        if (setup_matrix_i[r][c][31:MAT_W-1] != '0 && setup_matrix_i[r][c][31:MAT_W-1] != '1) begin
          range_ok = 1'b0;
        end
      end
    end
  end

  // Select the term operands
  always_comb begin
    unique case (term.x_sel)
      XS_M00:  x_src = XSRC_W'(mat_q[0][0]);
      XS_M01:  x_src = XSRC_W'(mat_q[0][1]);
      XS_M02:  x_src = XSRC_W'(mat_q[0][2]);
      XS_D0:   x_src = XSRC_W'(cross_q[0]);
      XS_D1:   x_src = XSRC_W'(cross_q[1]);
      XS_D2:   x_src = XSRC_W'(cross_q[2]);
      XS_SX:   x_src = XSRC_W'(sx_q);
      XS_SY:   x_src = XSRC_W'(sy_q);
      XS_X0:   x_src = XSRC_W'(x0_q);
      XS_Y0:   x_src = XSRC_W'(y0_q);
      XS_ZF:   x_src = XSRC_W'($signed({1'b0, z_front_q})) <<< POS_FRAC;
      XS_T0:   x_src = XSRC_W'(trans_q[0]) <<< POS_FRAC;
      XS_T1:   x_src = XSRC_W'(trans_q[1]) <<< POS_FRAC;
      XS_C0:   x_src = c0_q;
      default: x_src = c1_q;
    endcase
    unique case (term.y_sel)
      YS_M10:  y_src = YSRC_W'(mat_q[1][0]);
      YS_M11:  y_src = YSRC_W'(mat_q[1][1]);
      YS_M12:  y_src = YSRC_W'(mat_q[1][2]);
      YS_M20:  y_src = YSRC_W'(mat_q[2][0]);
      YS_M21:  y_src = YSRC_W'(mat_q[2][1]);
      YS_M22:  y_src = YSRC_W'(mat_q[2][2]);
      YS_PZ:   y_src = YSRC_W'($signed({1'b0, pz_q}));
      YS_A00:  y_src = YSRC_W'(a00_q);
      YS_A01:  y_src = YSRC_W'(a01_q);
      YS_A10:  y_src = YSRC_W'(a10_q);
      YS_A11:  y_src = YSRC_W'(a11_q);
      YS_MZ0:  y_src = YSRC_W'(mz0_q);
      YS_MZ1:  y_src = YSRC_W'(mz1_q);
      default: y_src = YSRC_W'(1);
    endcase
  end

  // Sum the terms 12x12 limbs at a time
  mvr_tr_mac #(
      .LIMB_W (LIMB_W),
      .X_LIMBS(X_LIMBS),
      .Y_LIMBS(Y_LIMBS),
      .SUM_W  (SUM_W)
  ) u_mac (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (state_q == S_MAC_LOAD),
      .clear_i    (state_q == S_MAC_LOAD && (term_q == '0 || term_at(term_q - 1'b1).last)),
      .run_i      (state_q == S_MAC_RUN),
      .x_i        (x_src),
      .y_i        (y_src),
      .negate_i   (term.negate),
      .x_limbs_i  (term.x_limbs),
      .y_limbs_i  (term.y_limbs),
      .issue_o    (issue),
      .last_limb_o(last_limb),
      .drained_o  (mac_drained),
      .sum_o      (sum_q)
  );

  // Divide for the shears, then after the last term for the inverse warp
  assign quot_start = state_q == S_PERMUTE || (state_q == S_MAC_DRAIN && mac_drained && term_q == TERM_LAST);

  mvr_tr_quot #(
      .MAT_W   (MAT_W),
      .CROSS_W (CROSS_W),
      .SUM_W   (SUM_W),
      .WARP_W  (WARP_W),
      .WARP_T_W(WARP_T_W)
  ) u_quot (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .start_i  (quot_start),
      .warp_i   (state_q == S_MAC_DRAIN),
      .dx_abs_i (dx_abs_q),
      .dy_abs_i (dy_abs_q),
      .dz_abs_i (dz_abs_q),
      .dx_neg_i (dx_neg_q),
      .dy_neg_i (dy_neg_q),
      .det_neg_i(det_neg_q),
      .a00_i    (a00_q),
      .a01_i    (a01_q),
      .a10_i    (a10_q),
      .a11_i    (a11_q),
      .n0_i     (n0_q),
      .n1_i     (n1_q),
      .done_o   (quot_done),
      .reject_o (quot_reject),
      .sx_o     (sx_q),
      .sy_o     (sy_q),
      .warp_o   (warp_q),
      .warp_t_o (warp_t_q)
  );

  // Sequence the setup steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= S_IDLE;
      status_q <= ST_OK;
      term_q   <= '0;
    end else begin
      unique case (state_q)
        S_IDLE: begin
          if (setup_valid_i) begin
            term_q   <= '0;
            status_q <= ST_OK;
            state_q  <= range_ok ? S_MAC_LOAD : S_DONE;
            if (!range_ok) begin
              status_q <= ST_REJ_VIEW;
            end
          end
        end

        S_MAC_LOAD: state_q <= S_MAC_RUN;

        S_MAC_RUN: begin
          if (issue && last_limb) begin
            state_q <= term.last ? S_MAC_DRAIN : S_MAC_LOAD;
            if (!term.last) begin
              term_q <= term_q + 1'b1;
            end
          end
        end

        S_MAC_DRAIN: begin
          if (mac_drained) begin
            term_q <= term_q + 1'b1;
            unique case (term_q)
              TERM_S: state_q <= S_ORIENT;
              TERM_SYN: state_q <= S_SPAN;
              TERM_LAST: state_q <= S_DIVIDE;
              default: state_q <= S_MAC_LOAD;
            endcase
          end
        end

        S_ORIENT: begin
          if (cross_q[0] == '0 && cross_q[1] == '0 && cross_q[2] == '0) begin
            status_q <= ST_REJ_VIEW;
            state_q  <= S_DONE;
          end else begin
            state_q <= S_PERMUTE;
          end
        end

        S_PERMUTE: state_q <= S_DIVIDE;

        S_DIVIDE: begin
          if (quot_done && quot_reject) begin
            status_q <= ST_REJ_VIEW;
            state_q  <= S_DONE;
          end else if (quot_done) begin
            // The term index has passed the last term only after the warp divisions
            state_q <= (term_q > TERM_LAST) ? S_FIT : S_SHEAR;
          end
        end

        S_SHEAR: begin
          term_q  <= TERM_SXN;
          state_q <= S_MAC_LOAD;
        end

        S_SPAN: state_q <= S_ORIGIN;

        S_ORIGIN: state_q <= S_EXTENT;

        // Run the inverse warp before the fit checks
        // Every view rejection must win over a fit rejection, so the base plane and its
        // tiles are checked only once the warp divisions have passed.
        S_EXTENT: begin
          term_q  <= TERM_C0;
          state_q <= S_MAC_LOAD;
        end

        S_FIT: begin
          if (fit_bad) begin
            status_q <= ST_REJ_FIT;
            state_q  <= S_DONE;
          end else if (super_q) begin
            state_q <= S_TILES;
          end else begin
            state_q <= S_DONE;
          end
        end

        S_TILES: begin
          if (fit_done && fit_reject) begin
            status_q <= ST_REJ_FIT;
            state_q  <= S_DONE;
          end else if (fit_done) begin
            state_q <= S_DONE;
          end
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // Capture the job
  always_ff @(posedge clk_i) begin
    if (state_q == S_IDLE && setup_valid_i) begin
      for (int r = 0; r < 3; r++) begin
        for (int c = 0; c < 3; c++) begin
          mat_q[r][c] <= setup_matrix_i[r][c][MAT_W-1:0];
        end
      end
      trans_q[0] <= setup_matrix_i[0][3];
      trans_q[1] <= setup_matrix_i[1][3];
      dim_q[0]   <= setup_desc_i.nx;
      dim_q[1]   <= setup_desc_i.ny;
      dim_q[2]   <= setup_desc_i.nz;
      bp_w_max_q <= setup_bp_w_max_i;
      bp_h_max_q <= setup_bp_h_max_i;
    end
  end

  // Store each finished sum
  always_ff @(posedge clk_i) begin
    if (state_q == S_MAC_DRAIN && mac_drained) begin
      unique case (term_q)
        5'd1: cross_q[0] <= CROSS_W'(sum_q);
        5'd3: cross_q[1] <= CROSS_W'(sum_q);
        5'd5: cross_q[2] <= CROSS_W'(sum_q);
        TERM_S: flip_q <= sum_q[SUM_W-1];
        TERM_SXN: sxn_q <= SHEAR_N_W'(sum_q);
        TERM_SYN: syn_q <= SHEAR_N_W'(sum_q);
        5'd14: c0_q <= XSRC_W'(sum_q);
        5'd18: c1_q <= XSRC_W'(sum_q);
        5'd20: n0_q <= sum_q;
        default: n1_q <= sum_q;
      endcase
    end
  end

  // Orient the direction and choose the major axis
  always_ff @(posedge clk_i) begin
    if (state_q == S_ORIENT) begin
      for (int k = 0; k < 3; k++) begin
        cross_abs_q[k] <= cross_q[k][CROSS_W-1] ? CROSS_W'(-cross_q[k]) : CROSS_W'(cross_q[k]);
      end
    end
  end

  // Keep the job's mode and view flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ss_log2_q <= '0;
      super_q   <= 1'b0;
      major_q   <= AXIS_Z;
      dir_neg_q <= 1'b0;
    end else begin
      if (state_q == S_IDLE && setup_valid_i) begin
        ss_log2_q <= setup_desc_i.ss_log2;
        super_q   <= setup_desc_i.supervolume;
      end
      if (state_q == S_PERMUTE) begin
        major_q <= major;
        unique case (major)
          AXIS_X:  dir_neg_q <= cross_q[0][CROSS_W-1] ^ flip_q;
          AXIS_Y:  dir_neg_q <= cross_q[1][CROSS_W-1] ^ flip_q;
          default: dir_neg_q <= cross_q[2][CROSS_W-1] ^ flip_q;
        endcase
      end
    end
  end

  always_comb begin
    if (cross_abs_q[2] >= cross_abs_q[0] && cross_abs_q[2] >= cross_abs_q[1]) begin
      major = AXIS_Z;
    end else if (cross_abs_q[1] >= cross_abs_q[0]) begin
      major = AXIS_Y;
    end else begin
      major = AXIS_X;
    end
  end

  // Permute the direction, matrix and dimensions cyclically
  always_ff @(posedge clk_i) begin
    if (state_q == S_PERMUTE) begin
      unique case (major)
        AXIS_X: begin
          dx_abs_q <= cross_abs_q[1];
          dy_abs_q <= cross_abs_q[2];
          dz_abs_q <= cross_abs_q[0];
          dx_neg_q <= cross_q[1][CROSS_W-1] ^ flip_q;
          dy_neg_q <= cross_q[2][CROSS_W-1] ^ flip_q;
          det_neg_q <= cross_q[0][CROSS_W-1];
          a00_q <= mat_q[0][1];
          a01_q <= mat_q[0][2];
          a10_q <= mat_q[1][1];
          a11_q <= mat_q[1][2];
          mz0_q <= mat_q[0][0];
          mz1_q <= mat_q[1][0];
          px_q <= dim_q[1];
          py_q <= dim_q[2];
          pz_q <= dim_q[0];
        end
        AXIS_Y: begin
          dx_abs_q <= cross_abs_q[2];
          dy_abs_q <= cross_abs_q[0];
          dz_abs_q <= cross_abs_q[1];
          dx_neg_q <= cross_q[2][CROSS_W-1] ^ flip_q;
          dy_neg_q <= cross_q[0][CROSS_W-1] ^ flip_q;
          det_neg_q <= cross_q[1][CROSS_W-1];
          a00_q <= mat_q[0][2];
          a01_q <= mat_q[0][0];
          a10_q <= mat_q[1][2];
          a11_q <= mat_q[1][0];
          mz0_q <= mat_q[0][1];
          mz1_q <= mat_q[1][1];
          px_q <= dim_q[2];
          py_q <= dim_q[0];
          pz_q <= dim_q[1];
        end
        default: begin
          dx_abs_q <= cross_abs_q[0];
          dy_abs_q <= cross_abs_q[1];
          dz_abs_q <= cross_abs_q[2];
          dx_neg_q <= cross_q[0][CROSS_W-1] ^ flip_q;
          dy_neg_q <= cross_q[1][CROSS_W-1] ^ flip_q;
          det_neg_q <= cross_q[2][CROSS_W-1];
          a00_q <= mat_q[0][0];
          a01_q <= mat_q[0][1];
          a10_q <= mat_q[1][0];
          a11_q <= mat_q[1][1];
          mz0_q <= mat_q[0][2];
          mz1_q <= mat_q[1][2];
          px_q <= dim_q[0];
          py_q <= dim_q[1];
          pz_q <= dim_q[2];
        end
      endcase
    end
    if (state_q == S_DIVIDE) begin
      z_front_q <= dir_neg_q ? pz_q - 1'b1 : '0;
    end
  end

  // Derive the plane offsets and the base plane
  always_ff @(posedge clk_i) begin
    if (state_q == S_SHEAR) begin
      dax_q <= (POS_W'(sx_q) <<< (POS_FRAC - SHEAR_FRAC)) >>> ss_log2_q;
      day_q <= (POS_W'(sy_q) <<< (POS_FRAC - SHEAR_FRAC)) >>> ss_log2_q;
      ax0_q <= (((POS_W'(sx_q) <<< (POS_FRAC - SHEAR_FRAC)) >>> ss_log2_q)
                - (POS_W'(sx_q) <<< (POS_FRAC - SHEAR_FRAC))) >>> 1;
      ay0_q <= (((POS_W'(sy_q) <<< (POS_FRAC - SHEAR_FRAC)) >>> ss_log2_q)
                - (POS_W'(sy_q) <<< (POS_FRAC - SHEAR_FRAC))) >>> 1;
    end
    if (state_q == S_SPAN) begin
      span_x_q <= (POS_W'(sxn_q) <<< (POS_FRAC - SHEAR_FRAC)) - dax_q;
      span_y_q <= (POS_W'(syn_q) <<< (POS_FRAC - SHEAR_FRAC)) - day_q;
    end
    if (state_q == S_ORIGIN) begin
      axl_q <= ax0_q + span_x_q;
      ayl_q <= ay0_q + span_y_q;
      span_x_abs_q <= span_x_q[POS_W-1] ? -span_x_q : span_x_q;
      span_y_abs_q <= span_y_q[POS_W-1] ? -span_y_q : span_y_q;
    end
    if (state_q == S_EXTENT) begin
      x0_q <= -(POS_W'(1) <<< (POS_FRAC - 1)) - ((axl_q > ax0_q) ? axl_q : ax0_q);
      y0_q <= -(POS_W'(1) <<< (POS_FRAC - 1)) - ((ayl_q > ay0_q) ? ayl_q : ay0_q);
      extent_x_q <= BP_COORD_W'((span_x_abs_q + ((POS_W'(1) <<< POS_FRAC) - 1)) >>> POS_FRAC);
      extent_y_q <= BP_COORD_W'((span_y_abs_q + ((POS_W'(1) <<< POS_FRAC) - 1)) >>> POS_FRAC);
    end
  end

  assign fit_bad = 32'(bw_q) > bp_w_max_q || 32'(bh_q) > bp_h_max_q;

  // Bound the rows of every subvolume strip of a supervolume
  assign fy_base = y0_q + ay0_q;
  assign fy_end  = fy_base + (POS_W'(syn_q) <<< (POS_FRAC - SHEAR_FRAC));

  mvr_tr_fit #(
      .CFG      (CFG),
      .RING_ROWS(RING_ROWS)
  ) u_fit (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (state_q == S_IDLE && setup_valid_i),
      .start_i  (state_q == S_FIT && !fit_bad && super_q),
      .dir_neg_i(dir_neg_q),
      .ss_log2_i(ss_log2_q),
      .py_i     (py_q),
      .pz_i     (pz_q),
      .sy_i     (sy_q),
      .fy_base_i(fy_base),
      .fy_end_i (fy_end),
      .day_i    (day_q),
      .done_o   (fit_done),
      .short_o  (tile_short),
      .reject_o (fit_reject)
  );

  assign bw_q = BP_COORD_W'(px_q) + extent_x_q;
  assign bh_q = BP_COORD_W'(py_q) + extent_y_q;

  // Outputs
  assign setup_ready_o = (state_q == S_IDLE);
  assign setup_done_o = (state_q == S_DONE);
  assign setup_status_o = status_q;

  always_comb begin
    setup_o = '0;
    setup_o.major = major_q;
    setup_o.dir_neg = dir_neg_q;
    setup_o.px = px_q;
    setup_o.py = py_q;
    setup_o.pz = pz_q;
    setup_o.sx = sx_q;
    setup_o.sy = sy_q;
    setup_o.x0 = x0_q;
    setup_o.y0 = y0_q;
    setup_o.ax0 = ax0_q;
    setup_o.ay0 = ay0_q;
    setup_o.dax = dax_q;
    setup_o.day = day_q;
    setup_o.bp_width = bw_q;
    setup_o.bp_height = bh_q;
    setup_o.tile_short = tile_short;
    setup_o.warp_a00 = warp_q[0];
    setup_o.warp_a01 = warp_q[1];
    setup_o.warp_a10 = warp_q[2];
    setup_o.warp_a11 = warp_q[3];
    setup_o.warp_tx = warp_t_q[0];
    setup_o.warp_ty = warp_t_q[1];
  end

`ifndef SYNTHESIS
  localparam int unsigned SETUP_MAX_CYCLES = 1200;

  setup_finishes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    setup_valid_i && setup_ready_o |-> ##[1:SETUP_MAX_CYCLES] setup_done_o);

  done_is_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_done_o |=> !setup_done_o);

  shear_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == S_SHEAR |-> (sx_q <= (SHEAR_W'(1) <<< SHEAR_FRAC)) &&
                           (sx_q >= -(SHEAR_W'(1) <<< SHEAR_FRAC)) &&
                           (sy_q <= (SHEAR_W'(1) <<< SHEAR_FRAC)) &&
                           (sy_q >= -(SHEAR_W'(1) <<< SHEAR_FRAC)));
`endif

endmodule
