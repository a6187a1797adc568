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

  localparam pos_t Half = pos_t'(1) <<< (POS_FRAC - 1);
  localparam pos_t HalfPlusOne = Half + pos_t'(1);

  logic                           started_q;
  logic         [     CountW-1:0] remaining_q;
  logic                           extra_q;
  logic                           take_extra;
  logic                           take;
  logic                           has_planes;
  plane_idx_t                     last_m_q;
  plane_const_t                   extra_plane;
  plane_const_t                   source;
  logic         [           16:0] step_num;
  logic                           pending_valid_q;
  sb_plane_t                      pending_q;
  logic                           take_plane;
  logic                           finish_block;
  logic                           extra_fits;
  sb_plane_t                      plane;
  sb_plane_t                      last_desc;

  // Plane geometry
  wide_t                          nx;
  wide_t                          ny;
  wide_t                          nz;
  wide_t                          pad;
  wide_t                          w_low;
  wide_t                          iz0;
  wide_t                          iy0;
  wide_t                          x_round;
  wide_t                          y_round;
  wide_t                          x_round_prev;
  wide_t                          y_round_prev;
  logic                           has_prev;
  wide_t                          delta;
  wide_t                          own_low;
  wide_t                          own_high;
  wide_t                          prev_low;
  wide_t                          prev_high;
  wide_t                          hull_low;
  wide_t                          hull_high;
  logic                           own_any;
  logic                           prev_any;
  logic         [     GROUPS-1:0] group_prev;
  logic         [     GROUPS-1:0] group_hull;
  wide_t                          row_low;
  wide_t                          row_high;
  wide_t                          v_low;
  wide_t                          v_high;
  wide_t                          slice_a;
  wide_t                          slice_b;
  wide_t                          slice_lo;
  wide_t                          slice_hi;
  wide_t                          u0;
  logic                           in_layer;
  wide_t                          lag_skip;
  logic                           trigger_plane;
  logic                           forward;
  logic         [     GROUPS-1:0] group_any;

  // Subvolume ownership
  wide_t                          own_x_low;
  wide_t                          own_x_high;
  wide_t                          own_y_low;
  wide_t                          own_y_high;
  wide_t                          own_z_low;
  wide_t                          own_z_high;
  wide_t                          own_u_first;
  wide_t                          own_u_last;
  wide_t                          own_v_first;
  wide_t                          own_v_last;
  logic                           own_plane;
  wide_t                          prev_iz0;
  wide_t                          prev_x_floor;
  wide_t                          prev_y_floor;
  logic                           prev_own;
  bp_coord_t                      rows_first;
  bp_coord_t                      rows_last;

  // Job fields
  wide_t                          nx_last_q;
  wide_t                          ny_last_q;
  wide_t                          nz_last_q;
  wide_t                          pad_q;
  logic                           forward_q;
  logic         [            1:0] ss_log2_q;
  plane_idx_t                     plane_count_q;
  pos_t                           dax_q;
  pos_t                           day_q;
  pos_t                           half_plus_dax_q;
  pos_t                           half_plus_day_q;

  // Registered plane and the appended plane
  logic                           in_valid_q;
  plane_const_t                   in_q;
  wide_t                          in_x_round_q;
  wide_t                          in_y_round_q;
  wide_t                          in_x_prev_q;
  wide_t                          in_y_prev_q;
  wide_t                          in_x_next_q;
  wide_t                          in_y_next_q;
  pos_t                           in_fx_next_q;
  pos_t                           in_fy_next_q;
  wide_t                          in_x_back_q;
  wide_t                          in_y_back_q;
  wide_t                          last_x_floor_q;
  wide_t                          last_y_floor_q;
  wide_t                          last_x_round_q;
  wide_t                          last_y_round_q;
  wide_t                          extra_x_round_q;
  wide_t                          extra_y_round_q;
  pos_t                           extra_fx_q;
  pos_t                           extra_fy_q;
  logic         [GROUP_IDX_W-1:0] g_first;
  logic         [GROUP_IDX_W-1:0] g_last;
  plane_idx_t                     plane_count;

  // Register the job geometry
  // The configuration holds still through the job, and the first block reaches this stage
  // through the command queue, so a copy one cycle late is never stale when read.
  assign nx = wide_t'(job_cfg_i.setup.px);
  assign ny = wide_t'(job_cfg_i.setup.py);
  assign nz = wide_t'(job_cfg_i.setup.pz);
  assign pad = job_cfg_i.setup.dir_neg ? wide_t'((-nz) & wide_t'(BRICK_W - 1)) : '0;
  assign forward = forward_q;
  assign plane_count = plane_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nx_last_q       <= '0;
      ny_last_q       <= '0;
      nz_last_q       <= '0;
      pad_q           <= '0;
      forward_q       <= 1'b0;
      ss_log2_q       <= '0;
      plane_count_q   <= '0;
      dax_q           <= '0;
      day_q           <= '0;
      half_plus_dax_q <= '0;
      half_plus_day_q <= '0;
    end else begin
      nx_last_q       <= nx - 1;
      ny_last_q       <= ny - 1;
      nz_last_q       <= nz - 1;
      pad_q           <= pad;
      forward_q       <= !job_cfg_i.setup.sy[SHEAR_W-1];
      ss_log2_q       <= job_cfg_i.desc.ss_log2;
      plane_count_q   <= plane_idx_t'(job_cfg_i.setup.pz) << job_cfg_i.desc.ss_log2;
      dax_q           <= job_cfg_i.setup.dax;
      day_q           <= job_cfg_i.setup.day;
      half_plus_dax_q <= Half + job_cfg_i.setup.dax;
      half_plus_day_q <= Half + job_cfg_i.setup.day;
    end
  end

  // Register each plane with its rounded offsets
  // This plane and its two neighbours round to the nearest voxel here, a cycle before the
  // group and beam hulls use them.
  assign plane_ready_o = !abort_i && (!in_valid_q || take_plane);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else if (abort_i) begin
      in_valid_q <= 1'b0;
    end else if (plane_ready_o) begin
      in_valid_q <= plane_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (plane_valid_i && plane_ready_o) begin
      in_q         <= plane_i;
      in_x_round_q <= wide_t'((plane_i.fx_exact + Half) >>> POS_FRAC);
      in_y_round_q <= wide_t'((plane_i.fy_exact + Half) >>> POS_FRAC);
      in_x_prev_q  <= wide_t'((plane_i.fx_exact + ~dax_q + HalfPlusOne) >>> POS_FRAC);
      in_y_prev_q  <= wide_t'((plane_i.fy_exact + ~day_q + HalfPlusOne) >>> POS_FRAC);
      in_x_next_q  <= wide_t'((plane_i.fx_exact + half_plus_dax_q) >>> POS_FRAC);
      in_y_next_q  <= wide_t'((plane_i.fy_exact + half_plus_day_q) >>> POS_FRAC);
      in_fx_next_q <= plane_i.fx_exact + dax_q;
      in_fy_next_q <= plane_i.fy_exact + day_q;
      in_x_back_q  <= wide_t'((plane_i.fx_exact - dax_q) >>> POS_FRAC);
      in_y_back_q  <= wide_t'((plane_i.fy_exact - day_q) >>> POS_FRAC);
    end
  end

  // Place the plane in the layer
  assign w_low = (wide_t'(cmd_i.layer) <<< 2) - pad_q - wide_t'(1);
  assign iz0 = wide_t'(source.iz0);
  assign trigger_plane = extra_q && remaining_q == '0;
  assign in_layer = !cmd_i.flush && !cmd_i.empty && iz0 >= w_low + lag_skip &&
      (iz0 <= w_low + wide_t'(3) || (cmd_i.last_layer && (!cmd_i.partial || iz0 >= nz_last_q)));

  // Skip the lag slice of a tiled strip's first layer when a layer lies before it
  // That layer is the apron of the tile in front, and its slice before it was never staged.
  assign lag_skip = cmd_i.partial && cmd_i.first_layer && w_low >= 0 ? wide_t'(1) : wide_t'(0);

  always_comb begin
    slice_a = iz0 < 0 ? wide_t'(0) : (iz0 > nz_last_q ? nz_last_q : iz0);
    slice_b = iz0 + 1 > nz_last_q ? nz_last_q : iz0 + 1;
    slice_a = slice_a - w_low;
    slice_b = slice_b - w_low;
  end

  // Find the footprint's slices, iz0 - 1 to iz0 + 2 after clamping
  always_comb begin
    slice_lo = iz0 - 1 < 0 ? wide_t'(0) : (iz0 - 1 > nz_last_q ? nz_last_q : iz0 - 1);
    slice_hi = iz0 + 2 < 0 ? wide_t'(0) : (iz0 + 2 > nz_last_q ? nz_last_q : iz0 + 2);
    slice_lo = slice_lo - w_low;
    slice_hi = slice_hi - w_low;
  end

  // Append plane SS*Nz after the last plane of the last layer
  // Its rays sample nothing, but its slots carry the gradients of the last plane.
  assign step_num = (17'(last_m_q) + 17'd1 << 1) + 17'd1 - (17'd1 << ss_log2_q);

  always_comb begin
    extra_plane = '0;
    extra_plane.m = last_m_q + 1'b1;
    extra_plane.fx_exact = extra_fx_q;
    extra_plane.fy_exact = extra_fy_q;
    extra_plane.iz0 = COORD_W'($signed(step_num) >>> (ss_log2_q + 1'b1));
    extra_plane.ix0 = COORD_W'(((pos_t'(cmd_i.u_first) <<< POS_FRAC) + extra_plane.fx_exact) >>>
                               POS_FRAC);
    extra_plane.iy0 = COORD_W'(extra_plane.fy_exact >>> POS_FRAC);
    extra_plane.fx = extra_plane.fx_exact[POS_FRAC-1-:WEIGHT_W];
    extra_plane.fy = extra_plane.fy_exact[POS_FRAC-1-:WEIGHT_W];
    extra_plane.fz = weight_t'(step_num << (4'd11 - 4'(ss_log2_q)));
  end

  assign source = trigger_plane ? extra_plane : in_q;

  // Pick the offsets rounded to the nearest voxel for existence
  assign x_round = trigger_plane ? extra_x_round_q : in_x_round_q;
  assign y_round = trigger_plane ? extra_y_round_q : in_y_round_q;
  assign iy0 = wide_t'(source.iy0);

  // Locate the previous plane, whose gradients this plane's slots carry
  assign has_prev = source.m != '0;
  assign x_round_prev = trigger_plane ? last_x_round_q : in_x_prev_q;
  assign y_round_prev = trigger_plane ? last_y_round_q : in_y_prev_q;
  assign delta = forward ? wide_t'(1) : wide_t'(-1);

  // Take the beams of this plane and those one beam past the previous plane's
  always_comb begin
    own_low   = -y_round;
    own_high  = ny_last_q - y_round;
    prev_low  = delta - y_round_prev;
    prev_high = ny_last_q - y_round_prev + delta;
    hull_low  = own_any ? own_low : prev_low;
    hull_high = own_any ? own_high : prev_high;
    if (prev_any && prev_low < hull_low) hull_low = prev_low;
    if (prev_any && prev_high > hull_high) hull_high = prev_high;
  end

  // Clip beams to the block rows
  // The last row walk also takes the beams past the volume, up to two rows out. A tiled
  // strip keeps the cells up to two rows past its subvolume, because a slot carries the
  // gradient of the previous plane one beam back, and the shear can move that beam one
  // more row.
  always_comb begin
    if (forward) begin
      row_low  = (wide_t'(cmd_i.brow) <<< 2) - wide_t'(1);
      row_high = (wide_t'(cmd_i.brow) <<< 2) + wide_t'(2) + (cmd_i.last_brow ? wide_t'(3) : '0);
    end else begin
      row_low  = (wide_t'(cmd_i.brow) <<< 2) - (cmd_i.last_brow ? wide_t'(3) : '0);
      row_high = (wide_t'(cmd_i.brow) <<< 2) + wide_t'(3);
    end
    if (cmd_i.partial && row_low < own_y_low - wide_t'(2)) row_low = own_y_low - wide_t'(2);
    if (cmd_i.partial && row_high > own_y_high + wide_t'(2)) row_high = own_y_high + wide_t'(2);
    v_low  = row_low - iy0;
    v_high = row_high - iy0;
    if (v_low < hull_low) v_low = hull_low;
    if (v_high > hull_high) v_high = hull_high;
  end

  // Find groups with a ray inside the volume on this plane or the previous one
  always_comb begin
    g_first = '0;
    g_last  = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      u0 = wide_t'(cmd_i.u_first) + (wide_t'(group) <<< $clog2(NPIPE));
      group_any[group] = !trigger_plane && u0 <= wide_t'(cmd_i.u_last) &&
          u0 + x_round <= nx_last_q && u0 + wide_t'(NPIPE - 1) + x_round >= 0;
      group_prev[group] = has_prev && u0 <= wide_t'(cmd_i.u_last) &&
          u0 + x_round_prev <= nx_last_q && u0 + wide_t'(NPIPE - 1) + x_round_prev >= 0;
    end
    group_hull = group_any | group_prev;
    for (int group = GROUPS - 1; group >= 0; group--) begin
      if (group_hull[group]) g_first = GROUP_IDX_W'(group);
    end
    for (int unsigned group = 0; group < GROUPS; group++) begin
      if (group_hull[group]) g_last = GROUP_IDX_W'(group);
    end
  end

  assign own_any = group_any != '0;
  assign prev_any = group_prev != '0;

  // Take the strip's accumulator rows, every base-plane row without tiling
  assign rows_first = cmd_i.partial ? cmd_i.v_first : '0;
  assign rows_last = cmd_i.partial ? cmd_i.v_last : job_cfg_i.setup.bp_height - 1'b1;

  // Bound the cells the subvolume owns
  // A cell index of -1 belongs to the first tile of its axis, so a tile at the origin owns
  // the half voxel before cell 0. Without tiling the bounds take in every existing sample.
  always_comb begin
    own_x_low   = cmd_i.subvol.org_x == '0 ? wide_t'(-1) : wide_t'(cmd_i.subvol.org_x);
    own_y_low   = cmd_i.subvol.org_y == '0 ? wide_t'(-1) : wide_t'(cmd_i.subvol.org_y);
    own_z_low   = cmd_i.subvol.org_z == '0 ? wide_t'(-1) : wide_t'(cmd_i.subvol.org_z);
    own_x_high  = wide_t'(cmd_i.subvol.org_x) + wide_t'(cmd_i.subvol.size_x) - wide_t'(1);
    own_y_high  = wide_t'(cmd_i.subvol.org_y) + wide_t'(cmd_i.subvol.size_y) - wide_t'(1);
    own_z_high  = wide_t'(cmd_i.subvol.org_z) + wide_t'(cmd_i.subvol.size_z) - wide_t'(1);
    own_plane   = iz0 >= own_z_low && iz0 <= own_z_high;
    own_u_first = wide_t'(cmd_i.u_first) + own_x_low - wide_t'(source.ix0);
    own_u_last  = wide_t'(cmd_i.u_first) + own_x_high - wide_t'(source.ix0);
    own_v_first = own_y_low - iy0;
    own_v_last  = own_y_high - iy0;
  end

  // Bound the owned cells of the previous plane, whose gradients this plane's slots carry
  assign prev_iz0 = ((wide_t'(source.m) <<< 1) - wide_t'(1) - (wide_t'(1) <<< ss_log2_q)) >>>
      (ss_log2_q + 1'b1);
  assign prev_x_floor = trigger_plane ? last_x_floor_q : in_x_back_q;
  assign prev_y_floor = trigger_plane ? last_y_floor_q : in_y_back_q;
  assign prev_own = prev_iz0 >= own_z_low && prev_iz0 <= own_z_high;

  // Describe the plane
  always_comb begin
    plane = '0;
    plane.groups = in_layer && v_low <= v_high && group_hull != '0;
    plane.half = cmd_half_i;
    plane.reverse = !forward;
    plane.m = source.m;
    plane.first_plane = source.m == '0;
    plane.last_plane = source.m == plane_count - 1'b1;
    plane.fx_exact = source.fx_exact;
    plane.fy_exact = source.fy_exact;
    plane.weights.fx = source.fx;
    plane.weights.fy = source.fy;
    plane.weights.fz = source.fz;
    plane.ix0 = source.ix0;
    plane.x_round = COORD_W'(x_round);
    plane.y_round = COORD_W'(y_round);
    plane.trigger_only = trigger_plane;
    plane.iy0 = source.iy0;
    plane.v_first = COORD_W'(forward ? v_low : v_high);
    plane.v_last = COORD_W'(forward ? v_high : v_low);
    plane.g_first = g_first;
    plane.g_last = g_last;
    plane.y_base = COORD_W'(row_low_base(cmd_i.brow, forward));
    plane.slice_a = 3'(slice_a);
    plane.slice_b = 3'(slice_b);
    plane.slice_lo = slice_lo < 0 ? 3'd0 : 3'(slice_lo);
    plane.slice_hi = slice_hi > wide_t'(SB_SPAN - 1) ? 3'(SB_SPAN - 1) : 3'(slice_hi);
    plane.layer_near = {slice_hi > wide_t'(SB_SPAN - 1), slice_lo <= 0};
    plane.col_base = COORD_W'(wide_t'(cmd_i.bx_first) <<< 2);
    plane.col_last     = COORD_W'(((wide_t'(cmd_i.bx_last) - wide_t'(cmd_i.bx_first)) <<< 2) + wide_t'(3));
    plane.own_plane = own_plane;
    plane.org_y = cmd_i.subvol.org_y;
    plane.org_z = cmd_i.subvol.org_z;
    plane.org_x = cmd_i.subvol.org_x;
    plane.size_x = cmd_i.subvol.size_x;
    plane.size_y = cmd_i.subvol.size_y;
    plane.size_z = cmd_i.subvol.size_z;
    plane.own_u_first = (COORD_W + 3)'(own_u_first);
    plane.own_u_last = (COORD_W + 3)'(own_u_last);
    plane.own_v_first = (COORD_W + 3)'(own_v_first);
    plane.own_v_last = (COORD_W + 3)'(own_v_last);
    plane.prev_own = prev_own;
    plane.prev_u_first = own_x_low - prev_x_floor;
    plane.prev_u_last = own_x_high - prev_x_floor;
    plane.prev_v_first = own_y_low - prev_y_floor;
    plane.prev_v_last = own_y_high - prev_y_floor;
    plane.u_first = cmd_i.u_first;
    plane.u_last = cmd_i.u_last;
    plane.rows_first = rows_first;
    plane.rows_last = rows_last;
    plane.partial = cmd_i.partial;
    plane.strip = cmd_i.strip;
    plane.strip_seq = cmd_i.strip_seq;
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
    last_desc.u_first    = cmd_i.u_first;
    last_desc.u_last     = cmd_i.u_last;
    last_desc.rows_first = rows_first;
    last_desc.rows_last  = rows_last;
    last_desc.partial    = cmd_i.partial;
    last_desc.org_x      = cmd_i.subvol.org_x;
    last_desc.org_y      = cmd_i.subvol.org_y;
    last_desc.org_z      = cmd_i.subvol.org_z;
    last_desc.size_x     = cmd_i.subvol.size_x;
    last_desc.size_y     = cmd_i.subvol.size_y;
    last_desc.size_z     = cmd_i.subvol.size_z;
  end

  // Append plane SS*Nz only behind the volume's last plane, never at a tile seam
  assign extra_fits = !cmd_i.partial || cmd_i.pm_last == plane_count - 1'b1;

  // Step through the block's planes
  // An empty or flush block comes without planes and closes in the cycle after it starts.
  assign has_planes = !cmd_i.empty && !cmd_i.flush;
  assign take_plane = !abort_i && cmd_valid_i && started_q && remaining_q != '0 && in_valid_q &&
      out_ready_i;
  assign take_extra = !abort_i && cmd_valid_i && started_q && remaining_q == '0 && extra_q &&
      out_ready_i;
  assign take = take_plane || take_extra;
  assign finish_block = !abort_i && cmd_valid_i && started_q && remaining_q == '0 && !extra_q &&
      out_ready_i;
  assign cmd_pop_o = finish_block;
  assign out_valid_o = finish_block || (take && plane.groups && pending_valid_q);
  assign out_o = finish_block ? last_desc : pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q       <= 1'b0;
      remaining_q     <= '0;
      extra_q         <= 1'b0;
      pending_valid_q <= 1'b0;
    end else begin
      if (abort_i) begin
        started_q       <= 1'b0;
        pending_valid_q <= 1'b0;
      end else if (cmd_valid_i && !started_q) begin
        started_q   <= 1'b1;
        remaining_q <= has_planes ? CountW'(cmd_i.pm_last) - CountW'(cmd_i.pm_first) + 1'b1 : '0;
        extra_q     <= cmd_i.last_layer && has_planes && extra_fits;
      end
      if (take_plane) remaining_q <= remaining_q - 1'b1;
      if (take_extra) extra_q <= 1'b0;
      if (take && plane.groups) pending_valid_q <= 1'b1;
      if (finish_block) begin
        started_q       <= 1'b0;
        pending_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && plane.groups) pending_q <= plane;
    if (take_plane) begin
      last_m_q        <= in_q.m;
      last_x_round_q  <= in_x_round_q;
      last_y_round_q  <= in_y_round_q;
      extra_fx_q      <= in_fx_next_q;
      extra_fy_q      <= in_fy_next_q;
      extra_x_round_q <= in_x_next_q;
      extra_y_round_q <= in_y_next_q;
      last_x_floor_q  <= wide_t'(in_q.fx_exact >>> POS_FRAC);
      last_y_floor_q  <= wide_t'(in_q.fy_exact >>> POS_FRAC);
    end
  end

  // Fields read elsewhere
  logic unused_inputs;
  assign unused_inputs = ^{job_cfg_i, cmd_i};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && in_layer |->
                   slice_a >= 0 && slice_b <= wide_t'(SB_SPAN - 1))
  else $error("plane cell outside the staged slices");

  assert property (@(posedge clk_i) disable iff (!rst_ni) take_extra |->
                   last_m_q == plane_count - 1'b1)
  else $error("extra plane after a plane other than the last");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i && !started_q &&
                   has_planes |-> cmd_i.pm_last >= cmd_i.pm_first)
  else $error("block without planes");
`endif

endmodule
