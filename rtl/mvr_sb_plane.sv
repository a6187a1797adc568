// Slice buffer plane stage

module mvr_sb_plane #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  abort_i,
    input  mvr_pkg::job_cfg_t     job_cfg_i,
    input  logic                  cmd_valid_i,
    output logic                  cmd_pop_o,
    input  mvr_pkg::block_cmd_t   cmd_i,
    input  logic                  cmd_half_i,
    input  logic                  plane_valid_i,
    output logic                  plane_ready_o,
    input  mvr_pkg::plane_const_t plane_i,
    output logic                  out_valid_o,
    input  logic                  out_ready_i,
    output mvr_pkg::sb_plane_t    out_o
);

  import mvr_pkg::*;

  localparam int unsigned NPIPE = CFG.npipe;
  localparam int unsigned GROUPS = CFG.strip_w / CFG.npipe;
  localparam int unsigned WideW = COORD_W + 3;
  localparam int unsigned CountW = $bits(plane_idx_t) + 1;

  typedef logic signed [WideW-1:0] wide_t;

  logic                         started_q;
  logic       [     CountW-1:0] remaining_q;
  logic                         pending_valid_q;
  sb_plane_t                    pending_q;
  logic                         take_plane;
  logic                         finish_block;
  sb_plane_t                    plane;
  sb_plane_t                    last_desc;

  // Plane geometry
  wide_t                        nx;
  wide_t                        ny;
  wide_t                        nz;
  wide_t                        pad;
  wide_t                        w_low;
  wide_t                        iz0;
  wide_t                        iy0;
  wide_t                        x_round;
  wide_t                        y_round;
  wide_t                        row_low;
  wide_t                        row_high;
  wide_t                        v_low;
  wide_t                        v_high;
  wide_t                        slice_a;
  wide_t                        slice_b;
  wide_t                        u0;
  logic                         in_layer;
  logic                         forward;
  logic       [     GROUPS-1:0] group_any;
  logic       [GROUP_IDX_W-1:0] g_first;
  logic       [GROUP_IDX_W-1:0] g_last;
  plane_idx_t                   plane_count;

  // Read the job geometry
  assign nx = wide_t'(job_cfg_i.setup.px);
  assign ny = wide_t'(job_cfg_i.setup.py);
  assign nz = wide_t'(job_cfg_i.setup.pz);
  assign pad = job_cfg_i.setup.dir_neg ? wide_t'((-nz) & wide_t'(BRICK_W - 1)) : '0;
  assign forward = !job_cfg_i.setup.sy[SHEAR_W-1];
  assign plane_count = plane_idx_t'(job_cfg_i.setup.pz) << job_cfg_i.desc.ss_log2;

  // Place the plane in the layer
  assign w_low = (wide_t'(cmd_i.layer) <<< 2) - pad - wide_t'(1);
  assign iz0 = wide_t'(plane_i.iz0);
  assign in_layer = !cmd_i.flush && !cmd_i.empty && iz0 >= w_low &&
      (iz0 <= w_low + wide_t'(3) || cmd_i.last_layer);

  always_comb begin
    slice_a = iz0 < 0 ? wide_t'(0) : (iz0 > nz - 1 ? nz - 1 : iz0);
    slice_b = iz0 + 1 > nz - 1 ? nz - 1 : iz0 + 1;
    slice_a = slice_a - w_low;
    slice_b = slice_b - w_low;
  end

  // Round the offsets to the nearest voxel for existence
  assign x_round = wide_t'((plane_i.fx_exact + (pos_t'(1) <<< (POS_FRAC - 1))) >>> POS_FRAC);
  assign y_round = wide_t'((plane_i.fy_exact + (pos_t'(1) <<< (POS_FRAC - 1))) >>> POS_FRAC);
  assign iy0 = wide_t'(plane_i.iy0);

  // Clip beams to the block rows and the volume
  always_comb begin
    if (forward) begin
      row_low  = (wide_t'(cmd_i.brow) <<< 2) - wide_t'(1);
      row_high = (wide_t'(cmd_i.brow) <<< 2) + wide_t'(2) + wide_t'(cmd_i.last_brow);
    end else begin
      row_low  = (wide_t'(cmd_i.brow) <<< 2) - wide_t'(cmd_i.last_brow);
      row_high = (wide_t'(cmd_i.brow) <<< 2) + wide_t'(3);
    end
    v_low  = row_low - iy0;
    v_high = row_high - iy0;
    if (v_low < -y_round) v_low = -y_round;
    if (v_high > ny - 1 - y_round) v_high = ny - 1 - y_round;
  end

  // Find groups with a ray inside the volume
  always_comb begin
    g_first = '0;
    g_last  = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      u0 = wide_t'(cmd_i.u_first) + (wide_t'(group) <<< $clog2(NPIPE));
      group_any[group] = u0 <= wide_t'(cmd_i.u_last) && u0 + x_round <= nx - 1 &&
          u0 + wide_t'(NPIPE - 1) + x_round >= 0;
    end
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_any[group]) g_first = GROUP_IDX_W'(group);
    end
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (group_any[group]) g_last = GROUP_IDX_W'(group);
    end
  end

  // Describe the plane
  always_comb begin
    plane             = '0;
    plane.groups      = in_layer && v_low <= v_high && group_any != '0;
    plane.half        = cmd_half_i;
    plane.reverse     = !forward;
    plane.m           = plane_i.m;
    plane.first_plane = plane_i.m == '0;
    plane.last_plane  = plane_i.m == plane_count - 1'b1;
    plane.fx_exact    = plane_i.fx_exact;
    plane.fy_exact    = plane_i.fy_exact;
    plane.weights.fx  = plane_i.fx;
    plane.weights.fy  = plane_i.fy;
    plane.weights.fz  = plane_i.fz;
    plane.ix0         = plane_i.ix0;
    plane.x_round     = COORD_W'(x_round);
    plane.iy0         = plane_i.iy0;
    plane.v_first     = COORD_W'(forward ? v_low : v_high);
    plane.v_last      = COORD_W'(forward ? v_high : v_low);
    plane.g_first     = g_first;
    plane.g_last      = g_last;
    plane.y_base      = COORD_W'(row_low_base(cmd_i.brow, forward));
    plane.slice_a     = 3'(slice_a);
    plane.slice_b     = 3'(slice_b);
    plane.col_base    = COORD_W'(wide_t'(cmd_i.bx_first) <<< 2);
    plane.u_first     = cmd_i.u_first;
    plane.strip       = cmd_i.strip;
    plane.strip_seq   = cmd_i.strip_seq;
  end

  function automatic wide_t row_low_base(brick_idx_t brow, logic fwd);
    return (wide_t'(brow) <<< 2) - (fwd ? wide_t'(1) : wide_t'(0));
  endfunction

  // Close the block with its last plane, or with a release alone
  // Each plane waits in pending_q until the next one is known, so the block's last
  // issued plane carries the release and the next block starts without a bubble.
  always_comb begin
    last_desc            = pending_valid_q ? pending_q : '0;
    last_desc.half       = cmd_half_i;
    last_desc.block_last = 1'b1;
    last_desc.strip_end  = cmd_i.last_of_strip;
    last_desc.job_end    = cmd_i.last_of_job;
    last_desc.strip      = cmd_i.strip;
    last_desc.strip_seq  = cmd_i.strip_seq;
  end

  // Step through the block's planes
  assign take_plane = !abort_i && cmd_valid_i && started_q && remaining_q != '0 && plane_valid_i && out_ready_i;
  assign finish_block = !abort_i && cmd_valid_i && started_q && remaining_q == '0 && out_ready_i;
  assign plane_ready_o = take_plane;
  assign cmd_pop_o = finish_block;
  assign out_valid_o = finish_block || (take_plane && plane.groups && pending_valid_q);
  assign out_o = finish_block ? last_desc : pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q       <= 1'b0;
      remaining_q     <= '0;
      pending_valid_q <= 1'b0;
    end else begin
      if (abort_i) begin
        started_q       <= 1'b0;
        pending_valid_q <= 1'b0;
      end else if (cmd_valid_i && !started_q) begin
        started_q   <= 1'b1;
        remaining_q <= CountW'(cmd_i.pm_last) - CountW'(cmd_i.pm_first) + 1'b1;
      end
      if (take_plane) begin
        remaining_q <= remaining_q - 1'b1;
        if (plane.groups) pending_valid_q <= 1'b1;
      end
      if (finish_block) begin
        started_q       <= 1'b0;
        pending_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_plane && plane.groups) pending_q <= plane;
  end

  // Fields read elsewhere
  logic unused_inputs;
  assign unused_inputs = ^{job_cfg_i, cmd_i};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_plane && in_layer |->
                   slice_a >= 0 && slice_b <= wide_t'(SB_SPAN - 1))
  else $error("plane cell outside the staged slices");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i && !started_q |->
                   cmd_i.pm_last >= cmd_i.pm_first)
  else $error("block without planes");
`endif

endmodule
