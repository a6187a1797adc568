// Traversal view setup

module mvr_tr_setup
  import mvr_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT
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
  localparam int unsigned DIV_N_W = 80;
  localparam int unsigned DIV_D_W = 48;
  localparam int unsigned DIV_Q_W = 48;
  localparam int unsigned TAG_DEPTH = 4;
  localparam int unsigned TERM_IDX_W = 5;
  localparam int unsigned WARP_W = 32;
  localparam int unsigned WARP_T_W = 48;
  localparam int unsigned TILE = CFG.max_dim;
  localparam int unsigned TILE_LOG2 = $clog2(CFG.max_dim);

  typedef enum logic [4:0] {
    S_IDLE,
    S_MAC_LOAD,
    S_MAC_RUN,
    S_MAC_DRAIN,
    S_ORIENT,
    S_PERMUTE,
    S_DIV_LOAD,
    S_DIV_START,
    S_DIV_RUN,
    S_SHEAR,
    S_SPAN,
    S_ORIGIN,
    S_EXTENT,
    S_FIT,
    S_TILE_PLANES,
    S_TILE_SPAN,
    S_TILE_ROWS,
    S_TILE_CHECK,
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

  typedef struct packed {
    logic       negate;
    logic [2:0] shift;
  } tag_t;

  typedef enum logic [2:0] {
    DIV_SX,
    DIV_SY,
    DIV_W00,
    DIV_W01,
    DIV_W10,
    DIV_W11,
    DIV_TX,
    DIV_TY
  } div_op_e;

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

  function automatic logic [MAT_W-1:0] mat_abs(logic signed [MAT_W-1:0] value);
    return value[MAT_W-1] ? MAT_W'(-value) : MAT_W'(value);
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

  // Rows of each z tile's subvolume strips, for the ring check of supervolumes
  dim_t tile_lo_q;
  dim_t tile_hi_q;
  pos_t edge_lo_q;
  pos_t edge_hi_q;
  pos_t fy_base;
  pos_t fy_end;
  pos_t tile_step;
  pos_t half_step;
  dim_t y_last_org;
  pos_t half_voxel;
  pos_t y_end;
  pos_t y_first_end;
  pos_t fy_a_q;
  pos_t fy_b_q;
  pos_t fy_min_q;
  pos_t fy_max_q;
  logic signed [BP_COORD_W+2:0] rows_first_q;
  logic signed [BP_COORD_W+2:0] rows_mid_q;
  logic signed [BP_COORD_W+2:0] rows_last_q;
  logic tile_last;
  logic rows_bad;
  logic tile_short_q;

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
  logic [2:0] limb_x_q;
  logic [1:0] limb_y_q;
  logic [XMAG_W-1:0] x_mag_q;
  logic [YMAG_W-1:0] y_mag_q;
  logic product_neg_q;
  logic signed [XSRC_W-1:0] x_src;
  logic signed [YSRC_W-1:0] y_src;
  logic signed [SUM_W-1:0] sum_q;
  logic [SUM_W-1:0] addend;
  logic [LIMB_W-1:0] mul_a;
  logic [LIMB_W-1:0] mul_b;
  logic mul_valid;
  logic [2*LIMB_W-1:0] mul_p;
  logic mul_p_valid;
  logic issue;
  logic tag_ready;
  logic tag_valid;
  tag_t tag_in;
  tag_t tag_out;
  logic [$clog2(TAG_DEPTH+1)-1:0] tag_count;
  logic last_limb;

  // Division
  div_op_e div_op_q;
  logic [DIV_N_W-1:0] div_num_q;
  logic div_neg_q;
  logic div_start;
  logic div_busy;
  logic div_done;
  logic [DIV_Q_W-1:0] div_quotient;
  // verilator lint_off UNUSEDSIGNAL
  // The remainder is not needed, since every quotient truncates toward zero.
  logic [DIV_D_W-1:0] div_remainder;
  // verilator lint_on UNUSEDSIGNAL
  logic div_overflow;
  logic signed [DIV_Q_W-1:0] div_signed;
  logic [DIV_N_W-1:0] div_num;
  logic div_neg;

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

  // Issue one 12x12 partial product a cycle
  assign last_limb = (limb_x_q == term.x_limbs - 3'd1) && (limb_y_q == term.y_limbs - 2'd1);
  assign issue = (state_q == S_MAC_RUN) && tag_ready;
  assign mul_valid = issue;
  always_comb begin
    unique case (limb_x_q)
      3'd0: mul_a = x_mag_q[0*LIMB_W+:LIMB_W];
      3'd1: mul_a = x_mag_q[1*LIMB_W+:LIMB_W];
      3'd2: mul_a = x_mag_q[2*LIMB_W+:LIMB_W];
      3'd3: mul_a = x_mag_q[3*LIMB_W+:LIMB_W];
      3'd4: mul_a = x_mag_q[4*LIMB_W+:LIMB_W];
      default: mul_a = x_mag_q[5*LIMB_W+:LIMB_W];
    endcase
  end

  assign mul_b  = limb_y_q[0] ? y_mag_q[LIMB_W+:LIMB_W] : y_mag_q[0+:LIMB_W];
  assign tag_in = '{negate: product_neg_q, shift: limb_x_q + 3'(limb_y_q)};

  mvr_mul #(
      .A_W   (LIMB_W),
      .B_W   (LIMB_W),
      .SIGNED(1'b0)
  ) u_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (mul_a),
      .b_i    (mul_b),
      .valid_i(mul_valid),
      .p_o    (mul_p),
      .valid_o(mul_p_valid)
  );

  mvr_fifo #(
      .T    (tag_t),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(issue),
      .push_ready_o(tag_ready),
      .push_data_i (tag_in),
      .pop_valid_o (tag_valid),
      .pop_ready_i (mul_p_valid),
      .pop_data_o  (tag_out),
      .count_o     (tag_count)
  );

  // Align each product to its limb position
  assign addend = SUM_W'(mul_p) << (LIMB_W * tag_out.shift);

  always_ff @(posedge clk_i) begin
    if (state_q == S_MAC_LOAD && (term_q == '0 || term_at(term_q - 1'b1).last)) begin
      sum_q <= '0;
    end else if (mul_p_valid) begin
      sum_q <= tag_out.negate ? sum_q - $signed(addend) : sum_q + $signed(addend);
    end
  end

  // Form the dividend of each division
  always_comb begin
    div_num = '0;
    div_neg = 1'b0;
    unique case (div_op_q)
      DIV_SX: begin
        div_num = DIV_N_W'(dx_abs_q) << SHEAR_FRAC;
        div_neg = dx_neg_q;
      end
      DIV_SY: begin
        div_num = DIV_N_W'(dy_abs_q) << SHEAR_FRAC;
        div_neg = dy_neg_q;
      end
      DIV_W00: begin
        div_num = DIV_N_W'(mat_abs(a11_q)) << (2 * MAT_FRAC);
        div_neg = a11_q[MAT_W-1] ^ det_neg_q;
      end
      DIV_W01: begin
        div_num = DIV_N_W'(mat_abs(a01_q)) << (2 * MAT_FRAC);
        div_neg = !a01_q[MAT_W-1] ^ det_neg_q;
      end
      DIV_W10: begin
        div_num = DIV_N_W'(mat_abs(a10_q)) << (2 * MAT_FRAC);
        div_neg = !a10_q[MAT_W-1] ^ det_neg_q;
      end
      DIV_W11: begin
        div_num = DIV_N_W'(mat_abs(a00_q)) << (2 * MAT_FRAC);
        div_neg = a00_q[MAT_W-1] ^ det_neg_q;
      end
      DIV_TX: begin
        div_num = DIV_N_W'((n0_q[SUM_W-1] ? -n0_q : n0_q) >> (POS_FRAC - MAT_FRAC));
        div_neg = !(n0_q[SUM_W-1] ^ det_neg_q);
      end
      default: begin
        div_num = DIV_N_W'((n1_q[SUM_W-1] ? -n1_q : n1_q) >> (POS_FRAC - MAT_FRAC));
        div_neg = !(n1_q[SUM_W-1] ^ det_neg_q);
      end
    endcase
  end

  // Refuse quotients the divider cannot hold
  assign div_overflow = DIV_D_W'(div_num_q[DIV_N_W-1:DIV_Q_W]) >= dz_abs_q;
  assign div_start = (state_q == S_DIV_START) && !div_overflow;
  assign div_signed = div_neg_q ? -$signed(div_quotient) : $signed(div_quotient);

  mvr_div #(
      .N_W(DIV_N_W),
      .D_W(DIV_D_W),
      .Q_W(DIV_Q_W)
  ) u_div (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (div_start),
      .dividend_i (div_num_q),
      .divisor_i  (dz_abs_q),
      .busy_o     (div_busy),
      .done_o     (div_done),
      .quotient_o (div_quotient),
      .remainder_o(div_remainder)
  );

  // Sequence the setup steps
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= S_IDLE;
      status_q <= ST_OK;
      term_q   <= '0;
      limb_x_q <= '0;
      limb_y_q <= '0;
      div_op_q <= DIV_SX;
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

        S_MAC_LOAD: begin
          limb_x_q <= '0;
          limb_y_q <= '0;
          state_q  <= S_MAC_RUN;
        end

        S_MAC_RUN: begin
          if (issue) begin
            if (last_limb) begin
              state_q <= term.last ? S_MAC_DRAIN : S_MAC_LOAD;
              if (!term.last) begin
                term_q <= term_q + 1'b1;
              end
            end else if (limb_y_q == term.y_limbs - 2'd1) begin
              limb_y_q <= '0;
              limb_x_q <= limb_x_q + 1'b1;
            end else begin
              limb_y_q <= limb_y_q + 1'b1;
            end
          end
        end

        S_MAC_DRAIN: begin
          if (tag_count == '0) begin
            term_q <= term_q + 1'b1;
            unique case (term_q)
              TERM_S:   state_q <= S_ORIENT;
              TERM_SYN: state_q <= S_SPAN;
              TERM_LAST: begin
                div_op_q <= DIV_W00;
                state_q  <= S_DIV_LOAD;
              end
              default:  state_q <= S_MAC_LOAD;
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

        S_PERMUTE: begin
          div_op_q <= DIV_SX;
          state_q  <= S_DIV_LOAD;
        end

        S_DIV_LOAD: state_q <= S_DIV_START;

        S_DIV_START: begin
          if (div_overflow) begin
            status_q <= ST_REJ_VIEW;
            state_q  <= S_DONE;
          end else begin
            state_q <= S_DIV_RUN;
          end
        end

        S_DIV_RUN: begin
          if (div_done) begin
            unique case (div_op_q)
              DIV_SX: begin
                div_op_q <= DIV_SY;
                state_q  <= S_DIV_LOAD;
              end
              DIV_SY: state_q <= S_SHEAR;
              DIV_W00, DIV_W01, DIV_W10, DIV_W11: begin
                if (div_quotient >= DIV_Q_W'(64'd1 << (WARP_W - 1))) begin
                  status_q <= ST_REJ_VIEW;
                  state_q  <= S_DONE;
                end else begin
                  div_op_q <= div_op_e'(div_op_q + 3'd1);
                  state_q  <= S_DIV_LOAD;
                end
              end
              DIV_TX: begin
                if (div_quotient[WARP_T_W-1]) begin
                  status_q <= ST_REJ_VIEW;
                  state_q  <= S_DONE;
                end else begin
                  div_op_q <= DIV_TY;
                  state_q  <= S_DIV_LOAD;
                end
              end
              default: begin
                if (div_quotient[WARP_T_W-1]) begin
                  status_q <= ST_REJ_VIEW;
                end
                state_q <= S_DONE;
              end
            endcase
          end
        end

        S_SHEAR: begin
          term_q  <= TERM_SXN;
          state_q <= S_MAC_LOAD;
        end

        S_SPAN: state_q <= S_ORIGIN;

        S_ORIGIN: state_q <= S_EXTENT;

        S_EXTENT: state_q <= S_FIT;

        S_FIT: begin
          if (fit_bad) begin
            status_q <= ST_REJ_FIT;
            state_q  <= S_DONE;
          end else if (super_q) begin
            state_q <= S_TILE_PLANES;
          end else begin
            term_q  <= TERM_C0;
            state_q <= S_MAC_LOAD;
          end
        end

        S_TILE_PLANES: state_q <= S_TILE_SPAN;

        S_TILE_SPAN: state_q <= S_TILE_ROWS;

        S_TILE_ROWS: state_q <= S_TILE_CHECK;

        S_TILE_CHECK: begin
          if (rows_bad || tile_last) begin
            term_q  <= TERM_C0;
            state_q <= S_MAC_LOAD;
          end else begin
            state_q <= S_TILE_PLANES;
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
      ss_log2_q  <= setup_desc_i.ss_log2;
      super_q    <= setup_desc_i.supervolume;
      bp_w_max_q <= setup_bp_w_max_i;
      bp_h_max_q <= setup_bp_h_max_i;
    end
  end

  // Load term magnitudes
  always_ff @(posedge clk_i) begin
    if (state_q == S_MAC_LOAD) begin
      x_mag_q <= XMAG_W'(x_src[XSRC_W-1] ? -x_src : x_src);
      y_mag_q <= YMAG_W'(y_src[YSRC_W-1] ? -y_src : y_src);
      product_neg_q <= x_src[XSRC_W-1] ^ y_src[YSRC_W-1] ^ term.negate;
    end
  end

  // Store each finished sum
  always_ff @(posedge clk_i) begin
    if (state_q == S_MAC_DRAIN && tag_count == '0) begin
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
    if (state_q == S_PERMUTE) begin
      major_q <= major;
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
          dir_neg_q <= cross_q[0][CROSS_W-1] ^ flip_q;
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
          dir_neg_q <= cross_q[1][CROSS_W-1] ^ flip_q;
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
          dir_neg_q <= cross_q[2][CROSS_W-1] ^ flip_q;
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
    if (state_q == S_DIV_START) begin
      z_front_q <= dir_neg_q ? pz_q - 1'b1 : '0;
    end
  end

  // Register the dividend, then store the signed quotient
  always_ff @(posedge clk_i) begin
    if (state_q == S_DIV_LOAD) begin
      div_num_q <= div_num;
      div_neg_q <= div_neg;
    end
    if (state_q == S_DIV_RUN && div_done) begin
      unique case (div_op_q)
        DIV_SX:  sx_q <= SHEAR_W'(div_signed);
        DIV_SY:  sy_q <= SHEAR_W'(div_signed);
        DIV_W00: warp_q[0] <= WARP_W'(div_signed);
        DIV_W01: warp_q[1] <= WARP_W'(div_signed);
        DIV_W10: warp_q[2] <= WARP_W'(div_signed);
        DIV_W11: warp_q[3] <= WARP_W'(div_signed);
        DIV_TX:  warp_t_q[0] <= WARP_T_W'(div_signed);
        default: warp_t_q[1] <= WARP_T_W'(div_signed);
      endcase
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

  // Walk the z tiles of a supervolume and bound the rows of their subvolume strips
  // The first y tile also owns cell -1 and the front z tile the planes ahead of its first
  // slice, so near 45 degrees at SS 2 or 4 a strip of full tiles can need one row more than
  // the ring's 2 * MAX_DIM. The job then gets short tiles, which always fit.
  assign fy_base = y0_q + ay0_q;
  assign fy_end = fy_base + (POS_W'(syn_q) <<< (POS_FRAC - SHEAR_FRAC));
  assign tile_step = POS_W'(sy_q) <<< (POS_FRAC - SHEAR_FRAC + TILE_LOG2);
  assign half_step = (ss_log2_q == 2'd0) ? '0 : POS_W'(sy_q) <<< (POS_FRAC - SHEAR_FRAC - 1);
  assign y_last_org = ((py_q - 1'b1) >> TILE_LOG2) << TILE_LOG2;
  assign half_voxel = POS_W'(1) <<< (POS_FRAC - 1);
  assign y_end = $signed(POS_W'(py_q) <<< POS_FRAC) - half_voxel;
  assign y_first_end = (py_q > DIM_W'(TILE)) ? $signed(POS_W'(TILE) <<< POS_FRAC) : y_end;
  assign tile_last = dir_neg_q ? (tile_lo_q == '0) : (tile_hi_q == pz_q);

  // Tile edges G(w) = Fy(SS * w), from the front for dz > 0 and from the back for dz < 0
  always_ff @(posedge clk_i) begin
    if (state_q == S_FIT) begin
      if (dir_neg_q) begin
        tile_hi_q <= pz_q;
        edge_hi_q <= fy_end;
        tile_lo_q <= (pz_q > DIM_W'(TILE)) ? pz_q - DIM_W'(TILE) : '0;
        edge_lo_q <= (pz_q > DIM_W'(TILE)) ? fy_end - tile_step : fy_base;
      end else begin
        tile_lo_q <= '0;
        edge_lo_q <= fy_base;
        tile_hi_q <= (pz_q > DIM_W'(TILE)) ? DIM_W'(TILE) : pz_q;
        edge_hi_q <= (pz_q > DIM_W'(TILE)) ? fy_base + tile_step : fy_end;
      end
    end else if (state_q == S_TILE_CHECK) begin
      if (dir_neg_q) begin
        tile_hi_q <= tile_lo_q;
        edge_hi_q <= edge_lo_q;
        tile_lo_q <= (tile_lo_q > DIM_W'(TILE)) ? tile_lo_q - DIM_W'(TILE) : '0;
        edge_lo_q <= (tile_lo_q > DIM_W'(TILE)) ? edge_lo_q - tile_step : fy_base;
      end else begin
        tile_lo_q <= tile_hi_q;
        edge_lo_q <= edge_hi_q;
        tile_hi_q <= (pz_q - tile_hi_q > DIM_W'(TILE)) ? tile_hi_q + DIM_W'(TILE) : pz_q;
        edge_hi_q <= (pz_q - tile_hi_q > DIM_W'(TILE)) ? edge_hi_q + tile_step : fy_end;
      end
    end
  end

  // Fy at the tile's first and last owned plane, then the rows of its y tiles
  always_ff @(posedge clk_i) begin
    if (state_q == S_TILE_PLANES) begin
      fy_a_q <= (tile_lo_q == '0) ? fy_base : edge_lo_q + half_step;
      fy_b_q <= (tile_hi_q == pz_q) ? fy_end - day_q : edge_hi_q + half_step - day_q;
    end
    if (state_q == S_TILE_SPAN) begin
      fy_min_q <= (fy_a_q < fy_b_q) ? fy_a_q : fy_b_q;
      fy_max_q <= (fy_a_q < fy_b_q) ? fy_b_q : fy_a_q;
    end
    if (state_q == S_TILE_ROWS) begin
      rows_first_q <= -$signed(
          (BP_COORD_W + 3)'((fy_min_q - y_first_end) >>> POS_FRAC)
      ) + $signed(
          (BP_COORD_W + 3)'((fy_max_q + half_voxel) >>> POS_FRAC)
      );
      rows_mid_q <= $signed(
          (BP_COORD_W + 3)'(TILE)
      ) + $signed(
          (BP_COORD_W + 3)'(fy_max_q >>> POS_FRAC)
      ) - $signed(
          (BP_COORD_W + 3)'(fy_min_q >>> POS_FRAC)
      );
      rows_last_q <= -$signed(
          (BP_COORD_W + 3)'((fy_min_q - y_end) >>> POS_FRAC)
      ) - $signed(
          (BP_COORD_W + 3)'(y_last_org)
      ) + $signed(
          (BP_COORD_W + 3)'(fy_max_q >>> POS_FRAC)
      );
    end
  end

  // Cut the tiles short once a strip overflows
  always_ff @(posedge clk_i) begin
    if (state_q == S_IDLE && setup_valid_i) tile_short_q <= 1'b0;
    if (state_q == S_TILE_CHECK && rows_bad) tile_short_q <= 1'b1;
  end

  assign rows_bad = rows_first_q > $signed(
      (BP_COORD_W + 3)'(2 * TILE)
  ) || (py_q > DIM_W'(TILE) && rows_last_q > $signed(
      (BP_COORD_W + 3)'(2 * TILE)
  )) || (py_q > DIM_W'(2 * TILE) && rows_mid_q > $signed(
      (BP_COORD_W + 3)'(2 * TILE)
  ));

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
    setup_o.tile_short = tile_short_q;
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

  product_has_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_p_valid |-> tag_valid);

  divider_idle_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start |-> !div_busy);

  shear_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == S_SHEAR |-> (sx_q <= (SHEAR_W'(1) <<< SHEAR_FRAC)) &&
                           (sx_q >= -(SHEAR_W'(1) <<< SHEAR_FRAC)) &&
                           (sy_q <= (SHEAR_W'(1) <<< SHEAR_FRAC)) &&
                           (sy_q >= -(SHEAR_W'(1) <<< SHEAR_FRAC)));
`endif

endmodule
