// Trilinear interpolation lanes

module mvr_interp #(
    parameter  mvr_pkg::cfg_t CFG   = mvr_pkg::CFG_DEFAULT,
    localparam int unsigned   LANES = CFG.npipe + 2
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     in_valid_i,
    input  mvr_pkg::lane_meta_t      in_meta_i,
    input  mvr_pkg::sample_weights_t in_weights_i,
    input  mvr_pkg::sample_cell_t    in_lane_i   [LANES],
    output logic                     out_valid_o,
    output mvr_pkg::lane_meta_t      out_meta_o,
    output mvr_pkg::lane_sample_t    out_lane_o  [LANES]
);

  import mvr_pkg::*;

  typedef struct packed {
    lane_meta_t            meta;
    weight_t               fy;
    weight_t               fz;
    logic [LANES-1:0][3:0] flags;
  } x_side_t;

  typedef struct packed {
    lane_meta_t            meta;
    weight_t               fz;
    logic [LANES-1:0][3:0] flags;
  } y_side_t;

  typedef struct packed {
    lane_meta_t            meta;
    logic [LANES-1:0][3:0] flags;
  } z_side_t;

  logic [4*LANES-1:0][VOXEL_W-1:0] x_a;
  logic [4*LANES-1:0][VOXEL_W-1:0] x_b;
  logic [4*LANES-1:0][FINE_W-1:0] x_r;
  logic [2*LANES-1:0][FINE_W-1:0] y_a;
  logic [2*LANES-1:0][FINE_W-1:0] y_b;
  logic [2*LANES-1:0][FINE_W-1:0] y_r;
  logic [LANES-1:0][FINE_W-1:0] z_a;
  logic [LANES-1:0][FINE_W-1:0] z_b;
  logic [LANES-1:0][FINE_W-1:0] z_r;
  x_side_t x_side_in;
  x_side_t x_side_out;
  y_side_t y_side_in;
  y_side_t y_side_out;
  z_side_t z_side_in;
  z_side_t z_side_out;
  logic x_valid;
  logic y_valid;
  logic z_valid;

  // Pair voxels along x
  always_comb begin
    x_side_in.meta = in_meta_i;
    x_side_in.fy   = in_weights_i.fy;
    x_side_in.fz   = in_weights_i.fz;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      x_side_in.flags[lane] = {
        in_lane_i[lane].owned,
        in_lane_i[lane].exists,
        in_lane_i[lane].skipped,
        in_lane_i[lane].poisoned
      };
      for (int unsigned pair = 0; pair < 4; pair++) begin
        x_a[4*lane+pair] = in_lane_i[lane].voxels[2*pair];
        x_b[4*lane+pair] = in_lane_i[lane].voxels[2*pair+1];
      end
    end
  end

  mvr_ip_lerp #(
      .N      (4 * LANES),
      .IN_W   (VOXEL_W),
      .IN_FRAC(0),
      .side_t (x_side_t)
  ) u_lerp_x (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(in_valid_i),
      .a_i    (x_a),
      .b_i    (x_b),
      .f_i    (in_weights_i.fx),
      .side_i (x_side_in),
      .valid_o(x_valid),
      .r_o    (x_r),
      .side_o (x_side_out)
  );

  // Pair along y
  always_comb begin
    y_side_in.meta  = x_side_out.meta;
    y_side_in.fz    = x_side_out.fz;
    y_side_in.flags = x_side_out.flags;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      for (int unsigned z = 0; z < 2; z++) begin
        y_a[2*lane+z] = x_r[4*lane+2*z];
        y_b[2*lane+z] = x_r[4*lane+2*z+1];
      end
    end
  end

  mvr_ip_lerp #(
      .N      (2 * LANES),
      .IN_W   (FINE_W),
      .IN_FRAC(SAMPLE_FRAC),
      .side_t (y_side_t)
  ) u_lerp_y (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(x_valid),
      .a_i    (y_a),
      .b_i    (y_b),
      .f_i    (x_side_out.fy),
      .side_i (y_side_in),
      .valid_o(y_valid),
      .r_o    (y_r),
      .side_o (y_side_out)
  );

  // Pair along z
  always_comb begin
    z_side_in.meta  = y_side_out.meta;
    z_side_in.flags = y_side_out.flags;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      z_a[lane] = y_r[2*lane];
      z_b[lane] = y_r[2*lane+1];
    end
  end

  mvr_ip_lerp #(
      .N      (LANES),
      .IN_W   (FINE_W),
      .IN_FRAC(SAMPLE_FRAC),
      .side_t (z_side_t)
  ) u_lerp_z (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(y_valid),
      .a_i    (z_a),
      .b_i    (z_b),
      .f_i    (y_side_out.fz),
      .side_i (z_side_in),
      .valid_o(z_valid),
      .r_o    (z_r),
      .side_o (z_side_out)
  );

  // Drive the lanes
  assign out_valid_o = z_valid;
  assign out_meta_o  = z_side_out.meta;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      out_lane_o[lane].owned    = z_side_out.flags[lane][3];
      out_lane_o[lane].exists   = z_side_out.flags[lane][2];
      out_lane_o[lane].skipped  = z_side_out.flags[lane][1];
      out_lane_o[lane].poisoned = z_side_out.flags[lane][0];
      out_lane_o[lane].value    = z_r[lane][FINE_W-1-:VOXEL_W];
      out_lane_o[lane].frac     = z_r[lane][SAMPLE_FRAC-1:0];
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> ##(ip_latency())
                   out_valid_o)
  else $error("interpolation pipeline lost a bundle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(in_meta_i))
  else $error("unknown metadata");
`endif

endmodule
