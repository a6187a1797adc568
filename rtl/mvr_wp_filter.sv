// Warp bilinear filter

module mvr_wp_filter (
    input logic clk_i,
    input logic rst_ni,

    input logic              taps_valid_i,
    input mvr_pkg::wp_taps_t taps_i,

    output logic        pix_valid_o,
    output logic        pix_dummy_o,
    output logic [31:0] pix_rgba_o
);

  import mvr_pkg::*;

  localparam int unsigned Channels = 4;
  localparam int unsigned ChanW = 16;
  localparam int unsigned DiffW = ChanW + 1;
  localparam int unsigned WeightW = 9;
  localparam int unsigned RowW = ChanW + 8;
  localparam int unsigned RowDiffW = RowW + 2;
  localparam int unsigned Lat1 = mul_latency(DiffW, WeightW, 1'b1);
  localparam int unsigned Lat2 = mul_latency(RowDiffW, WeightW, 1'b1);

  // Stage 1: lerp along u of the top and bottom rows
  logic [Lat1-1:0] valid1_d;
  logic [Lat1-1:0] dummy1_d;
  logic [7:0] fv1_d[Lat1];
  logic [Channels-1:0][ChanW-1:0] left_top_d[Lat1];
  logic [Channels-1:0][ChanW-1:0] left_bottom_d[Lat1];

  logic [Channels-1:0][DiffW+WeightW-1:0] top_product;
  logic [Channels-1:0][DiffW+WeightW-1:0] bottom_product;
  logic [Channels-1:0] mul1_valid;
  logic [Channels-1:0] mul1_bottom_valid;

  logic valid_row_q;
  logic dummy_row_q;
  logic [7:0] fv_row_q;
  logic [Channels-1:0][RowW-1:0] top_q;
  logic [Channels-1:0][RowW-1:0] bottom_q;

  // Stage 2: lerp along v
  logic [Lat2-1:0] valid2_d;
  logic [Lat2-1:0] dummy2_d;
  logic [Channels-1:0][RowW-1:0] top2_d[Lat2];
  logic [Channels-1:0][RowDiffW+WeightW-1:0] column_product;
  logic [Channels-1:0] mul2_valid;

  logic valid_out_q;
  logic dummy_out_q;
  logic [Channels-1:0][7:0] rgba_q;

  for (genvar channel = 0; channel < Channels; channel++) begin : g_channel
    logic [ChanW-1:0] p00;
    logic [ChanW-1:0] p10;
    logic [ChanW-1:0] p01;
    logic [ChanW-1:0] p11;
    logic signed [DiffW-1:0] top_diff;
    logic signed [DiffW-1:0] bottom_diff;
    logic signed [RowDiffW-1:0] row_diff;

    assign p00 = taps_i.tap[0][ChanW*channel+:ChanW];
    assign p10 = taps_i.tap[1][ChanW*channel+:ChanW];
    assign p01 = taps_i.tap[2][ChanW*channel+:ChanW];
    assign p11 = taps_i.tap[3][ChanW*channel+:ChanW];
    assign top_diff = DiffW'(p10) - DiffW'(p00);
    assign bottom_diff = DiffW'(p11) - DiffW'(p01);

    mvr_mul #(
        .A_W   (DiffW),
        .B_W   (WeightW),
        .SIGNED(1'b1)
    ) u_top (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(taps_valid_i),
        .a_i    (top_diff),
        .b_i    ({1'b0, taps_i.fu}),
        .valid_o(mul1_valid[channel]),
        .p_o    (top_product[channel])
    );

    mvr_mul #(
        .A_W   (DiffW),
        .B_W   (WeightW),
        .SIGNED(1'b1)
    ) u_bottom (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(taps_valid_i),
        .a_i    (bottom_diff),
        .b_i    ({1'b0, taps_i.fu}),
        .valid_o(mul1_bottom_valid[channel]),
        .p_o    (bottom_product[channel])
    );

    // top * (256 - fv) + bottom * fv = 256 * top + (bottom - top) * fv
    assign row_diff = RowDiffW'(bottom_q[channel]) - RowDiffW'(top_q[channel]);

    mvr_mul #(
        .A_W   (RowDiffW),
        .B_W   (WeightW),
        .SIGNED(1'b1)
    ) u_column (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(valid_row_q),
        .a_i    (row_diff),
        .b_i    ({1'b0, fv_row_q}),
        .valid_o(mul2_valid[channel]),
        .p_o    (column_product[channel])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid1_d    <= '0;
      valid2_d    <= '0;
      valid_row_q <= 1'b0;
      valid_out_q <= 1'b0;
    end else begin
      valid1_d    <= {valid1_d[Lat1-2:0], taps_valid_i};
      valid_row_q <= valid1_d[Lat1-1];
      valid2_d    <= {valid2_d[Lat2-2:0], valid_row_q};
      valid_out_q <= valid2_d[Lat2-1];
    end
  end

  always_ff @(posedge clk_i) begin
    // Delay the left taps and weights beside the products
    dummy1_d <= {dummy1_d[Lat1-2:0], taps_i.dummy};
    fv1_d[0] <= taps_i.fv;
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      left_top_d[0][channel]    <= taps_i.tap[0][ChanW*channel+:ChanW];
      left_bottom_d[0][channel] <= taps_i.tap[2][ChanW*channel+:ChanW];
    end
    for (int unsigned stage = 1; stage < Lat1; stage++) begin
      fv1_d[stage]         <= fv1_d[stage-1];
      left_top_d[stage]    <= left_top_d[stage-1];
      left_bottom_d[stage] <= left_bottom_d[stage-1];
    end

    // Finish the row lerps
    dummy_row_q <= dummy1_d[Lat1-1];
    fv_row_q <= fv1_d[Lat1-1];
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      top_q[channel] <= RowW'((RowW + 1)'({left_top_d[Lat1-1][channel], 8'h00}) +
                              (RowW + 1)'(signed'(top_product[channel])));
      bottom_q[channel] <= RowW'((RowW + 1)'({left_bottom_d[Lat1-1][channel], 8'h00}) +
                                 (RowW + 1)'(signed'(bottom_product[channel])));
    end

    dummy2_d  <= {dummy2_d[Lat2-2:0], dummy_row_q};
    top2_d[0] <= top_q;
    for (int unsigned stage = 1; stage < Lat2; stage++) top2_d[stage] <= top2_d[stage-1];

    // Round to 12.4, then to eight bits
    dummy_out_q <= dummy2_d[Lat2-1];
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      logic [RowW+9:0] sum;
      logic [ ChanW:0] value;
      sum = (RowW + 10)'({top2_d[Lat2-1][channel], 8'h00}) +
          (RowW + 10)'(signed'(column_product[channel])) + (RowW + 10)'(1 << 15);
      value = (ChanW + 1)'(sum >> 16);
      value = value + (ChanW + 1)'(128);
      rgba_q[channel] <= value[ChanW:8] > 9'd255 ? 8'd255 : value[15:8];
    end
  end

  assign pix_valid_o = valid_out_q;
  assign pix_dummy_o = dummy_out_q;
  assign pix_rgba_o  = rgba_q;

  logic unused;
  assign unused = ^{mul1_valid, mul1_bottom_valid, mul2_valid};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) mul1_valid[0] == valid1_d[Lat1-1])
  else $error("row products out of step");

  assert property (@(posedge clk_i) disable iff (!rst_ni) mul2_valid[0] == valid2_d[Lat2-1])
  else $error("column products out of step");
`endif

endmodule
