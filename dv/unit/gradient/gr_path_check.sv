// Sample path check: slice buffer, interpolation and gradients

module gr_path_check #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    parameter int ID = 0
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  import mvr_pkg::*;
  import gr_model_pkg::*;

  localparam int unsigned NPIPE = CFG.npipe;
  localparam int unsigned W = CFG.strip_w;
  localparam int unsigned LANES = NPIPE + 2;
  localparam longint One = 64'sd1 <<< POS_FRAC;
  localparam longint HalfVoxel = 64'sd1 <<< (POS_FRAC - 1);
  localparam int unsigned PoisonJob = 14;
  localparam int unsigned Jobs = PoisonJob + 2;
  localparam int unsigned AbortJob = 7;

  logic rst_n;
  logic abort;
  logic abort_pulse;

  job_cfg_t job_cfg;
  logic block_valid;
  logic block_ready;
  block_cmd_t block;
  logic plane_valid;
  logic plane_ready;
  plane_const_t plane;
  logic brick_valid;
  logic brick_ready;
  fetch_brick_t brick;
  logic [ACC_ROW_W:0] acc_rows_free;
  logic [ACC_ROW_W-1:0] rows_ready;
  logic [31:0] scrub_ival;
  logic scrub_extra;
  logic issue_valid;
  lane_meta_t issue_meta;
  sample_weights_t issue_weights;
  sample_cell_t issue_lane[LANES];
  ecc_event_t staging_ecc;
  ecc_event_t slice_ecc;
  ecc_event_t beam_ecc;
  logic sample_valid;
  lane_meta_t sample_meta;
  lane_sample_t sample_lane[LANES];
  logic out_valid;
  lane_meta_t out_meta;
  lane_grad_t out_lane[NPIPE];
  ecc_event_t block_ecc;
  ecc_event_t layer_ecc;
  logic strip_valid;
  strip_desc_t strip_desc;

  // Count ready rows from the issue stage's own strip base
  assign rows_ready = u_slicebuf.u_issue.strip_base_q + ACC_ROW_W'(acc_rows_free);

  mvr_slicebuf #(
      .CFG(CFG)
  ) u_slicebuf (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .abort_i        (abort),
      .job_cfg_i      (job_cfg),
      .block_valid_i  (block_valid),
      .block_ready_o  (block_ready),
      .block_i        (block),
      .plane_valid_i  (plane_valid),
      .plane_ready_o  (plane_ready),
      .plane_i        (plane),
      .brick_valid_i  (brick_valid),
      .brick_ready_o  (brick_ready),
      .brick_i        (brick),
      .rows_ready_i   (rows_ready),
      .opaque_strip_i (1'b0),
      .opaque_seq_i   ('0),
      .drop_query_valid_o(),
      .drop_query_refresh_o(),
      .drop_query_v_o    (),
      .drop_query_seq_o  (),
      .drop_query_ready_i(1'b0),
      .drop_rsp_valid_i  (1'b0),
      .drop_rsp_rays_i   ('0),
      .scrub_ival_i   (scrub_ival),
      .scrub_extra_i  (scrub_extra),
      .strip_valid_o  (strip_valid),
      .strip_ready_i  (1'b1),
      .strip_o        (strip_desc),
      .issue_valid_o  (issue_valid),
      .issue_meta_o   (issue_meta),
      .issue_weights_o(issue_weights),
      .issue_lane_o   (issue_lane),
      .staging_ecc_o  (staging_ecc),
      .slice_ecc_o    (slice_ecc),
      .beam_ecc_o     (beam_ecc)
  );

  mvr_interp #(
      .CFG(CFG)
  ) u_interp (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_valid_i  (issue_valid),
      .in_meta_i   (issue_meta),
      .in_weights_i(issue_weights),
      .in_lane_i   (issue_lane),
      .out_valid_o (sample_valid),
      .out_meta_o  (sample_meta),
      .out_lane_o  (sample_lane)
  );

  mvr_gradient #(
      .CFG(CFG)
  ) u_gradient (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .job_cfg_i  (job_cfg),
      .abort_i    (abort_pulse),
      .in_valid_i (sample_valid),
      .in_meta_i  (sample_meta),
      .in_lane_i  (sample_lane),
      .out_valid_o(out_valid),
      .out_meta_o (out_meta),
      .out_lane_o (out_lane),
      .block_ecc_o(block_ecc),
      .layer_ecc_o(layer_ecc)
  );

  // Job geometry, permuted axes
  int px, py, pz, ss, ss_log2, major, dir_neg, gm_shift;
  longint sx, sy, x0, y0;
  int bw, bh;
  int obj_nx, obj_ny, obj_nz, obj_bx, obj_by, obj_bz;
  int sub_org[3];
  int sub_size[3];
  int box_seed;
  bit partial_on;
  int strip_v_first[int];
  int strip_v_last[int];
  int strip_live_layer[int];
  int strip_live_row[int];
  int live_pad;
  int live_layers;
  int live_row_first;
  int live_row_last;
  int unsigned volume[];
  bit brick_skip[];
  bit brick_poison[];

  // Stimulus queues
  block_cmd_t block_queue[$];
  plane_const_t plane_queue[$];
  fetch_brick_t brick_queue[$];

  // Checker state
  longint cycle;
  int checked_groups;
  int checked_lanes;
  int samples_seen;
  int samples_expected;
  int strip_samples[int];
  int strip_expected[int];
  bit job_ended;
  bit seen[longint];
  longint last_pass_cycle[longint];
  int last_pass_plane[longint];
  int ring_base;
  bit aborted;
  bit resync_base;
  int strip_seq_next;
  int current_strip;
  bit full_rate;
  int flagged_lanes;
  int poison_ahead_lanes;
  int row_poisoned_lanes;
  int back_only_lanes;
  int w_only_lanes;
  int ahead_lanes;
  int ahead_checked;
  int poisoned_events;
  int after_event_centres;
  int outside_window_lanes;
  int poison_odds;
  bit skip_on;
  int window_first[int];
  int window_last[int];
  int missing_neighbours;
  int issued_slots;
  int sample_slots;
  int layer_reads;
  bit flipping;
  int flips;
  int corrected_events;
  bit double_flipping;
  bit poison_read;
  int double_flips;
  int uncorrected_events;
  int poisoned_lanes;

  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && (a < 0)) q = q - 1;
    return q;
  endfunction

  function automatic int clamp(longint value, int high);
    if (value < 0) return 0;
    if (value > high) return high;
    return int'(value);
  endfunction

  function automatic longint shear_x(int m);
    return x0 + sx * (2 * m + 1 - ss) * (8 / ss);
  endfunction

  function automatic longint shear_y(int m);
    return y0 + sy * (2 * m + 1 - ss) * (8 / ss);
  endfunction

  function automatic int step_floor(int m);
    return int'(floor_div(2 * m + 1 - ss, 2 * ss));
  endfunction

  function automatic int step_weight(int m);
    longint num;
    num = 2 * m + 1 - ss;
    return int'((num - floor_div(num, 2 * ss) * 2 * ss) * 4096 / (2 * ss));
  endfunction

  function automatic bit sample_exists(longint u, longint v, int m);
    longint x;
    longint y;
    x = u * One + shear_x(m);
    y = v * One + shear_y(m);
    return m >= 0 && m < ss * pz && x >= -HalfVoxel && x < px * One - HalfVoxel &&
        y >= -HalfVoxel && y < py * One - HalfVoxel;
  endfunction

  // Gradients the path delivers, in a tiled strip only those of groups with an owned cell
  // whose carrying slot, one plane on and one beam ahead, follows a fetched brick
  function automatic bit sample_counted(longint u, longint v, int m);
    int u0;
    bit owns;
    if (!sample_exists(u, v, m)) return 1'b0;
    if (!partial_on) return 1'b1;
    if (!block_live(int'(u / W), sy >= 0 ? v + 1 : v - 1, m + 1)) return 1'b0;
    u0 = int'(u / W) * W + int'(u % W) / NPIPE * NPIPE;
    owns = 1'b0;
    for (int lane = 0; lane < NPIPE; lane++) begin
      if (cell_owned(floor_div((u0 + lane) * One + shear_x(m), One),
                     floor_div(v * One + shear_y(m), One), step_floor(m)))
        owns = 1'b1;
    end
    return owns;
  endfunction

  // Map permuted voxel coordinates to object ones
  task automatic to_object(input int x, input int y, input int zp, output int ox, output int oy,
                           output int oz);
    case (major)
      0: begin
        ox = zp;
        oy = x;
        oz = y;
      end
      1: begin
        ox = y;
        oy = zp;
        oz = x;
      end
      default: begin
        ox = x;
        oy = y;
        oz = zp;
      end
    endcase
  endtask

  function automatic int brick_index(int ox, int oy, int oz);
    return (ox / 4) + obj_bx * ((oy / 4) + obj_by * (oz / 4));
  endfunction

  // Expected lane_cell of a lane
  task automatic expected_cell(input longint u, input longint v, input int m,
                               output sample_cell_t lane_cell, output bit poison_row,
                               output bit poison_ahead);
    longint ix, iy;
    int iw;
    lane_cell = '0;
    ix = floor_div(u * One + shear_x(m), One);
    iy = floor_div(v * One + shear_y(m), One);
    iw = step_floor(m);
    lane_cell.exists = sample_exists(u, v, m);
    lane_cell.owned = lane_cell.exists && cell_owned(ix, iy, iw);
    for (int index = 0; index < 8; index++) begin
      int cx, cy, cw, zp, ox, oy, oz, b;
      cx = clamp(ix + index % 2, px - 1);
      cy = clamp(iy + (index / 2) % 2, py - 1);
      cw = clamp(iw + index / 4, pz - 1);
      zp = dir_neg ? pz - 1 - cw : cw;
      to_object(cx, cy, zp, ox, oy, oz);
      b = brick_index(ox, oy, oz);
      lane_cell.voxels[index] = (brick_skip[b] || brick_poison[b]) ? '0 :
          16'(volume[ox+obj_nx*(oy+obj_ny*oz)]);
    end
    footprint(u < 0 ? 0 : int'(u / W), ix, iy, iw, lane_cell.skipped, lane_cell.poisoned,
              poison_row, poison_ahead);
  endtask

  // Random job in permuted axes
  task automatic make_job(input int job);
    int dims[3];
    longint ax0, axl, ay0, ayl;
    int r;
    ss_log2 = $urandom_range(2, 0);
    ss = 1 << ss_log2;
    major = $urandom_range(2, 0);
    dir_neg = $urandom_range(1, 0);
    px = $urandom_range(14, 1);
    py = $urandom_range(14, 1);
    pz = $urandom_range(14, 1);
    if ($urandom_range(3, 0) == 0) px = $urandom_range(2, 1);
    else if ($urandom_range(2, 0) == 0) px = $urandom_range(3 * W / 2, W - 4);
    if ($urandom_range(3, 0) == 0) py = $urandom_range(2, 1);
    r = $urandom_range(5, 0);
    sx = r == 0 ? 0 : r == 1 ? (64'sd1 <<< 24) : r == 2 ? -(64'sd1 <<< 24) :
        longint'($urandom_range(1 << 25, 0)) - (64'sd1 <<< 24);
    r = $urandom_range(5, 0);
    sy = r == 0 ? 0 : r == 1 ? (64'sd1 <<< 24) : r == 2 ? -(64'sd1 <<< 24) :
        longint'($urandom_range(1 << 25, 0)) - (64'sd1 <<< 24);
    if (job == 0) begin
      // Thin along y: one beam per plane, 8x1x64 along z
      major = 2;
      px = 8;
      py = 1;
      pz = 64;
    end
    if (job == 1) begin
      // One voxel thick along the slice axis
      pz = 1;
    end
    if (job == 2) begin
      // One voxel thick across the beams
      px = 1;
    end
    if (job == 3) begin
      // Wider than a strip, full shear, beams ending on a brick row
      ss_log2 = 0;
      ss = 1;
      py = 8;
      px = W + 6;
      sx = (job & 1) != 0 ? (64'sd1 <<< 24) : -(64'sd1 <<< 24);
      sy = (64'sd1 <<< 24);
    end
    if (job == 4) sy = -(64'sd1 <<< 24);
    if (job == AbortJob) begin
      // Several strips and layers, so the abort lands partway
      px = $urandom_range(3 * W / 2, W - 4);
      py = $urandom_range(14, 9);
      pz = $urandom_range(14, 9);
    end
    if (job == 6) begin
      // Long enough for the flipped bits to be read back
      px = W + 4;
      py = 12;
      pz = 12;
      ss_log2 = 1;
      ss = 2;
    end
    poison_odds = 15;
    if (job >= PoisonJob) begin
      // Tiled and sheared, with many poisoned bricks, walking forward at SS 2 and back at SS 4
      ss_log2 = job == PoisonJob ? 1 : 2;
      ss = 1 << ss_log2;
      px = $urandom_range(3 * W / 2, W - 4);
      py = $urandom_range(16, 9);
      pz = $urandom_range(16, 9);
      sx = longint'($urandom_range(1 << 25, 0)) - (64'sd1 <<< 24);
      sy = longint'($urandom_range(1 << 24, 1));
      if (job != PoisonJob) sy = -sy;
      poison_odds = 3;
    end
    gm_shift = $urandom_range(4, 0);
    full_rate = job == 5;
    x0 = 0;
    y0 = 0;
    ax0 = shear_x(0);
    axl = shear_x(ss * pz - 1);
    ay0 = shear_y(0);
    ayl = shear_y(ss * pz - 1);
    x0 = -HalfVoxel - (ax0 > axl ? ax0 : axl);
    y0 = -HalfVoxel - (ay0 > ayl ? ay0 : ayl);
    bw = px + int'(floor_div((axl > ax0 ? axl - ax0 : ax0 - axl) + One - 1, One));
    bh = py + int'(floor_div((ayl > ay0 ? ayl - ay0 : ay0 - ayl) + One - 1, One));

    case (major)
      0: begin
        obj_nx = pz;
        obj_ny = px;
        obj_nz = py;
      end
      1: begin
        obj_nx = py;
        obj_ny = pz;
        obj_nz = px;
      end
      default: begin
        obj_nx = px;
        obj_ny = py;
        obj_nz = pz;
      end
    endcase
    obj_bx = (obj_nx + 3) / 4;
    obj_by = (obj_ny + 3) / 4;
    obj_bz = (obj_nz + 3) / 4;
    make_volume();

    job_cfg                 = '0;
    job_cfg.desc.ss_log2    = 2'(ss_log2);
    job_cfg.desc.gm_shift   = 4'(gm_shift);
    job_cfg.setup.major     = axis_e'(major);
    job_cfg.setup.dir_neg   = dir_neg[0];
    job_cfg.setup.px        = dim_t'(px);
    job_cfg.setup.py        = dim_t'(py);
    job_cfg.setup.pz        = dim_t'(pz);
    job_cfg.setup.sx        = shear_t'(sx);
    job_cfg.setup.sy        = shear_t'(sy);
    job_cfg.setup.x0        = pos_t'(x0);
    job_cfg.setup.y0        = pos_t'(y0);
    job_cfg.setup.bp_width  = bp_coord_t'(bw);
    job_cfg.setup.bp_height = bp_coord_t'(bh);
    job_cfg.setup.dax       = pos_t'(sx * 16 / ss);
    job_cfg.setup.day       = pos_t'(sy * 16 / ss);
    box_seed = (ID * 1000 + job) * 7919 + 12345;
    whole_subvolume();
    partial_on = job >= 10 && job % 2 == 0 || job >= PoisonJob;
    // Tiles start on a brick row
    if (partial_on) begin
      random_subvolume();
      sub_size[1] += sub_org[1] % 4;
      sub_org[1] -= sub_org[1] % 4;
    end

    // Skip every brick of the front layer in job 12, so its strips fetch a brick only from
    // the second layer on, and the gradients there use the samples of the skipped layer
    if (job == 12) begin
      foreach (brick_skip[i]) begin
        int front;
        case (major)
          0: front = i % obj_bx;
          1: front = (i / obj_bx) % obj_by;
          default: front = i / (obj_bx * obj_by);
        endcase
        if (dir_neg) front = (major == 0 ? obj_bx : major == 1 ? obj_by : obj_bz) - 1 - front;
        brick_skip[i] = front == 0;
        brick_poison[i] = 1'b0;
      end
    end
  endtask

  // Random voxels and brick flags for the job's geometry
  task automatic make_volume();
    volume = new[obj_nx * obj_ny * obj_nz];
    foreach (volume[i]) volume[i] = $urandom_range(16'hFFFF, 0);
    brick_skip   = new[obj_bx * obj_by * obj_bz];
    brick_poison = new[obj_bx * obj_by * obj_bz];
    // Send the neighbouring bitmap bits for every job, as the fetch does with skipping on
    skip_on = 1'b1;
    foreach (brick_skip[i]) begin
      brick_skip[i]   = $urandom_range(15, 0) == 0;
      brick_poison[i] = !brick_skip[i] && $urandom_range(poison_odds, 0) == 0;
    end
  endtask

  `include "sb_stream_ref.svh"

  // Drive the streams with random gaps
  always @(posedge clk) begin
    if (rst_n && abort) begin
      block_queue.delete();
      plane_queue.delete();
      brick_queue.delete();
      block_valid <= 1'b0;
      plane_valid <= 1'b0;
      brick_valid <= 1'b0;
    end else if (rst_n) begin
      if (block_valid && block_ready) void'(block_queue.pop_front());
      if (plane_valid && plane_ready) void'(plane_queue.pop_front());
      if (brick_valid && brick_ready) void'(brick_queue.pop_front());
      block_valid <= block_queue.size() > (block_valid && block_ready ? 1 : 0) &&
          (full_rate || $urandom_range(
          3, 0
      ) != 0);
      plane_valid <= plane_queue.size() > (plane_valid && plane_ready ? 1 : 0) &&
          (full_rate || $urandom_range(
          7, 0
      ) != 0);
      brick_valid <= brick_queue.size() > (brick_valid && brick_ready ? 1 : 0) &&
          (full_rate || $urandom_range(
          3, 0
      ) != 0);
      scrub_extra <= !full_rate && $urandom_range(499, 0) == 0;
      if (full_rate) acc_rows_free <= (ACC_ROW_W + 1)'(2 * CFG.max_dim);
      else if ($urandom_range(63, 0) == 0) begin
        if ($urandom_range(1, 0) != 0) acc_rows_free <= (ACC_ROW_W + 1)'(2 * CFG.max_dim);
        else acc_rows_free <= (ACC_ROW_W + 1)'($urandom_range(bh, 0));
      end
    end
  end

  always_comb begin
    block = block_queue.size() > 0 ? block_queue[0] : '0;
    plane = plane_queue.size() > 0 ? plane_queue[0] : '0;
    brick = brick_queue.size() > 0 ? brick_queue[0] : '0;
  end

  task automatic expected_sample(input longint u, input longint v, input int m,
                                 output lane_sample_t sample, output bit poison_row,
                                 output bit poison_ahead);
    sample_cell_t lane_cell;
    longint fx, fy, fz;
    expected_cell(u, v, m, lane_cell, poison_row, poison_ahead);
    fx = (shear_x(m) >>> 16) & 12'hFFF;
    fy = (shear_y(m) >>> 16) & 12'hFFF;
    fz = step_weight(m);
    sample.owned = lane_cell.owned;
    sample.exists = lane_cell.exists;
    sample.skipped = lane_cell.skipped;
    sample.poisoned = lane_cell.poisoned;
    {sample.value, sample.frac} = fine_t'(fine_sample(lane_cell.voxels, fx, fy, fz));
  endtask

  // Gradient of one sample from its six neighbours; flags are the centre's
  // The centre is also poisoned by a brick of the next brick row of the walk that its
  // footprint meets, which the slice buffer could not stage with it.
  task automatic expected_grad(input longint u, input longint v, input int m,
                               output lane_grad_t grad);
    gr_stencil_t stencil;
    lane_sample_t centre;
    lane_sample_t near[6];
    int offsets[6][3];
    bit centre_row;
    bit centre_ahead;
    bit near_row;
    bit near_ahead;
    bit back_poisoned;
    bit w_poisoned;
    offsets = '{'{-1, 0, 0}, '{1, 0, 0}, '{0, -1, 0}, '{0, 1, 0}, '{0, 0, -1}, '{0, 0, 1}};
    expected_sample(u, v, m, centre, centre_row, centre_ahead);
    if (centre_ahead && !centre.poisoned && !centre_row) poison_ahead_lanes++;
    if (centre_row && !centre.poisoned) row_poisoned_lanes++;
    centre.poisoned |= centre_row;
    stencil.centre = centre;
    back_poisoned = 1'b0;
    w_poisoned = 1'b0;
    foreach (near[index]) begin
      if (sample_exists(u + offsets[index][0], v + offsets[index][1], m + offsets[index][2])) begin
        expected_sample(u + offsets[index][0], v + offsets[index][1], m + offsets[index][2],
                        near[index], near_row, near_ahead);
        // Note the back and w neighbours, which can be poisoned where the centre is not
        if (index == (sy >= 0 ? 2 : 3) && near[index].poisoned) back_poisoned = 1'b1;
        if (index >= 4 && near[index].poisoned) w_poisoned = 1'b1;
      end else begin
        near[index] = '0;
        missing_neighbours++;
      end
    end
    if (back_poisoned && !centre.poisoned) back_only_lanes++;
    if (w_poisoned && !centre.poisoned) w_only_lanes++;
    stencil.x_low  = '{exists: near[0].exists, fine: {near[0].value, near[0].frac}};
    stencil.x_high = '{exists: near[1].exists, fine: {near[1].value, near[1].frac}};
    stencil.y_low  = '{exists: near[2].exists, fine: {near[2].value, near[2].frac}};
    stencil.y_high = '{exists: near[3].exists, fine: {near[3].value, near[3].frac}};
    stencil.w_low  = '{exists: near[4].exists, fine: {near[4].value, near[4].frac}};
    stencil.w_high = '{exists: near[5].exists, fine: {near[5].value, near[5].frac}};
    if (stencil.centre.skipped || stencil.centre.poisoned) flagged_lanes++;
    grad = model(stencil, job_cfg);
  endtask

  // Count issue slots, and those that carry samples of their own
  always @(posedge clk) begin
    if (rst_n && issue_valid && issue_meta.kind == TOK_GROUP) begin
      bit any;
      any = 1'b0;
      for (int lane = 1; lane <= NPIPE; lane++) any |= issue_lane[lane].exists;
      issued_slots++;
      if (any) sample_slots++;
    end
    if (rst_n) layer_reads += $countones(u_gradient.layer_re);

    // Take the ring base after an abort from the first group the slice buffer issues
    if (rst_n && issue_valid && issue_meta.kind == TOK_GROUP && resync_base) begin
      int base;
      base = (int'(issue_meta.acc_row) - int'($signed(issue_meta.v)) +
              strip_v_first[int'(issue_meta.strip)] + 2 * CFG.max_dim) % (2 * CFG.max_dim);
      $display("[%0t] config %0d ring base %0d after the abort, %0d before", $time, ID, base,
               ring_base);
      ring_base   = base;
      resync_base = 1'b0;
    end
  end

  // Check the gradient stream against the model
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && $isunknown(out_valid)) begin
      $error("gradient valid unknown");
      errors++;
    end
    if (rst_n && out_valid && aborted) begin
      $error("gradient of the aborted job (m %0d v %0d u0 %0d) after the abort", out_meta.m,
             $signed(out_meta.v), out_meta.u0);
      errors++;
    end else if (rst_n && out_valid) begin
      case (out_meta.kind)
        TOK_GROUP: check_group();
        TOK_STRIP_END: begin
          check_event(current_strip, 1'b0, 0, 0, out_meta.block_poison);
          check_strip_events(current_strip);
          if (strip_samples[current_strip] != strip_expected[current_strip]) begin
            $error("strip %0d ended after %0d of %0d gradients", current_strip,
                   strip_samples[current_strip], strip_expected[current_strip]);
            errors++;
          end
          $display("[%0t] config %0d strip %0d done, %0d gradients", $time, ID, current_strip,
                   strip_samples[current_strip]);
          ring_base = (ring_base + strip_v_last[current_strip] - strip_v_first[current_strip] + 1) %
              (2 * CFG.max_dim);
          current_strip++;
        end
        TOK_JOB_END: begin
          check_event(current_strip, 1'b0, 0, 0, out_meta.block_poison);
          job_ended = 1'b1;
        end
        default: check_event(current_strip, 1'b0, 0, 0, out_meta.block_poison);
      endcase
      if (out_meta.block_poison.valid && out_meta.block_poison.mask != '0) poisoned_events++;
    end
    if (rst_n && (staging_ecc.corrected || slice_ecc.corrected || beam_ecc.corrected ||
                  staging_ecc.uncorrected || slice_ecc.uncorrected || beam_ecc.uncorrected))
        begin
      $error("unexpected ECC event");
      errors++;
    end
    if (rst_n && (block_ecc.uncorrected || layer_ecc.uncorrected)) begin
      uncorrected_events++;
      if (double_flipping) begin
        poison_read <= 1'b1;
      end else begin
        $error("uncorrectable ECC event without a double-bit flip (block %0b, layer %0b)",
               block_ecc.uncorrected, layer_ecc.uncorrected);
        errors++;
      end
    end
    if (rst_n && (block_ecc.corrected || layer_ecc.corrected)) begin
      corrected_events++;
      if (!flipping) begin
        $error("corrected ECC event without a flipped bit");
        errors++;
      end
    end
  end

  // Outputs come from registers, so they change only at the clock edge
  logic       valid_early;
  ecc_event_t block_early;
  ecc_event_t layer_early;

  always @(posedge clk) begin
    if (rst_n && (out_valid !== valid_early || block_ecc !== block_early ||
                  layer_ecc !== layer_early)) begin
      $error("gradient outputs changed within a cycle");
      errors++;
    end
    #1;
    valid_early = out_valid;
    block_early = block_ecc;
    layer_early = layer_ecc;
  end

  // Store events leave the unit a cycle after the wrappers report them
  logic [15:0] bank_corr;
  logic [15:0] bank_uncorr;
  logic [ 7:0] layer_bank_corr;
  logic [ 7:0] layer_bank_uncorr;
  int          reported_q     [4];

  for (genvar bank = 0; bank < 16; bank++) begin : g_block_events
    assign bank_corr[bank]   = u_gradient.g_block[bank].u_bank.ecc_corr_o;
    assign bank_uncorr[bank] = u_gradient.g_block[bank].u_bank.ecc_uncorr_o;
  end

  for (genvar bank = 0; bank < 8; bank++) begin : g_layer_events
    assign layer_bank_corr[bank]   = u_gradient.g_layer[bank].u_bank.ecc_corr_o;
    assign layer_bank_uncorr[bank] = u_gradient.g_layer[bank].u_bank.ecc_uncorr_o;
  end

  always @(posedge clk) begin
    if (rst_n && (int'(block_ecc.corrected) != reported_q[0] ||
                  int'(block_ecc.uncorrected) != reported_q[1] ||
                  int'(layer_ecc.corrected) != reported_q[2] ||
                  int'(layer_ecc.uncorrected) != reported_q[3])) begin
      $error("store events %0d %0d %0d %0d, the wrappers reported %0d %0d %0d %0d a cycle before",
             block_ecc.corrected, block_ecc.uncorrected, layer_ecc.corrected,
             layer_ecc.uncorrected, reported_q[0], reported_q[1], reported_q[2], reported_q[3]);
      errors++;
    end
    reported_q[0] = rst_n ? $countones(bank_corr) : 0;
    reported_q[1] = rst_n ? $countones(bank_uncorr) : 0;
    reported_q[2] = rst_n ? $countones(layer_bank_corr) : 0;
    reported_q[3] = rst_n ? $countones(layer_bank_uncorr) : 0;
  end

  task automatic check_group();
    int m, v, u0;
    longint key;
    m  = int'(out_meta.m);
    v  = int'($signed(out_meta.v));
    u0 = int'(out_meta.u0);
    checked_groups++;
    if ($isunknown(out_meta)) begin
      $error("gradient metadata has unknown bits: %h", out_meta);
      errors++;
    end
    if (int'(out_meta.strip) != current_strip ||
        u0 != current_strip * W + int'(out_meta.group) * NPIPE) begin
      $error("gradient group of strip %0d u0 %0d out of place", out_meta.strip, u0);
      errors++;
    end
    if (int'(out_meta.acc_row) != (ring_base + v - strip_v_first[current_strip] +
        2 * CFG.max_dim) % (2 * CFG.max_dim)) begin
      $error("beam %0d on accumulator row %0d", v, out_meta.acc_row);
      errors++;
    end
    if (out_meta.first_plane != (m == 0) || out_meta.last_plane != (m == ss * pz - 1) ||
        out_meta.fx_exact != pos_t'(shear_x(
            m
        )) || out_meta.fy_exact != pos_t'(shear_y(
            m
        ))) begin
      $error("plane %0d metadata wrong", m);
      errors++;
    end

    // Spacing and order of a ray's gradients
    key = longint'(u0) * 65536 + v;
    if (last_pass_cycle.exists(key)) begin
      if (cycle - last_pass_cycle[key] < 4 || m <= last_pass_plane[key]) begin
        $error("group u0 %0d v %0d: plane %0d after plane %0d, %0d cycles apart", u0, v, m,
               last_pass_plane[key], cycle - last_pass_cycle[key]);
        errors++;
      end
    end
    last_pass_cycle[key] = cycle;
    last_pass_plane[key] = m;

    // Every lane's gradient
    for (int lane = 0; lane < NPIPE; lane++) begin
      lane_grad_t expected;
      longint u, sample_key;
      u = u0 + lane;
      if (!sample_counted(u, v, m)) begin
        if (out_lane[lane].s.exists !== 1'b0 && !(poison_read && out_lane[lane].s.poisoned)) begin
          $error("m %0d v %0d u %0d: gradient of a missing sample", m, v, u);
          errors++;
        end
        continue;
      end
      expected_grad(u, v, m, expected);
      checked_lanes++;
      // Once a poisoned word is read, a gradient may differ only if it is marked poisoned
      if (poison_read && out_lane[lane].s.poisoned && !expected.s.poisoned) poisoned_lanes++;
      if (out_lane[lane] !== expected && !(poison_read && out_lane[lane].s.poisoned)) begin
        $error("m %0d v %0d u %0d: gradient %h, expected %h", m, v, u, out_lane[lane], expected);
        errors++;
      end
      sample_key = (longint'(m) * 4096 + v) * 4096 + u;
      if (seen.exists(sample_key)) begin
        $error("sample m %0d v %0d u %0d has two gradients", m, v, u);
        errors++;
      end
      seen[sample_key] = 1'b1;
      samples_seen++;
      strip_samples[current_strip]++;
    end

    check_ahead(m, v, u0);
    check_event(current_strip, 1'b1, slot_walk(current_strip, v + (sy >= 0 ? 1 : -1), m + 1),
                slot_layer(v + (sy >= 0 ? 1 : -1), m + 1), out_meta.block_poison);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Check the next-layer bricks named for each delivered centre against its footprint, and
  // that the centre comes no later than the block after each block of them in the walk
  task automatic check_ahead(int m, int v, int u0);
    int slot;
    bit any;
    slot = slot_walk(current_strip, v + (sy >= 0 ? 1 : -1), m + 1);
    any = 1'b0;
    for (int lane = 0; lane < NPIPE; lane++) begin
      bit named[longint];
      bit found[longint];
      longint u;
      u = u0 + lane;
      if (!sample_counted(u, v, m)) continue;
      any = 1'b1;
      ahead_checked++;
      ahead_bricks(out_meta.ahead, lane, named);
      foreach (named[key]) needed_bricks[key] = 1'b1;
      next_layer_bricks(floor_div(u * One + shear_x(m), One), floor_div(v * One + shear_y(m), One),
                        step_floor(m), found);
      if (named.size() != 0) ahead_lanes++;
      if (named != found) begin
        $error("m %0d v %0d u %0d: next-layer bricks %p named as %p (%p)", m, v, u, found, named,
               out_meta.ahead);
        errors++;
      end

      // Count lanes that need a brick the next layer's window leaves out, which no event names
      foreach (named[key]) begin
        int bx, layer;
        bx = int'(key / (4096 * 4096));
        layer = dir_neg ? (pz + 3) / 4 - 1 - int'(out_meta.ahead.bz) : int'(out_meta.ahead.bz);
        if (bx < window_first[current_strip*4096+layer] ||
            bx > window_last[current_strip*4096+layer]) begin
          outside_window_lanes++;
          break;
        end
      end
    end
    if (!any || !out_meta.ahead.z_ahead) return;
    for (int by = out_meta.ahead.by_lo; by <= out_meta.ahead.by_hi; by++) begin
      int layer;
      longint key;
      layer = dir_neg ? (pz + 3) / 4 - 1 - int'(out_meta.ahead.bz) : int'(out_meta.ahead.bz);
      key = block_key(current_strip, layer, by);
      if (!walk_of_block.exists(key)) begin
        $error("m %0d v %0d: next-layer brick row %0d layer %0d not in the walk", m, v, by, layer);
        errors++;
      end else if (slot > walk_of_block[key] + 1) begin
        $error("m %0d v %0d: centre on a slot of walk block %0d, after the block following %0d",
               m, v, slot, walk_of_block[key]);
        errors++;
      end else if (slot == walk_of_block[key] + 1) begin
        after_event_centres++;
      end
    end
  endtask

  // Flip single bits in the gradient stores while a job runs; each word at most once
  // A stored word holds the inner lanes whole and the two edge lanes as x neighbours.
  localparam int unsigned EdgeBits = $bits(gr_neighbour_t);
  localparam int unsigned EntryBits = NPIPE * $bits(lane_sample_t) + 2 * EdgeBits;

  task automatic flip_block(int bank, int addr, int position);
    case (bank)
      0: u_gradient.g_block[0].u_bank.flip_bit(addr, position);
      1: u_gradient.g_block[1].u_bank.flip_bit(addr, position);
      2: u_gradient.g_block[2].u_bank.flip_bit(addr, position);
      3: u_gradient.g_block[3].u_bank.flip_bit(addr, position);
      4: u_gradient.g_block[4].u_bank.flip_bit(addr, position);
      5: u_gradient.g_block[5].u_bank.flip_bit(addr, position);
      6: u_gradient.g_block[6].u_bank.flip_bit(addr, position);
      7: u_gradient.g_block[7].u_bank.flip_bit(addr, position);
      8: u_gradient.g_block[8].u_bank.flip_bit(addr, position);
      9: u_gradient.g_block[9].u_bank.flip_bit(addr, position);
      10: u_gradient.g_block[10].u_bank.flip_bit(addr, position);
      11: u_gradient.g_block[11].u_bank.flip_bit(addr, position);
      12: u_gradient.g_block[12].u_bank.flip_bit(addr, position);
      13: u_gradient.g_block[13].u_bank.flip_bit(addr, position);
      14: u_gradient.g_block[14].u_bank.flip_bit(addr, position);
      15: u_gradient.g_block[15].u_bank.flip_bit(addr, position);
      default: ;
    endcase
  endtask

  task automatic flip_layer(int bank, int addr, int position);
    case (bank)
      0: u_gradient.g_layer[0].u_bank.flip_bit(addr, position);
      1: u_gradient.g_layer[1].u_bank.flip_bit(addr, position);
      2: u_gradient.g_layer[2].u_bank.flip_bit(addr, position);
      3: u_gradient.g_layer[3].u_bank.flip_bit(addr, position);
      4: u_gradient.g_layer[4].u_bank.flip_bit(addr, position);
      5: u_gradient.g_layer[5].u_bank.flip_bit(addr, position);
      6: u_gradient.g_layer[6].u_bank.flip_bit(addr, position);
      7: u_gradient.g_layer[7].u_bank.flip_bit(addr, position);
      default: ;
    endcase
  endtask

  // Each flip hits the word the gradient unit has just written, so most are read back
  task automatic flip_bits();
    bit used[string];
    forever begin
      string key;
      int layer, bank, addr;
      repeat ($urandom_range(12, 2)) @(posedge clk);
      layer = $urandom_range(2, 0) == 0;
      do @(posedge clk); while (!(u_gradient.own_real_q && (!layer || u_gradient.tail_write_q)));
      if (layer) begin
        bank = int'(u_gradient.tail_bank_q);
        addr = int'(u_gradient.tail_addr_q);
      end else begin
        bank = int'(u_gradient.write_bank_q);
        addr = int'(u_gradient.write_addr_q);
      end
      @(posedge clk);
      key = $sformatf("%0d/%0d/%0d", layer, bank, addr);
      if (!used.exists(key)) begin
        used[key] = 1'b1;
        flips++;
        if (layer) flip_layer(bank, addr, $urandom_range(EntryBits - 1, 0));
        else flip_block(bank, addr, $urandom_range(EntryBits - 1, 0));
      end
    end
  endtask

  // Flip two bits of a word just written until a read finds one
  // The abort follows such a read at the top level, so the drain and the next job see the
  // poisoned word and whatever stale words the abort leaves behind.
  localparam int unsigned CodeBits = EntryBits + secded_check_w(EntryBits);

  // Position of a lane's exists flag in a stored word, low edge lane first
  function automatic int exists_bit(int lane);
    if (lane == 0) return EdgeBits - 1;
    if (lane == LANES - 1) return EntryBits - 1;
    return EdgeBits + (lane - 1) * $bits(lane_sample_t) + $bits(lane_sample_t) - 2;
  endfunction

  task automatic flip_double();
    int seen_before;
    seen_before = uncorrected_events;
    while (uncorrected_events == seen_before) begin
      int layer, bank, addr, first, second;

      // Take the next write of a tail plane to the layer store, or a block word if none comes
      layer = 0;
      for (int wait_cycles = 0; wait_cycles < 500 && !layer; wait_cycles++) begin
        @(posedge clk);
        layer = u_gradient.tail_write_q;
      end
      while (!u_gradient.own_real_q) @(posedge clk);
      if (layer) begin
        bank = int'(u_gradient.tail_bank_q);
        addr = int'(u_gradient.tail_addr_q);
      end else begin
        bank = int'(u_gradient.write_bank_q);
        addr = int'(u_gradient.write_addr_q);
      end
      @(posedge clk);

      // Aim the second bit at a lane's exists flag half of the time
      first = $urandom_range(EntryBits - 1, 0);
      second = exists_bit(int'($urandom_range(LANES - 1, 0)));
      if ($urandom_range(1, 0) == 0 || second == first)
        second = (first + 1 + $urandom_range(CodeBits - 2, 0)) % CodeBits;
      double_flips++;
      $display("[%0t] config %0d flips bits %0d and %0d of %s bank %0d word %0d", $time, ID, first,
               second, layer ? "layer" : "block", bank, addr);
      if (layer) begin
        flip_layer(bank, addr, first);
        flip_layer(bank, addr, second);
      end else begin
        flip_block(bank, addr, first);
        flip_block(bank, addr, second);
      end

      // Give the word a few planes to be read before trying another
      for (int cycle = 0; cycle < 3000 && uncorrected_events == seen_before; cycle++) begin
        @(posedge clk);
      end
    end
  endtask

  // Run the jobs
  initial begin
    errors = 0;
    done = 1'b0;
    abort = 1'b0;
    abort_pulse = 1'b0;
    aborted = 1'b0;
    resync_base = 1'b0;
    cycle = 0;
    block_valid = 1'b0;
    plane_valid = 1'b0;
    brick_valid = 1'b0;
    scrub_extra = 1'b0;
    acc_rows_free = (ACC_ROW_W + 1)'(2 * CFG.max_dim);
    ring_base = 0;
    strip_seq_next = 0;
    flagged_lanes = 0;
    poison_ahead_lanes = 0;
    row_poisoned_lanes = 0;
    back_only_lanes = 0;
    w_only_lanes = 0;
    ahead_lanes = 0;
    ahead_checked = 0;
    poisoned_events = 0;
    after_event_centres = 0;
    outside_window_lanes = 0;
    missing_neighbours = 0;
    layer_reads = 0;
    flipping = 1'b0;
    flips = 0;
    corrected_events = 0;
    double_flipping = 1'b0;
    poison_read = 1'b0;
    double_flips = 0;
    uncorrected_events = 0;
    poisoned_lanes = 0;
    job_cfg = '0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (int job = 0; job < Jobs; job++) begin
      // Render the aborted job's geometry again with new voxels, so stale samples match its tags
      if (job == AbortJob + 1) make_volume();
      else make_job(job);
      scrub_ival = $urandom_range(1, 0) || full_rate ? 0 : $urandom_range(40, 1);
      seen.delete();
      last_pass_cycle.delete();
      last_pass_plane.delete();
      samples_seen = 0;
      issued_slots = 0;
      sample_slots = 0;
      current_strip = 0;
      job_ended = 1'b0;
      events_seen = 0;
      events_late = 0;
      events_next_layer = 0;
      events_after_layer = 0;
      empty_events_lost = 0;
      unneeded_events_lost = 0;
      make_streams();
      $display(
          "[%0t] config %0d job %0d: %0dx%0dx%0d major %0d dir_neg %0d SS %0d sx %0d sy %0d, %0d blocks",
          $time, ID, job, px, py, pz, major, dir_neg, ss, sx, sy, block_queue.size());
      if (partial_on)
        $display("[%0t] config %0d job %0d: partial strips, subvolume at %0d,%0d,%0d of size %0d,%0d,%0d",
                 $time, ID, job, sub_org[0], sub_org[1], sub_org[2], sub_size[0], sub_size[1],
                 sub_size[2]);
      if (job == 6) begin
        flipping = 1'b1;
        fork
          begin
            wait (job_ended);
          end
          flip_bits();
        join_any
        disable fork;
      end
      if (job == AbortJob) begin
        // Abort partway as the top level does: a pulse, then a hold for the slice buffer
        // The abort follows an uncorrectable read of the gradient stores.
        int abort_after;
        int abort_delay;
        abort_after = samples_expected * $urandom_range(60, 10) / 100;
        double_flipping = 1'b1;
        fork
          begin
            wait (job_ended);
          end
          begin
            wait (samples_seen >= abort_after);
            flip_double();
            $display("[%0t] config %0d uncorrectable read after %0d of %0d gradients", $time, ID,
                     samples_seen, samples_expected);
            // Leave time, at times, for gradients that use the poisoned word to come out
            // Cut the wait short near the job's end, so the abort still meets the job
            if ($urandom_range(1, 0) != 0) abort_delay = $urandom_range(8, 1);
            else abort_delay = $urandom_range(400, 100);
            for (int cycle = 0; cycle < abort_delay; cycle++) begin
              if (samples_seen + 16 * NPIPE >= samples_expected) break;
              @(posedge clk);
            end
            // Raise the pulse mid-cycle while a gradient leaves, so that an output which
            // follows it through logic changes within the cycle
            @(negedge clk);
            for (int cycle = 0; cycle < 16 && !out_valid; cycle++) @(negedge clk);
            abort_pulse = 1'b1;
            @(posedge clk);
            abort_pulse <= 1'b0;
            aborted     <= 1'b1;
            abort       <= 1'b1;
            repeat ($urandom_range(12, 4)) @(posedge clk);
            abort <= 1'b0;
            @(posedge clk);
          end
        join_any
        disable fork;
        if (!aborted) begin
          $error("job %0d ended before its abort", job);
          errors++;
        end
        wait (!abort);
        $display("[%0t] config %0d job %0d aborted after %0d of %0d gradients", $time, ID, job,
                 samples_seen, samples_expected);

        // Start the next job at once, and expect nothing out until the interpolator is empty
        resync_base   = 1'b1;
        current_strip = 0;
        fork
          begin
            repeat (ip_latency() + 2) @(posedge clk);
            aborted         <= 1'b0;
            double_flipping <= 1'b0;
            poison_read     <= 1'b0;
          end
        join_none
        continue;
      end
      wait (job_ended);
      @(posedge clk);
      if (samples_seen != samples_expected) begin
        $error("job %0d: %0d gradients, expected %0d", job, samples_seen, samples_expected);
        errors++;
      end
      if (block_queue.size() != 0 || plane_queue.size() != 0 || brick_queue.size() != 0) begin
        $error("job %0d ended with input left", job);
        errors++;
      end
      $display("[%0t] config %0d job %0d done: %0d gradients, %0d groups, %0d lanes checked",
               $time, ID, job, samples_seen, checked_groups, checked_lanes);
      $display("[%0t] config %0d job %0d: %0d slots issued, %0d of them with samples", $time, ID,
               job, issued_slots, sample_slots);
      $display(
          "[%0t] config %0d job %0d: %0d block events, %0d on a later block's slot, %0d on the first slot of a later layer, %0d after such a slot, %0d without a poisoned brick and %0d that no centre needs left out",
          $time, ID, job, events_seen, events_late, events_next_layer, events_after_layer,
          empty_events_lost, unneeded_events_lost);
    end
    $display("[%0t] config %0d: %0d flagged lanes, %0d missing neighbours", $time, ID,
             flagged_lanes, missing_neighbours);
    $display("[%0t] config %0d: %0d lanes with a poisoned brick ahead of their cell", $time, ID,
             poison_ahead_lanes);
    $display(
        "[%0t] config %0d: %0d centres poisoned from the next brick row alone, %0d clear beside a poisoned back neighbour, %0d beside a poisoned w neighbour",
        $time, ID, row_poisoned_lanes, back_only_lanes, w_only_lanes);
    $display(
        "[%0t] config %0d: %0d centre lanes checked for their next-layer bricks, %0d naming some, %0d of them outside that layer's window, %0d centres in the block after, %0d events with a poisoned brick",
        $time, ID, ahead_checked, ahead_lanes, outside_window_lanes, after_event_centres,
        poisoned_events);
    if (row_poisoned_lanes == 0 || back_only_lanes == 0 || w_only_lanes == 0 ||
        ahead_lanes == 0 || poisoned_events == 0) begin
      $error("next-row poison, a clear centre beside a poisoned neighbour, next-layer bricks or block events not exercised");
      errors++;
    end
    $display("[%0t] config %0d: %0d bits flipped, %0d corrected reads", $time, ID, flips,
             corrected_events);
    $display(
        "[%0t] config %0d: %0d double-bit flips, %0d uncorrectable reads, %0d gradients poisoned by them",
        $time, ID, double_flips, uncorrected_events, poisoned_lanes);
    if (uncorrected_events == 0) begin
      $error("no double-bit flip was read back before the abort");
      errors++;
    end
    if (corrected_events == 0) begin
      $error("no flipped bit was read back");
      errors++;
    end
    $display("[%0t] config %0d: %0d reads of the previous layer's last planes", $time, ID,
             layer_reads);
    if (flagged_lanes == 0 || missing_neighbours == 0 || layer_reads == 0) begin
      $error("skip, poison, missing-neighbour or layer-boundary cases not exercised");
      errors++;
    end
    $display("[%0t] configuration %0d (NPIPE %0d, W %0d) finished with %0d errors", $time, ID,
             NPIPE, W, errors);
    done = 1'b1;
  end

endmodule
