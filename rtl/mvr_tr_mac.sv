// Traversal setup multiply-accumulate

module mvr_tr_mac
  import mvr_pkg::*;
#(
    parameter int unsigned LIMB_W  = 12,
    parameter int unsigned X_LIMBS = 6,
    parameter int unsigned Y_LIMBS = 2,
    parameter int unsigned SUM_W   = 96
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           load_i,
    input  logic                           clear_i,
    input  logic                           run_i,
    input  logic signed [X_LIMBS*LIMB_W:0] x_i,
    input  logic signed [Y_LIMBS*LIMB_W:0] y_i,
    input  logic                           negate_i,
    input  logic        [             2:0] x_limbs_i,
    input  logic        [             1:0] y_limbs_i,
    output logic                           issue_o,
    output logic                           last_limb_o,
    output logic                           drained_o,
    output logic signed [       SUM_W-1:0] sum_o
);

  localparam int unsigned XMAG_W = X_LIMBS * LIMB_W;
  localparam int unsigned X_W = XMAG_W + 1;
  localparam int unsigned YMAG_W = Y_LIMBS * LIMB_W;
  localparam int unsigned Y_W = YMAG_W + 1;
  localparam int unsigned TAG_DEPTH = 4;

  typedef struct packed {
    logic       negate;
    logic [2:0] shift;
  } tag_t;

  logic [2:0] limb_x_q;
  logic [1:0] limb_y_q;
  logic [XMAG_W-1:0] x_mag_q;
  logic [YMAG_W-1:0] y_mag_q;
  logic product_neg_q;
  logic signed [SUM_W-1:0] sum_q;
  logic [SUM_W-1:0] addend;
  logic [LIMB_W-1:0] mul_a;
  logic [LIMB_W-1:0] mul_b;
  logic [2*LIMB_W-1:0] mul_p;
  logic mul_p_valid;
  logic issue;
  logic tag_ready;
  logic tag_valid;
  tag_t tag_in;
  tag_t tag_out;
  logic [$clog2(TAG_DEPTH+1)-1:0] tag_count;
  logic last_limb;

  // Issue one 12x12 partial product a cycle
  assign last_limb = (limb_x_q == x_limbs_i - 3'd1) && (limb_y_q == y_limbs_i - 2'd1);
  assign issue = run_i && tag_ready;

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

  // Step the limbs of the term
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limb_x_q <= '0;
      limb_y_q <= '0;
    end else if (load_i) begin
      limb_x_q <= '0;
      limb_y_q <= '0;
    end else if (issue && !last_limb) begin
      if (limb_y_q == y_limbs_i - 2'd1) begin
        limb_y_q <= '0;
        limb_x_q <= limb_x_q + 1'b1;
      end else begin
        limb_y_q <= limb_y_q + 1'b1;
      end
    end
  end

  // Load term magnitudes
  always_ff @(posedge clk_i) begin
    if (load_i) begin
      x_mag_q <= XMAG_W'(x_i[X_W-1] ? -x_i : x_i);
      y_mag_q <= YMAG_W'(y_i[Y_W-1] ? -y_i : y_i);
      product_neg_q <= x_i[X_W-1] ^ y_i[Y_W-1] ^ negate_i;
    end
  end

  mvr_mul #(
      .A_W   (LIMB_W),
      .B_W   (LIMB_W),
      .SIGNED(1'b0)
  ) u_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .a_i    (mul_a),
      .b_i    (mul_b),
      .valid_i(issue),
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
    if (clear_i) begin
      sum_q <= '0;
    end else if (mul_p_valid) begin
      sum_q <= tag_out.negate ? sum_q - $signed(addend) : sum_q + $signed(addend);
    end
  end

  assign issue_o = issue;
  assign last_limb_o = last_limb;
  assign drained_o = tag_count == '0;
  assign sum_o = sum_q;

`ifndef SYNTHESIS
  product_has_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_p_valid |-> tag_valid);

  limbs_in_term :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    run_i |-> limb_x_q < x_limbs_i && limb_y_q < y_limbs_i);
`endif

endmodule
