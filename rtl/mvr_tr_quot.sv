// Traversal setup divisions

module mvr_tr_quot
  import mvr_pkg::*;
#(
    parameter int unsigned MAT_W = 24,
    parameter int unsigned CROSS_W = 48,
    parameter int unsigned SUM_W = 96,
    parameter int unsigned WARP_W = 32,
    parameter int unsigned WARP_T_W = 48
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       start_i,
    input  logic                       warp_i,
    input  logic        [ CROSS_W-1:0] dx_abs_i,
    input  logic        [ CROSS_W-1:0] dy_abs_i,
    input  logic        [ CROSS_W-1:0] dz_abs_i,
    input  logic                       dx_neg_i,
    input  logic                       dy_neg_i,
    input  logic                       det_neg_i,
    input  logic signed [   MAT_W-1:0] a00_i,
    input  logic signed [   MAT_W-1:0] a01_i,
    input  logic signed [   MAT_W-1:0] a10_i,
    input  logic signed [   MAT_W-1:0] a11_i,
    input  logic signed [   SUM_W-1:0] n0_i,
    input  logic signed [   SUM_W-1:0] n1_i,
    output logic                       done_o,
    output logic                       reject_o,
    output shear_t                     sx_o,
    output shear_t                     sy_o,
    output logic signed [  WARP_W-1:0] warp_o   [4],
    output logic signed [WARP_T_W-1:0] warp_t_o [2]
);

  localparam int unsigned DIV_N_W = 80;
  localparam int unsigned DIV_D_W = 48;
  localparam int unsigned DIV_Q_W = 48;

  typedef enum logic [1:0] {
    Q_IDLE,
    Q_LOAD,
    Q_START,
    Q_RUN
  } state_e;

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

  function automatic logic [MAT_W-1:0] mat_abs(logic signed [MAT_W-1:0] value);
    return value[MAT_W-1] ? MAT_W'(-value) : MAT_W'(value);
  endfunction

  state_e state_q;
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
  logic out_of_range;
  logic last_op;

  // Form the dividend of each division
  always_comb begin
    div_num = '0;
    div_neg = 1'b0;
    unique case (div_op_q)
      DIV_SX: begin
        div_num = DIV_N_W'(dx_abs_i) << SHEAR_FRAC;
        div_neg = dx_neg_i;
      end
      DIV_SY: begin
        div_num = DIV_N_W'(dy_abs_i) << SHEAR_FRAC;
        div_neg = dy_neg_i;
      end
      DIV_W00: begin
        div_num = DIV_N_W'(mat_abs(a11_i)) << (2 * MAT_FRAC);
        div_neg = a11_i[MAT_W-1] ^ det_neg_i;
      end
      DIV_W01: begin
        div_num = DIV_N_W'(mat_abs(a01_i)) << (2 * MAT_FRAC);
        div_neg = !a01_i[MAT_W-1] ^ det_neg_i;
      end
      DIV_W10: begin
        div_num = DIV_N_W'(mat_abs(a10_i)) << (2 * MAT_FRAC);
        div_neg = !a10_i[MAT_W-1] ^ det_neg_i;
      end
      DIV_W11: begin
        div_num = DIV_N_W'(mat_abs(a00_i)) << (2 * MAT_FRAC);
        div_neg = a00_i[MAT_W-1] ^ det_neg_i;
      end
      DIV_TX: begin
        div_num = DIV_N_W'((n0_i[SUM_W-1] ? -n0_i : n0_i) >> (POS_FRAC - MAT_FRAC));
        div_neg = !(n0_i[SUM_W-1] ^ det_neg_i);
      end
      default: begin
        div_num = DIV_N_W'((n1_i[SUM_W-1] ? -n1_i : n1_i) >> (POS_FRAC - MAT_FRAC));
        div_neg = !(n1_i[SUM_W-1] ^ det_neg_i);
      end
    endcase
  end

  // Refuse quotients the divider cannot hold
  assign div_overflow = DIV_D_W'(div_num_q[DIV_N_W-1:DIV_Q_W]) >= dz_abs_i;
  assign div_start = (state_q == Q_START) && !div_overflow;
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
      .divisor_i  (dz_abs_i),
      .busy_o     (div_busy),
      .done_o     (div_done),
      .quotient_o (div_quotient),
      .remainder_o(div_remainder)
  );

  // Check the inverse warp fits its format
  always_comb begin
    unique case (div_op_q)
      DIV_SX, DIV_SY: out_of_range = 1'b0;
      DIV_TX, DIV_TY: out_of_range = div_quotient[WARP_T_W-1];
      default: out_of_range = div_quotient >= DIV_Q_W'(64'd1 << (WARP_W - 1));
    endcase
  end

  assign last_op = div_op_q == DIV_SY || div_op_q == DIV_TY;

  // Run the shears, or the inverse warp, one division after another
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= Q_IDLE;
      div_op_q <= DIV_SX;
    end else begin
      unique case (state_q)
        Q_IDLE: begin
          if (start_i) begin
            div_op_q <= warp_i ? DIV_W00 : DIV_SX;
            state_q  <= Q_LOAD;
          end
        end

        Q_LOAD: state_q <= Q_START;

        Q_START: state_q <= div_overflow ? Q_IDLE : Q_RUN;

        default: begin
          if (div_done) begin
            if (out_of_range || last_op) begin
              state_q <= Q_IDLE;
            end else begin
              div_op_q <= div_op_e'(div_op_q + 3'd1);
              state_q  <= Q_LOAD;
            end
          end
        end
      endcase
    end
  end

  // Register the dividend, then store the signed quotient
  always_ff @(posedge clk_i) begin
    if (state_q == Q_LOAD) begin
      div_num_q <= div_num;
      div_neg_q <= div_neg;
    end
    if (state_q == Q_RUN && div_done) begin
      unique case (div_op_q)
        DIV_SX:  sx_o <= SHEAR_W'(div_signed);
        DIV_SY:  sy_o <= SHEAR_W'(div_signed);
        DIV_W00: warp_o[0] <= WARP_W'(div_signed);
        DIV_W01: warp_o[1] <= WARP_W'(div_signed);
        DIV_W10: warp_o[2] <= WARP_W'(div_signed);
        DIV_W11: warp_o[3] <= WARP_W'(div_signed);
        DIV_TX:  warp_t_o[0] <= WARP_T_W'(div_signed);
        default: warp_t_o[1] <= WARP_T_W'(div_signed);
      endcase
    end
  end

  assign done_o = (state_q == Q_START && div_overflow) ||
      (state_q == Q_RUN && div_done && (out_of_range || last_op));
  assign reject_o = state_q == Q_START || out_of_range;

`ifndef SYNTHESIS
  divider_idle_at_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) div_start |-> !div_busy);

  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == Q_IDLE);
`endif

endmodule
