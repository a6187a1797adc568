// Traversal unit testbench

module tb_traverse
  import mvr_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned RING_ROWS = 2 * CFG.max_dim
);

  localparam int W = CFG.strip_w;
  localparam longint ONE28 = 64'sd1 <<< 28;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;

  typedef logic signed [191:0] big_t;

  logic clk;
  logic rst_n;

  logic setup_valid;
  logic setup_ready;
  job_desc_t setup_desc;
  view_matrix_t setup_matrix;
  logic [31:0] bp_w_max;
  logic [31:0] bp_h_max;
  logic setup_done;
  job_setup_t setup_result;
  status_e setup_status;

  job_cfg_t job_cfg;
  logic render_start;
  logic abort;
  logic abort_done;
  logic busy;

  logic vf_valid;
  logic vf_ready;
  block_cmd_t vf_blk;
  logic sb_valid;
  logic sb_ready;
  block_cmd_t sb_blk;
  logic pc_valid;
  logic pc_ready;
  plane_const_t pc;

  int errors = 0;
  int vf_ready_pct = 70;
  int sb_ready_pct = 70;
  int pc_ready_pct = 70;

  mvr_traverse #(
      .CFG      (CFG),
      .RING_ROWS(RING_ROWS)
  ) dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .setup_valid_i   (setup_valid),
      .setup_ready_o   (setup_ready),
      .setup_desc_i    (setup_desc),
      .setup_matrix_i  (setup_matrix),
      .setup_bp_w_max_i(bp_w_max),
      .setup_bp_h_max_i(bp_h_max),
      .setup_done_o    (setup_done),
      .setup_o         (setup_result),
      .setup_status_o  (setup_status),
      .job_cfg_i       (job_cfg),
      .render_start_i  (render_start),
      .abort_i         (abort),
      .abort_done_o    (abort_done),
      .busy_o          (busy),
      .vf_blk_valid_o  (vf_valid),
      .vf_blk_ready_i  (vf_ready),
      .vf_blk_o        (vf_blk),
      .sb_blk_valid_o  (sb_valid),
      .sb_blk_ready_i  (sb_ready),
      .sb_blk_o        (sb_blk),
      .pc_valid_o      (pc_valid),
      .pc_ready_i      (pc_ready),
      .pc_o            (pc)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Fail a hung test
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WATCHDOG_CYCLES);
  end

  // Drive random ready on the three outputs
  always @(posedge clk) begin
    vf_ready <= ($urandom_range(99) < vf_ready_pct);
    sb_ready <= ($urandom_range(99) < sb_ready_pct);
    pc_ready <= ($urandom_range(99) < pc_ready_pct);
  end

  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // ---------------------------------------------------------------------
  // Reference rules
  // ---------------------------------------------------------------------

  function automatic longint floor_div(longint a, longint b);
    if (a >= 0) return a / b;
    return -((-a + b - 1) / b);
  endfunction

  // Shear offset Ax(m) in Q.28 for a Q1.24 shear
  function automatic longint shear_offset(longint s, longint m, int ss_log2);
    int ss = 1 << ss_log2;
    return s * (8 / ss) * (2 * m + 1 - ss);
  endfunction

  // Step position w_m in Q.28
  function automatic longint step_pos(longint m, int ss_log2);
    int ss = 1 << ss_log2;
    return ((2 * m + 1 - ss) * ONE28) / (2 * ss);
  endfunction

  function automatic longint max64(longint a, longint b);
    return a > b ? a : b;
  endfunction

  function automatic longint min64(longint a, longint b);
    return a < b ? a : b;
  endfunction

  function automatic longint abs64(longint a);
    return a < 0 ? -a : a;
  endfunction

  // Base-plane geometry from the shears
  function automatic void plane_geometry(input longint sx, input longint sy, input int px,
                                         input int py, input int pz, input int ss_log2,
                                         inout job_setup_t s);
    longint last;
    longint ax0, axl, ay0, ayl;
    last = (longint'(pz) << ss_log2) - 1;
    ax0 = shear_offset(sx, 0, ss_log2);
    axl = shear_offset(sx, last, ss_log2);
    ay0 = shear_offset(sy, 0, ss_log2);
    ayl = shear_offset(sy, last, ss_log2);
    s.sx = SHEAR_W'(sx);
    s.sy = SHEAR_W'(sy);
    s.px = DIM_W'(px);
    s.py = DIM_W'(py);
    s.pz = DIM_W'(pz);
    s.ax0 = POS_W'(ax0);
    s.ay0 = POS_W'(ay0);
    s.dax = POS_W'((sx * 16) / (1 << ss_log2));
    s.day = POS_W'((sy * 16) / (1 << ss_log2));
    s.x0 = POS_W'(-(ONE28 / 2) - max64(ax0, axl));
    s.y0 = POS_W'(-(ONE28 / 2) - max64(ay0, ayl));
    s.bp_width = BP_COORD_W'(px + (abs64(axl - ax0) + ONE28 - 1) / ONE28);
    s.bp_height = BP_COORD_W'(py + (abs64(ayl - ay0) + ONE28 - 1) / ONE28);
  endfunction

  function automatic big_t entry(view_matrix_t m, int r, int c);
    return big_t'($signed(m[r][c]));
  endfunction

  function automatic big_t big_abs(big_t v);
    return v < 0 ? -v : v;
  endfunction

  // Tiles fit when no subvolume strip has more rows than the ring
  function automatic bit tiles_fit(job_setup_t s, int ss_log2, bit short_tiles);
    int ny = s.py;
    int nz = s.pz;
    s.tile_short = short_tiles;
    for (int zi = 0; zi < tile_count(nz, z_front_end(s)); zi++) begin
      int tw0, tw1;
      tile_at(nz, z_front_end(s), zi, tw0, tw1);
      for (int ty = 0; ty < tile_count(ny, y_first_end(s)); ty++) begin
        int ty0, ty1, v_first, v_last;
        tile_at(ny, y_first_end(s), ty, ty0, ty1);
        rows_of(s, ss_log2, ty0, ty1, tw0, tw1, v_first, v_last);
        if (v_last - v_first + 1 > int'(RING_ROWS)) return 0;
      end
    end
    return 1;
  endfunction

  function automatic bit full_tiles_fit(job_setup_t s, int ss_log2);
    return tiles_fit(s, ss_log2, 1'b0);
  endfunction

  // Owned planes of a z tile
  function automatic void planes_of(int nz, int ss_log2, int tw0, int tw1, output int m_lo,
                                    output int m_hi);
    int ss = 1 << ss_log2;
    m_lo = (tw0 == 0) ? 0 : ss * tw0 + ss / 2;
    m_hi = (tw1 == nz) ? nz * ss - 1 : ss * tw1 + ss / 2 - 1;
  endfunction

  // Rows that can hold samples of a y tile and a z tile
  function automatic void rows_of(job_setup_t s, int ss_log2, int ty0, int ty1, int tw0, int tw1,
                                  output int v_first, output int v_last);
    int m_lo, m_hi;
    longint fy_min, fy_max, y_lo, y_hi;
    planes_of(s.pz, ss_log2, tw0, tw1, m_lo, m_hi);
    fy_min = min64(fy_at(s, m_lo, ss_log2), fy_at(s, m_hi, ss_log2));
    fy_max = max64(fy_at(s, m_lo, ss_log2), fy_at(s, m_hi, ss_log2));
    y_lo = (ty0 == 0) ? -(ONE28 / 2) : longint'(ty0) * ONE28;
    y_hi = (ty1 == s.py) ? longint'(s.py) * ONE28 - ONE28 / 2 : longint'(ty1) * ONE28;
    v_first = int'(-floor_div(fy_max - y_lo, ONE28));
    v_last = int'(-floor_div(fy_min - y_hi, ONE28) - 1);
  endfunction

  // Full view setup, straight from the rules
  function automatic void model_setup(input view_matrix_t mat, input int nx, input int ny,
                                      input int nz, input int ss_log2, input longint w_max,
                                      input longint h_max, input bit tiled, output job_setup_t s,
                                      output status_e status);
    big_t d[3];
    big_t dot;
    big_t ad[3];
    big_t a00, a01, a10, a11, mz0, mz1, t0, t1, det, c0, c1, q;
    big_t x0, y0;
    big_t warp[4];
    big_t tx, ty;
    int perm[3];
    int dims[3];
    int k;
    longint sx, sy;
    int z_front;
    s = '0;
    status = ST_OK;
    dims = '{nx, ny, nz};
    for (int r = 0; r < 3; r++) begin
      for (int c = 0; c < 3; c++) begin
        if (entry(
                mat, r, c
            ) >= big_t'(128 * 65536) || entry(
                mat, r, c
            ) < -big_t'(128 * 65536)) begin
          status = ST_REJ_VIEW;
        end
      end
    end
    if (status != ST_OK) return;
    d[0] = entry(mat, 0, 1) * entry(mat, 1, 2) - entry(mat, 0, 2) * entry(mat, 1, 1);
    d[1] = entry(mat, 0, 2) * entry(mat, 1, 0) - entry(mat, 0, 0) * entry(mat, 1, 2);
    d[2] = entry(mat, 0, 0) * entry(mat, 1, 1) - entry(mat, 0, 1) * entry(mat, 1, 0);
    if (d[0] == 0 && d[1] == 0 && d[2] == 0) begin
      status = ST_REJ_VIEW;
      return;
    end
    dot = d[0] * entry(mat, 2, 0) + d[1] * entry(mat, 2, 1) + d[2] * entry(mat, 2, 2);
    if (dot < 0) begin
      for (int i = 0; i < 3; i++) d[i] = -d[i];
    end
    for (int i = 0; i < 3; i++) ad[i] = big_abs(d[i]);
    if (ad[2] >= ad[0] && ad[2] >= ad[1]) k = 2;
    else if (ad[1] >= ad[0]) k = 1;
    else k = 0;
    case (k)
      2: perm = '{0, 1, 2};
      0: perm = '{1, 2, 0};
      default: perm = '{2, 0, 1};
    endcase
    s.major = axis_e'(k);
    s.dir_neg = d[perm[2]] < 0;
    sx = longint'((d[perm[0]] * (big_t'(1) <<< 24)) / ad[perm[2]]);
    sy = longint'((d[perm[1]] * (big_t'(1) <<< 24)) / ad[perm[2]]);
    plane_geometry(sx, sy, dims[perm[0]], dims[perm[1]], dims[perm[2]], ss_log2, s);
    a00 = entry(mat, 0, perm[0]);
    a01 = entry(mat, 0, perm[1]);
    a10 = entry(mat, 1, perm[0]);
    a11 = entry(mat, 1, perm[1]);
    mz0 = entry(mat, 0, perm[2]);
    mz1 = entry(mat, 1, perm[2]);
    t0 = entry(mat, 0, 3);
    t1 = entry(mat, 1, 3);
    det = a00 * a11 - a01 * a10;
    z_front = s.dir_neg ? dims[perm[2]] - 1 : 0;
    x0 = big_t'($signed(s.x0));
    y0 = big_t'($signed(s.y0));
    // c = A (X0, Y0) + m_z z_front + t in units of 2^-44
    c0 = a00 * x0 + a01 * y0 + (mz0 * z_front + t0) * (big_t'(1) <<< 28);
    c1 = a10 * x0 + a11 * y0 + (mz1 * z_front + t1) * (big_t'(1) <<< 28);
    warp[0] = (a11 * (big_t'(1) <<< 32)) / det;
    warp[1] = (-a01 * (big_t'(1) <<< 32)) / det;
    warp[2] = (-a10 * (big_t'(1) <<< 32)) / det;
    warp[3] = (a00 * (big_t'(1) <<< 32)) / det;
    tx = -(a11 * c0 - a01 * c1) / (det * 4096);
    ty = -(a00 * c1 - a10 * c0) / (det * 4096);
    for (int i = 0; i < 4; i++) begin
      if (big_abs(warp[i]) >= (big_t'(1) <<< 31)) status = ST_REJ_VIEW;
    end
    if (big_abs(tx) >= (big_t'(1) <<< 47) || big_abs(ty) >= (big_t'(1) <<< 47)) begin
      status = ST_REJ_VIEW;
    end
    if (status != ST_OK) return;

    // Base-plane and tile fit
    if (longint'(s.bp_width) > w_max || longint'(s.bp_height) > h_max) begin
      status = ST_REJ_FIT;
      return;
    end
    s.tile_short = tiled && !full_tiles_fit(s, ss_log2);
    if (s.tile_short && !tiles_fit(s, ss_log2, 1'b1)) begin
      status = ST_REJ_FIT;
      return;
    end
    s.warp_a00 = 32'(warp[0]);
    s.warp_a01 = 32'(warp[1]);
    s.warp_a10 = 32'(warp[2]);
    s.warp_a11 = 32'(warp[3]);
    s.warp_tx  = 48'(tx);
    s.warp_ty  = 48'(ty);
  endfunction

  // ---------------------------------------------------------------------
  // Setup tests
  // ---------------------------------------------------------------------

  function automatic logic [31:0] q16(real v);
    return 32'($rtoi(v * 65536.0));
  endfunction

  function automatic view_matrix_t rotation(real yaw, real pitch, real roll, real scale);
    int shift_x;
    int shift_y;
    real r[3][3];
    real cy, sy_, cp, sp, cr, sr;
    view_matrix_t m;
    cy = $cos(yaw);
    sy_ = $sin(yaw);
    cp = $cos(pitch);
    sp = $sin(pitch);
    cr = $cos(roll);
    sr = $sin(roll);
    r[0][0] = cy * cr + sy_ * sp * sr;
    r[0][1] = cp * sr;
    r[0][2] = -sy_ * cr + cy * sp * sr;
    r[1][0] = -cy * sr + sy_ * sp * cr;
    r[1][1] = cp * cr;
    r[1][2] = sr * sy_ + cy * sp * cr;
    r[2][0] = sy_ * cp;
    r[2][1] = -sp;
    r[2][2] = cy * cp;
    m = '0;
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) m[i][j] = q16(r[i][j] * scale);
    end
    shift_x = $urandom_range(2000);
    shift_y = $urandom_range(2000);
    m[0][3] = q16((shift_x - 1000) / 7.0);
    m[1][3] = q16((shift_y - 1000) / 7.0);
    m[2][3] = q16(0.0);
    return m;
  endfunction

  function automatic view_matrix_t rows(real r00, real r01, real r02, real r10, real r11, real r12,
                                        real r20, real r21, real r22);
    view_matrix_t m;
    m = '0;
    m[0][0] = q16(r00);
    m[0][1] = q16(r01);
    m[0][2] = q16(r02);
    m[1][0] = q16(r10);
    m[1][1] = q16(r11);
    m[1][2] = q16(r12);
    m[2][0] = q16(r20);
    m[2][1] = q16(r21);
    m[2][2] = q16(r22);
    m[0][3] = q16(100.5);
    m[1][3] = q16(-20.25);
    return m;
  endfunction

  int setup_count = 0;
  int view_over_tiling = 0;
  int setup_reject_count = 0;
  int tiling_reject_count = 0;

  // Run one setup and compare it with the model
  task automatic run_setup(string name, view_matrix_t mat, int nx, int ny, int nz, int ss_log2,
                           longint w_max, longint h_max, output job_setup_t result,
                           output status_e status, input bit tiled = 0);
    job_setup_t expected;
    status_e expected_status;
    int cycles;
    model_setup(mat, nx, ny, nz, ss_log2, w_max, h_max, tiled, expected, expected_status);
    setup_desc = '0;
    setup_desc.supervolume = tiled;
    setup_desc.nx = DIM_W'(nx);
    setup_desc.ny = DIM_W'(ny);
    setup_desc.nz = DIM_W'(nz);
    setup_desc.ss_log2 = 2'(ss_log2);
    setup_matrix = mat;
    bp_w_max = 32'(w_max);
    bp_h_max = 32'(h_max);
    @(negedge clk);
    setup_valid = 1'b1;
    while (!setup_ready) @(negedge clk);
    @(negedge clk);
    setup_valid = 1'b0;
    cycles = 1;
    while (!setup_done) begin
      @(negedge clk);
      cycles++;
    end
    result = setup_result;
    status = setup_status;
    setup_count++;
    if (status != ST_OK) setup_reject_count++;
    if (status == ST_REJ_FIT && w_max >= 100000) tiling_reject_count++;
    if (status != expected_status) begin
      fail($sformatf("setup %s: status %s, expected %s", name, status.name(), expected_status.name()
           ));
    end else if (status == ST_OK && result != expected) begin
      fail($sformatf(
           "setup %s: result differs\n  got      %p\n  expected %p", name, result, expected));
    end
    if (setup_count % 50 == 1 || name != "random") begin
      $display("[%0t] setup %s: %s in %0d cycles, major %s%s, sx %0d, sy %0d, BW %0d, BH %0d",
               $time, name, status.name(), cycles, result.major.name(),
               result.dir_neg ? " reversed" : "", $signed(result.sx), $signed(result.sy),
               result.bp_width, result.bp_height);
    end
  endtask

  function automatic real pos_real(pos_t value);
    longint wide;
    wide = longint'(value);
    return $itor(wide) / $itor(ONE28);
  endfunction

  function automatic real wide_real(logic signed [47:0] value);
    longint wide;
    wide = longint'(value);
    return $itor(wide);
  endfunction

  // Map base-plane pixels forward with the matrix and back with the inverse warp
  task automatic check_warp(string name, view_matrix_t mat, job_setup_t s);
    int perm[3];
    real a00, a01, a10, a11, mz0, mz1, t0, t1, x0, y0, zf, px_img, py_img, u2, v2;
    int u, v;
    case (s.major)
      AXIS_Z:  perm = '{0, 1, 2};
      AXIS_X:  perm = '{1, 2, 0};
      default: perm = '{2, 0, 1};
    endcase
    a00 = $itor($signed(mat[0][perm[0]])) / 65536.0;
    a01 = $itor($signed(mat[0][perm[1]])) / 65536.0;
    a10 = $itor($signed(mat[1][perm[0]])) / 65536.0;
    a11 = $itor($signed(mat[1][perm[1]])) / 65536.0;
    mz0 = $itor($signed(mat[0][perm[2]])) / 65536.0;
    mz1 = $itor($signed(mat[1][perm[2]])) / 65536.0;
    t0  = $itor($signed(mat[0][3])) / 65536.0;
    t1  = $itor($signed(mat[1][3])) / 65536.0;
    x0  = pos_real(s.x0);
    y0  = pos_real(s.y0);
    zf  = s.dir_neg ? $itor(s.pz) - 1.0 : 0.0;
    for (int i = 0; i < 4; i++) begin
      u = (i & 1) ? int'(s.bp_width) - 1 : 0;
      v = (i & 2) ? int'(s.bp_height) - 1 : 0;
      px_img = a00 * (u + x0) + a01 * (v + y0) + mz0 * zf + t0;
      py_img = a10 * (u + x0) + a11 * (v + y0) + mz1 * zf + t1;
      u2 = ($itor($signed(s.warp_a00)) * px_img + $itor($signed(s.warp_a01)) * py_img +
            wide_real(s.warp_tx)) / 65536.0;
      v2 = ($itor($signed(s.warp_a10)) * px_img + $itor($signed(s.warp_a11)) * py_img +
            wide_real(s.warp_ty)) / 65536.0;
      if (u2 - u > 0.05 || u - u2 > 0.05 || v2 - v > 0.05 || v - v2 > 0.05) begin
        fail($sformatf("warp %s: pixel (%0d, %0d) maps back to (%f, %f)", name, u, v, u2, v2));
      end
    end
  endtask

  task automatic setup_tests(int random_count);
    int raw;
    job_setup_t s;
    status_e st;
    real c45;
    real x0;
    view_matrix_t m;
    // Axis views, both directions
    run_setup("axis z", rows(1, 0, 0, 0, 1, 0, 0, 0, 1), 40, 24, 17, 0, 1000, 1000, s, st);
    run_setup("axis z reversed", rows(-1, 0, 0, 0, 1, 0, 0, 0, -1), 40, 24, 17, 1, 1000, 1000, s,
              st);
    if (st == ST_OK && !s.dir_neg) fail("axis z reversed: dir_neg not set");
    run_setup("axis x", rows(0, 1, 0, 0, 0, 1, 1, 0, 0), 40, 24, 17, 0, 1000, 1000, s, st);
    if (s.major != AXIS_X) fail("axis x: wrong major axis");
    run_setup("axis x reversed", rows(0, 1, 0, 0, 0, 1, -1, 0, 0), 40, 24, 17, 2, 1000, 1000, s,
              st);
    run_setup("axis y", rows(0, 0, 1, 1, 0, 0, 0, 1, 0), 40, 24, 17, 0, 1000, 1000, s, st);
    if (s.major != AXIS_Y) fail("axis y: wrong major axis");
    run_setup("axis y reversed", rows(0, 0, 1, 1, 0, 0, 0, -1, 0), 40, 24, 17, 1, 1000, 1000, s,
              st);
    // Ties go to Z, then Y
    c45 = $sqrt(0.5);
    run_setup("45 deg x-z tie", rows(c45, 0, c45, 0, 1, 0, -c45, 0, c45), 33, 20, 9, 0, 1000, 1000,
              s, st);
    if (s.major != AXIS_Z) fail("45 deg x-z tie: not Z");
    if ($signed(s.sx) != -(1 << 24) && $signed(s.sx) != (1 << 24)) begin
      fail($sformatf("45 deg: sx %0d is not one", $signed(s.sx)));
    end
    check_warp("45 deg", rows(c45, 0, c45, 0, 1, 0, -c45, 0, c45), s);
    run_setup("45 deg x-y tie", rows(0, 0, 1, c45, -c45, 0, c45, c45, 0), 12, 30, 7, 2, 1000, 1000,
              s, st);
    if (s.major != AXIS_Y) fail("45 deg x-y tie: not Y");
    m = rows(1, 1, 0, 0, 1, 1, 1, -1, 1);
    run_setup("three-way tie", m, 12, 30, 7, 1, 1000, 1000, s, st);
    if (s.major != AXIS_Z) fail("three-way tie: not Z");
    // Rejections
    run_setup("zero cross product", rows(1, 2, 3, 2, 4, 6, 0, 0, 1), 16, 16, 16, 0, 1000, 1000, s,
              st);
    m = rows(1, 0, 0, 0, 1, 0, 0, 0, 1);
    m[1][1] = 32'h0080_0000;
    run_setup("entry out of range", m, 16, 16, 16, 0, 1000, 1000, s, st);
    run_setup("base plane too wide", rows(1, 0, -1, 0, 1, 0, 1, 0, 1), 40, 24, 17, 0, 55, 1000, s,
              st);
    run_setup("base plane just fits", rows(1, 0, -1, 0, 1, 0, 1, 0, 1), 40, 24, 17, 0, 56, 24, s,
              st);
    m = '0;
    m[0][0] = 32'd1;
    m[1][1] = 32'd1;
    m[2][2] = 32'h0001_0000;
    run_setup("inverse out of range", m, 16, 16, 16, 0, 1000, 1000, s, st);
    // Raw identity, whose inverse warp fails together with the base-plane fit
    m[2][2] = 32'd1;
    run_setup("inverse out of range, no rows", m, 16, 16, 16, 0, 1000, 0, s, st);
    if (st != ST_REJ_VIEW) fail("inverse out of range, no rows: not rejected by the view");
    run_setup("inverse out of range, too wide", m, 16, 16, 16, 0, 15, 1000, s, st);
    if (st != ST_REJ_VIEW) fail("inverse out of range, too wide: not rejected by the view");
    // Base-plane origin with the front-face term
    m = rows(1, 0, -0.6, 0, 1, 0, 0.6, 0, 1);
    run_setup("origin 40x24x17 sx 0.6", m, 40, 24, 17, 1, 1000, 1000, s, st);
    x0 = pos_real(s.x0);
    if (x0 > -10.249 || x0 < -10.251) fail($sformatf("origin: X0 %f, expected -10.25", x0));
    check_warp("origin", m, s);
    m = rows(-1, 0, 0.6, 0, 1, 0, -0.6, 0, -1);
    run_setup("origin back view", m, 40, 24, 17, 1, 1000, 1000, s, st);
    check_warp("origin back view", m, s);
    // Random views
    for (int i = 0; i < random_count; i++) begin
      int  ss_log2;
      real scale;
      ss_log2 = $urandom_range(2);
      scale = (i % 4 == 0) ? 0.25 + $urandom_range(400) / 100.0 : 1.0;
      m = rotation(
          $urandom_range(
              62831
          ) / 10000.0,
          $urandom_range(
              62831
          ) / 10000.0,
          $urandom_range(
              62831
          ) / 10000.0,
          scale
      );
      if (i % 5 == 1) begin
        for (int r = 0; r < 3; r++) begin
          for (int c = 0; c < 3; c++) begin
            raw = $urandom_range(32'hff_fffe);
            m[r][c] = 32'(raw - 32'h7f_ffff);
          end
        end
      end
      run_setup("random", m, 1 + $urandom_range(511), 1 + $urandom_range(511), 1 + $urandom_range(
                511), ss_log2, 2000, 2000, s, st);
      if (st == ST_OK && i % 5 != 1) check_warp("random", m, s);
    end
  endtask

  // ---------------------------------------------------------------------
  // Sequencer model
  // ---------------------------------------------------------------------

  typedef struct {
    int tx0, tx1, ty0, ty1, tw0, tw1;
    int u_lo, u_hi, v_first, v_last;
    int strip_first, strip_last;
  } subvol_rec_t;

  block_cmd_t expected_blocks[$];
  subvol_rec_t visited[$];
  int window_lo[int];  // voxel column window per walked strip and layer, key ordinal * 4096 + layer
  int window_hi[int];
  int coverage_errors = 0;

  function automatic longint fx_at(job_setup_t s, longint m, int ss_log2);
    return longint'($signed(s.x0)) + shear_offset(longint'($signed(s.sx)), m, ss_log2);
  endfunction

  function automatic longint fy_at(job_setup_t s, longint m, int ss_log2);
    return longint'($signed(s.y0)) + shear_offset(longint'($signed(s.sy)), m, ss_log2);
  endfunction

  function automatic longint iz_at(longint m, int ss_log2);
    int ss = 1 << ss_log2;
    return floor_div(2 * m + 1 - ss, 2 * ss);
  endfunction

  function automatic int min32(int a, int b);
    return a < b ? a : b;
  endfunction

  function automatic int max32(int a, int b);
    return a > b ? a : b;
  endfunction

  // Tile of a cell index, with -1 in the first tile
  function automatic int tile_of(longint index);
    return index < 0 ? 0 : int'(index / CFG.max_dim);
  endfunction

  function automatic void coverage_fail(string msg);
    coverage_errors++;
    if (coverage_errors <= 5) begin
      errors++;
      $error("%s", msg);
    end
  endfunction

  // End of the first y tile, a brick early with short tiles
  function automatic int y_first_end(job_setup_t s);
    return (s.tile_short && s.py > CFG.max_dim) ? CFG.max_dim - 4 : CFG.max_dim;
  endfunction

  // End of the front z tile in steps, a layer early with short tiles when it would be full
  function automatic int z_front_end(job_setup_t s);
    int md = CFG.max_dim;
    int front = s.dir_neg ? (int'(s.pz) - 1) % md + 1 : min32(md, s.pz);
    return (s.tile_short && s.pz > md && front == md) ? md - 4 : front;
  endfunction

  // Tile t of an axis of n cells or steps whose first tile ends at first
  function automatic void tile_at(int n, int first, int t, output int lo, output int hi);
    lo = (t == 0) ? 0 : first + (t - 1) * CFG.max_dim;
    hi = min32(first + t * CFG.max_dim, n);
  endfunction

  function automatic int tile_count(int n, int first);
    return (n <= first) ? 1 : 1 + (n - first + CFG.max_dim - 1) / CFG.max_dim;
  endfunction

  // Origin of the y tile that holds a cell row, with -1 in the first tile
  function automatic int y_origin(job_setup_t s, longint row);
    int first = y_first_end(s);
    if (row < first) return 0;
    return first + int'((row - first) / CFG.max_dim) * CFG.max_dim;
  endfunction

  // Build the expected block list of a job, straight from the tiling rules
  function automatic void model_blocks(job_setup_t s, int ss_log2, int seq_first, bit tiled,
                                       string name);
    int md = CFG.max_dim;
    int nx = s.px;
    int ny = s.py;
    int nz = s.pz;
    int bw = s.bp_width;
    int bh = s.bp_height;
    int strips = (bw + W - 1) / W;
    int ss = 1 << ss_log2;
    int planes = nz * ss;
    int nby = (ny + 3) / 4;
    int nbz = (nz + 3) / 4;
    int ntx = (nx + md - 1) / md;
    int nty = tile_count(ny, y_first_end(s));
    int ntz = tile_count(nz, z_front_end(s));
    int pad = s.dir_neg ? 3 - ((nz - 1) & 3) : 0;
    bit rows_up = s.sy[SHEAR_W-1];
    bit cols_left = s.sx[SHEAR_W-1];
    int ordinal = 0;
    block_cmd_t b;
    expected_blocks.delete();
    visited.delete();
    window_lo.delete();
    window_hi.delete();
    coverage_errors = 0;
    for (int zi = 0; zi < ntz; zi++) begin
      for (int yi = 0; yi < nty; yi++) begin
        for (int xi = 0; xi < ntx; xi++) begin
          subvol_rec_t r;
          int tx = cols_left ? ntx - 1 - xi : xi;
          int ty = rows_up ? nty - 1 - yi : yi;
          int m_lo, m_hi, walk_w0, w_end, row_first, row_last;
          longint fx_min, fx_max, x_lo, x_hi;
          tile_at(nz, z_front_end(s), zi, r.tw0, r.tw1);
          r.tx0 = tx * md;
          r.tx1 = min32(r.tx0 + md, nx);
          tile_at(ny, y_first_end(s), ty, r.ty0, r.ty1);
          // Rays and rows that can hold the subvolume's samples
          planes_of(nz, ss_log2, r.tw0, r.tw1, m_lo, m_hi);
          fx_min = min64(fx_at(s, m_lo, ss_log2), fx_at(s, m_hi, ss_log2));
          fx_max = max64(fx_at(s, m_lo, ss_log2), fx_at(s, m_hi, ss_log2));
          x_lo   = (r.tx0 == 0) ? -(ONE28 / 2) : longint'(r.tx0) * ONE28;
          x_hi   = (r.tx1 == nx) ? longint'(nx) * ONE28 - ONE28 / 2 : longint'(r.tx1) * ONE28;
          if (tiled) begin
            r.u_lo = int'(-floor_div(fx_max - x_lo, ONE28));
            r.u_hi = int'(-floor_div(fx_min - x_hi, ONE28) - 1);
            rows_of(s, ss_log2, r.ty0, r.ty1, r.tw0, r.tw1, r.v_first, r.v_last);
            if (r.u_lo > r.u_hi || r.v_first > r.v_last) continue;
            if (r.v_last - r.v_first + 1 > 2 * md) begin
              coverage_fail($sformatf(
                            "%s: subvolume rows %0d..%0d exceed the ring", name, r.v_first, r.v_last
                            ));
            end
          end else begin
            r.u_lo = 0;
            r.u_hi = bw - 1;
            r.v_first = 0;
            r.v_last = bh - 1;
          end
          r.strip_first = r.u_lo / W;
          r.strip_last  = r.u_hi / W;
          visited.push_back(r);
          walk_w0 = (r.tw0 >= 4) ? r.tw0 - 4 : 0;
          w_end = min32(nz - 1, r.tw1 + 3);
          row_first = (r.ty0 == 0) ? 0 : r.ty0 / 4 - 1;
          row_last = min32(nby - 1, (r.ty1 + 1) / 4);
          for (int strip = r.strip_first; strip <= r.strip_last; strip++) begin
            int uf = strip * W;
            int ul = min32(uf + W - 1, bw - 1);
            int wlo = walk_w0;
            b = '0;
            b.strip = STRIP_IDX_W'(strip);
            b.strip_seq = STRIP_SEQ_W'(seq_first + ordinal);
            b.u_first = BP_COORD_W'(uf);
            b.u_last = BP_COORD_W'(ul);
            b.subvol.org_x = DIM_W'(r.tx0);
            b.subvol.org_y = DIM_W'(r.ty0);
            b.subvol.org_z = DIM_W'(r.tw0);
            b.subvol.size_x = DIM_W'(r.tx1 - r.tx0);
            b.subvol.size_y = DIM_W'(r.ty1 - r.ty0);
            b.subvol.size_z = DIM_W'(r.tw1 - r.tw0);
            b.v_first = BP_COORD_W'(r.v_first);
            b.v_last = BP_COORD_W'(r.v_last);
            b.partial = tiled;
            b.first_of_subvol = (strip == r.strip_first);
            while (1) begin
              int layer = (wlo + pad) / 4;
              int whi = min32(nz - 1, 4 * layer + 3 - pad);
              int bz = s.dir_neg ? nbz - 1 - layer : layer;
              bit first = (wlo == walk_w0);
              bit last = (whi == w_end);
              int pm_first = -1;
              int pm_last = -1;
              longint lo = 1 << 30;
              longint hi = -(1 << 30);
              longint c_lo, c_hi;
              // Stream: planes whose cell meets a slice of the layer, cut at the walk's ends
              for (
                  int m = max32(0, ss * (wlo - 2)); m <= min32(planes - 1, ss * (whi + 2)); m++
              ) begin
                longint iz = iz_at(m, ss_log2);
                bit in_stream = iz >= wlo - 1 && iz <= whi;
                if (first && m < ss * wlo) in_stream = 0;
                if (last && m > ss * whi + ss - 1) in_stream = 0;
                if (in_stream) begin
                  longint f = floor_div(fx_at(s, m, ss_log2), ONE28);
                  if (pm_first < 0) pm_first = m;
                  pm_last = m;
                  lo = min64(lo, uf + f - 1);
                  hi = max64(hi, ul + f + 2);
                end
              end
              c_lo = max64(max64(lo, r.tx0 - 1), 0);
              c_hi = min64(min64(hi, r.tx1 + 1), nx - 1);
              b.layer = BRICK_IDX_W'(layer);
              b.bz = BRICK_IDX_W'(bz);
              b.empty = c_hi < c_lo;
              b.bx_first = b.empty ? '0 : BRICK_IDX_W'(c_lo / 4);
              b.bx_last = b.empty ? '0 : BRICK_IDX_W'(c_hi / 4);
              window_lo[ordinal*4096+layer] = b.empty ? 1 : int'(c_lo);
              window_hi[ordinal*4096+layer] = b.empty ? 0 : int'(c_hi);
              b.m_first = plane_idx_t'(wlo * ss);
              b.m_last = plane_idx_t'(whi * ss + ss - 1);
              b.pm_first = plane_idx_t'(pm_first);
              b.pm_last = plane_idx_t'(pm_last);
              b.first_layer = first;
              b.last_layer = last;
              // An empty layer sends its first row only
              for (int row = 0; row <= row_last - row_first; row++) begin
                b.brow = BRICK_IDX_W'(rows_up ? row_last - row : row_first + row);
                b.first_brow = (row == 0);
                b.last_brow = (row == row_last - row_first);
                expected_blocks.push_back(b);
                b.first_of_subvol = 1'b0;
                if (b.empty) break;
              end
              check_layer(s, ss_log2, r, uf, ul, wlo, whi, pm_first, pm_last, ordinal, layer, name);
              if (last) break;
              wlo = whi + 1;
            end
            b.flush = 1'b1;
            b.empty = 1'b1;
            b.last_of_strip = 1'b1;
            b.last_of_subvol = (strip == r.strip_last);
            expected_blocks.push_back(b);
            ordinal++;
          end
          // Rows and slices that the subvolume and its apron read
          if (4 * row_first > max32(
                  0, r.ty0 - 1
              ) || 4 * row_last + 3 < min32(
                  ny - 1, r.ty1 + 1
              )) begin
            coverage_fail($sformatf(
                          "%s: brick rows %0d..%0d miss the apron of rows %0d..%0d",
                          name,
                          row_first,
                          row_last,
                          r.ty0,
                          r.ty1 - 1
                          ));
          end
          if (walk_w0 > max32(0, r.tw0 - 1) || w_end < min32(nz - 1, r.tw1 + 1)) begin
            coverage_fail($sformatf(
                          "%s: slices %0d..%0d miss the apron of steps %0d..%0d",
                          name,
                          walk_w0,
                          w_end,
                          r.tw0,
                          r.tw1 - 1
                          ));
          end
        end
      end
    end
    expected_blocks[expected_blocks.size()-1].last_of_job = 1'b1;
    check_ownership(s, ss_log2, name);
  endfunction

  // Every footprint column of a sample the subvolume composites or reads as a neighbour
  // lies in the layer's window
  function automatic void check_layer(job_setup_t s, int ss_log2, subvol_rec_t r, int uf, int ul,
                                      int wlo, int whi, int pm_first, int pm_last, int ordinal,
                                      int layer, string name);
    int nx = s.px;
    int lo = window_lo[ordinal*4096+layer];
    int hi = window_hi[ordinal*4096+layer];
    if (pm_first < 0) return;
    for (int m = pm_first; m <= pm_last; m++) begin
      longint iz = iz_at(m, ss_log2);
      if (iz < r.tw0 - 1 || iz > r.tw1) continue;
      for (int u = uf; u <= ul; u++) begin
        longint x = longint'(u) * ONE28 + fx_at(s, m, ss_log2);
        longint ix = floor_div(x, ONE28);
        longint c_lo, c_hi;
        if (x < -(ONE28 / 2) || x >= longint'(nx) * ONE28 - ONE28 / 2) continue;
        if (ix > r.tx1 || (r.tx0 > 0 && ix < r.tx0 - 1)) continue;
        c_lo = max64(max64(min64(ix - 1, nx - 1), 0), r.tx0 - 1);
        c_hi = min64(max64(min64(ix + 2, nx - 1), 0), r.tx1 + 1);
        if (c_lo < lo || c_hi > hi) begin
          coverage_fail($sformatf(
                        "%s: strip at %0d layer %0d plane %0d ray %0d needs %0d..%0d, window %0d..%0d",
                        name,
                        uf,
                        layer,
                        m,
                        u,
                        c_lo,
                        c_hi,
                        lo,
                        hi
                        ));
          return;
        end
      end
    end
  endfunction

  // Every existing sample lies in a ray, row and plane stream of the subvolume that owns it
  function automatic void check_ownership(job_setup_t s, int ss_log2, string name);
    int nx = s.px;
    int ny = s.py;
    int nz = s.pz;
    int bw = s.bp_width;
    int bh = s.bp_height;
    int planes = nz << ss_log2;
    for (int m = 0; m < planes; m++) begin
      bit x_tiles[int];
      bit y_tiles[int];
      for (int u = 0; u < bw; u++) begin
        longint x = longint'(u) * ONE28 + fx_at(s, m, ss_log2);
        int tx;
        if (x < -(ONE28 / 2) || x >= longint'(nx) * ONE28 - ONE28 / 2) continue;
        tx = tile_of(floor_div(x, ONE28));
        x_tiles[tx] = 1;
        foreach (visited[i]) begin
          if (visited[i].tx0 == tx * CFG.max_dim && z_owner(visited[i], iz_at(m, ss_log2))) begin
            if (u < visited[i].strip_first * W || u > visited[i].strip_last * W + W - 1) begin
              coverage_fail($sformatf(
                            "%s: ray %0d of plane %0d outside its subvolume's strips", name, u, m));
            end
          end
        end
      end
      for (int v = 0; v < bh; v++) begin
        longint y = longint'(v) * ONE28 + fy_at(s, m, ss_log2);
        int ty;
        if (y < -(ONE28 / 2) || y >= longint'(ny) * ONE28 - ONE28 / 2) continue;
        ty = y_origin(s, floor_div(y, ONE28));
        y_tiles[ty] = 1;
        foreach (visited[i]) begin
          if (visited[i].ty0 == ty && z_owner(
                  visited[i], iz_at(m, ss_log2)
              ) && (v < visited[i].v_first || v > visited[i].v_last)) begin
            coverage_fail($sformatf(
                          "%s: row %0d of plane %0d outside its subvolume's rows %0d..%0d",
                          name,
                          v,
                          m,
                          visited[i].v_first,
                          visited[i].v_last
                          ));
          end
        end
      end
      // Each pair of tiles that holds samples of the plane was visited
      foreach (x_tiles[tx]) begin
        foreach (y_tiles[ty]) begin
          bit found = 0;
          foreach (visited[i]) begin
            if (visited[i].tx0 == tx * CFG.max_dim && visited[i].ty0 == ty && z_owner(
                    visited[i], iz_at(m, ss_log2)
                )) begin
              found = 1;
            end
          end
          if (!found) begin
            coverage_fail(
                $sformatf(
                "%s: plane %0d has samples in the tiles at x %0d, y %0d, not visited", name, m,
                tx * CFG.max_dim, ty));
          end
        end
      end
    end
  endfunction

  // Expected plane constants of plane m in a strip
  function automatic plane_const_t model_plane(job_setup_t s, int ss_log2, int uf, int m);
    plane_const_t p;
    longint fx = fx_at(s, m, ss_log2);
    longint fy = fy_at(s, m, ss_log2);
    longint wz = step_pos(m, ss_log2);
    p = '0;
    p.m = plane_idx_t'(m);
    p.ix0 = COORD_W'(uf + floor_div(fx, ONE28));
    p.iy0 = COORD_W'(floor_div(fy, ONE28));
    p.iz0 = COORD_W'(floor_div(wz, ONE28));
    p.fx = WEIGHT_W'((fx - floor_div(fx, ONE28) * ONE28) >> 16);
    p.fy = WEIGHT_W'((fy - floor_div(fy, ONE28) * ONE28) >> 16);
    p.fz = WEIGHT_W'((wz - floor_div(wz, ONE28) * ONE28) >> 16);
    p.fx_exact = POS_W'(fx);
    p.fy_exact = POS_W'(fy);
    return p;
  endfunction

  // The z tile of a subvolume holds step cell iz, with -1 in the front tile
  function automatic bit z_owner(subvol_rec_t r, longint iz);
    return (iz >= r.tw0 || r.tw0 == 0) && iz < r.tw1;
  endfunction

  // ---------------------------------------------------------------------
  // Sequencer tests
  // ---------------------------------------------------------------------

  int strip_seq_next = 0;
  int total_blocks = 0;
  int total_refetch = 0;
  int total_fetch = 0;
  int short_jobs = 0;

  task automatic run_job(string name, job_setup_t s, int ss_log2, int abort_after, bit tiled = 0);
    int vf_index = 0;
    int sb_index = 0;
    int pc_count = 0;
    int cycles = 0;
    bit fetched[int];
    bit fetched_prev[int];
    int ordinal = -1;
    int refetch = 0;
    int fetch = 0;
    int flushes = 0;
    int empty_blocks = 0;
    int empty_gap = 0;
    int last_sb_cycle = 0;
    bit after_empty = 0;
    bit full_rate = vf_ready_pct == 100 && sb_ready_pct == 100 && pc_ready_pct == 100;
    bit aborted = 0;
    plane_const_t exp_pc;
    block_cmd_t cur_sb;
    int pc_m;
    bit in_block = 0;

    // Cut the tiles short where full tiles overflow the ring, as the setup does, and walk
    // no job that the setup refuses
    if (tiled) s.tile_short = !full_tiles_fit(s, ss_log2);
    if (s.tile_short && !tiles_fit(s, ss_log2, 1'b1)) begin
      $display("[%0t] job %s: short tiles overflow the ring of %0d rows, not walked", $time, name,
               RING_ROWS);
      return;
    end
    if (s.tile_short) short_jobs++;
    model_blocks(s, ss_log2, strip_seq_next, tiled, name);
    job_cfg = '0;
    job_cfg.desc.ss_log2 = 2'(ss_log2);
    job_cfg.desc.supervolume = tiled;
    job_cfg.setup = s;
    @(negedge clk);
    render_start = 1'b1;
    @(negedge clk);
    render_start = 1'b0;
    while (1) begin
      @(negedge clk);
      cycles++;
      abort = (abort_after > 0 && cycles == abort_after);
      if (abort) aborted = 1;
      // Fetch side: order, fields and brick counts
      if (vf_valid && vf_ready && !aborted) begin
        block_cmd_t e;
        if (vf_index >= expected_blocks.size()) begin
          fail($sformatf("%s: extra block %p", name, vf_blk));
        end else begin
          e = expected_blocks[vf_index];
          if (vf_blk != e) begin
            fail($sformatf(
                 "%s: block %0d differs\n  got      %p\n  expected %p", name, vf_index, vf_blk, e));
          end
        end
        // Bricks of the previous strip of the same subvolume may be fetched again
        if (int'(vf_blk.strip_seq) - strip_seq_next != ordinal) begin
          if (vf_blk.first_of_subvol) fetched_prev.delete();
          else fetched_prev = fetched;
          fetched.delete();
          ordinal = int'(vf_blk.strip_seq) - strip_seq_next;
        end
        if (vf_blk.flush) flushes++;
        if (!vf_blk.empty && !vf_blk.flush) begin
          for (int bx = vf_blk.bx_first; bx <= vf_blk.bx_last; bx++) begin
            int key = (int'(vf_blk.bz) * 1024 + int'(vf_blk.brow)) * 1024 + bx;
            fetch++;
            if (fetched.exists(key)) begin
              fail($sformatf(
                   "%s: brick (%0d, %0d, %0d) fetched twice in strip %0d",
                   name,
                   bx,
                   vf_blk.brow,
                   vf_blk.bz,
                   vf_blk.strip
                   ));
            end
            fetched[key] = 1;
            if (fetched_prev.exists(key)) begin
              // A refetched brick must meet both strips' windows
              int key_prev = (ordinal - 1) * 4096 + int'(vf_blk.layer);
              int key_this = ordinal * 4096 + int'(vf_blk.layer);
              refetch++;
              if (!(window_lo[key_prev] <= 4 * bx + 3 && window_hi[key_prev] >= 4 * bx &&
                    window_lo[key_this] <= 4 * bx + 3 && window_hi[key_this] >= 4 * bx)) begin
                fail($sformatf("%s: brick %0d refetched outside the strips' windows", name, bx));
              end
            end
          end
        end
        vf_index++;
      end
      // Slice side: same blocks, and plane constants after each block with bricks
      if (sb_valid && sb_ready && !aborted) begin
        if (in_block) fail($sformatf("%s: slice block before the previous block's planes", name));
        cur_sb = sb_blk;
        if (sb_index < expected_blocks.size() && sb_blk != expected_blocks[sb_index]) begin
          fail($sformatf("%s: slice block %0d differs", name, sb_index));
        end
        pc_m = sb_blk.pm_first;
        in_block = !sb_blk.empty && !sb_blk.flush;
        if (sb_blk.empty && !sb_blk.flush) empty_blocks++;
        // Past the strip's first layer, an empty layer follows another within five cycles
        if (after_empty && sb_blk.empty && !sb_blk.flush) begin
          if (cycles - last_sb_cycle > empty_gap) empty_gap = cycles - last_sb_cycle;
          if (full_rate && cycles - last_sb_cycle > 5) begin
            fail($sformatf(
                 "%s: empty layer %0d sent %0d cycles after the previous one",
                 name,
                 sb_blk.layer,
                 cycles - last_sb_cycle
                 ));
          end
        end
        after_empty   = sb_blk.empty && !sb_blk.flush && !sb_blk.first_layer;
        last_sb_cycle = cycles;
        sb_index++;
      end
      if (pc_valid && pc_ready && !aborted) begin
        if (!in_block) begin
          fail($sformatf("%s: plane constants without a block", name));
        end else begin
          exp_pc = model_plane(s, ss_log2, cur_sb.u_first, pc_m);
          if (pc != exp_pc) begin
            fail($sformatf(
                 "%s: plane %0d of block %0d differs\n  got      %p\n  expected %p",
                 name,
                 pc_m,
                 sb_index - 1,
                 pc,
                 exp_pc
                 ));
          end
          pc_count++;
          if (pc_m == cur_sb.pm_last) in_block = 0;
          pc_m++;
        end
      end
      if (aborted && abort_done) break;
      if (!aborted && vf_index == expected_blocks.size() && sb_index == expected_blocks.size() &&
          !in_block && !busy) begin
        break;
      end
      if (errors > 20) $fatal(1, "too many errors");
    end
    if (aborted) begin
      repeat (3) @(posedge clk);
      if (busy) fail($sformatf("%s: busy after abort", name));
    end
    strip_seq_next += flushes;
    total_blocks += vf_index;
    total_refetch += refetch;
    total_fetch += fetch;
    $display(
        "[%0t] job %s: %0dx%0dx%0d SS %0d sx %0d sy %0d BW %0d: %0d blocks (%0d empty), %0d planes, %0d bricks, %0d refetched, %0d cycles%s",
        $time, name, s.px, s.py, s.pz, 1 << ss_log2, $signed(s.sx), $signed(s.sy), s.bp_width,
        vf_index, empty_blocks, pc_count, fetch, refetch, cycles, aborted ? ", aborted" : "");
    if (tiled) begin
      $display("[%0t] job %s: %0d subvolumes with samples, %0d strips, %s tiles", $time, name,
               visited.size(), flushes, s.tile_short ? "short" : "full");
    end
    if (empty_gap > 0) begin
      $display("[%0t] job %s: empty layers at most %0d cycles apart", $time, name, empty_gap);
    end
  endtask

  function automatic job_setup_t random_geometry(int max_dim, longint sx, longint sy, int ss_log2);
    job_setup_t s;
    s = '0;
    s.dir_neg = $urandom_range(1);
    plane_geometry(sx, sy, 1 + $urandom_range(max_dim - 1), 1 + $urandom_range(max_dim - 1),
                   1 + $urandom_range(max_dim - 1), ss_log2, s);
    return s;
  endfunction

  function automatic longint random_shear();
    longint raw;
    case ($urandom_range(
        5
    ))
      0: return 0;
      1: return (1 << 24);
      2: return -(1 << 24);
      default: begin
        raw = $urandom_range(2 * (1 << 24));
        return raw - (1 << 24);
      end
    endcase
  endfunction

  // Plain jobs, or supervolume jobs where the build's MAX_DIM is too small for them
  task automatic run_any(string name, job_setup_t s, int ss_log2, int abort_after);
    bit tiled = s.px > CFG.max_dim || s.py > CFG.max_dim || s.pz > CFG.max_dim;
    run_job(name, s, ss_log2, abort_after, tiled);
  endtask

  task automatic sequencer_tests(int random_count);
    job_setup_t s;
    int plain_max;
    // Directed shapes
    s = '0;
    plane_geometry(0, 0, 40, 24, 17, 0, s);
    run_any("axis", s, 0, 0);
    s = '0;
    s.dir_neg = 1'b1;
    plane_geometry(10066329, -5000000, 40, 24, 17, 1, s);
    run_any("sx 0.6 reversed", s, 1, 0);
    s = '0;
    plane_geometry(-(1 << 24), (1 << 24), 1, 1, 1, 2, s);
    run_any("one voxel", s, 2, 0);
    s = '0;
    s.dir_neg = 1'b1;
    plane_geometry((1 << 24), -(1 << 24), 70, 5, 90, 2, s);
    run_any("wide shear", s, 2, 0);
    // Runs of empty layers with every output ready
    vf_ready_pct = 100;
    sb_ready_pct = 100;
    pc_ready_pct = 100;
    for (int ss_log2 = 0; ss_log2 < 3; ss_log2++) begin
      s = '0;
      s.dir_neg = ss_log2 == 1;
      plane_geometry((1 << 24), (1 << 24) / 3, 40, 16, 67, ss_log2, s);
      run_any($sformatf("empty layers SS %0d", 1 << ss_log2), s, ss_log2, 0);
    end
    vf_ready_pct = 70;
    sb_ready_pct = 70;
    pc_ready_pct = 70;
    s = '0;
    plane_geometry(3000000, 7000000, 64, 9, 3, 0, s);
    run_any("aborted", s, 0, 150);
    run_any("after abort", s, 0, 0);
    // Random shapes
    plain_max = CFG.max_dim < 100 ? CFG.max_dim : 100;
    for (int i = 0; i < random_count; i++) begin
      int ss_log2 = $urandom_range(2);
      s = random_geometry((i % 3 == 0) ? plain_max : 40, random_shear(), random_shear(), ss_log2);
      vf_ready_pct = 20 + $urandom_range(80);
      sb_ready_pct = 20 + $urandom_range(80);
      pc_ready_pct = 20 + $urandom_range(80);
      run_any($sformatf("random %0d", i), s, ss_log2, (i % 7 == 3) ? 20 + $urandom_range(400) : 0);
    end
  endtask

  // Set a supervolume job up through the setup engine, then walk it
  task automatic tiled_view(string name, view_matrix_t mat, int nx, int ny, int nz, int ss_log2);
    job_setup_t s;
    status_e st;
    run_setup(name, mat, nx, ny, nz, ss_log2, 100000, 100000, s, st, 1'b1);
    if (st == ST_OK) run_job(name, s, ss_log2, 0, 1'b1);
  endtask

  // Supervolume walks: every view axis in both directions, 45 degrees, and random shapes
  task automatic tiled_tests(int random_count);
    int md = CFG.max_dim;
    real c45;
    job_setup_t s;
    c45 = $sqrt(0.5);
    vf_ready_pct = 70;
    sb_ready_pct = 70;
    pc_ready_pct = 70;
    tiled_view("tiled axis z", rows(1, 0, 0, 0, 1, 0, 0, 0, 1), 2 * md + 7, md + 3, 2 * md + 1, 0);
    tiled_view("tiled axis z reversed", rows(-1, 0, 0, 0, 1, 0, 0, 0, -1), 2 * md + 7, md + 3,
               2 * md + 1, 1);
    tiled_view("tiled axis x", rows(0, 1, 0, 0, 0, 1, 1, 0, 0), md + 9, 2 * md + 2, md + 5, 2);
    tiled_view("tiled axis x reversed", rows(0, 1, 0, 0, 0, 1, -1, 0, 0), md + 9, 2 * md + 2,
               md + 5, 0);
    tiled_view("tiled axis y", rows(0, 0, 1, 1, 0, 0, 0, 1, 0), 2 * md + 1, md + 1, md + 6, 1);
    tiled_view("tiled axis y reversed", rows(0, 0, 1, 1, 0, 0, 0, -1, 0), 2 * md + 1, md + 1,
               md + 6, 0);
    tiled_view("tiled 45 deg x-z", rows(c45, 0, c45, 0, 1, 0, -c45, 0, c45), 2 * md + 5, md + 2,
               2 * md + 3, 2);
    tiled_view("tiled 45 deg x-z reversed", rows(-c45, 0, c45, 0, 1, 0, -c45, 0, -c45), 2 * md + 5,
               md + 2, 2 * md + 3, 1);
    tiled_view("tiled 45 deg y-z", rows(1, 0, 0, 0, c45, c45, 0, -c45, c45), md + 4, 2 * md + 5,
               2 * md + 2, 0);
    tiled_view("tiled 45 deg y-z SS 4", rows(1, 0, 0, 0, c45, c45, 0, -c45, c45), md + 4,
               2 * md + 5, 2 * md + 2, 2);
    tiled_view("tiled three tiles", rows(0.9, 0.2, 0.3, -0.2, 0.95, 0.1, -0.3, -0.1, 0.9),
               3 * md - 1, 3 * md + 2, 3 * md, 1);

    // Exactly 45 degrees in y and within 1/MAX_DIM of it, both signs and directions, at SS 2
    // and 4, where full tiles can overflow the ring
    for (int k = 0; k < 8; k++) begin
      real angle = $atan(1.0 - 0.5 / md);
      real c = (k % 2 == 0) ? c45 : $cos(angle);
      real sn = (k % 2 == 0) ? c45 : $sin(angle);
      real dy = (k & 2) ? -1.0 : 1.0;
      real dz = (k & 4) ? -1.0 : 1.0;
      for (int ss_log2 = 1; ss_log2 < 3; ss_log2++) begin
        tiled_view($sformatf("tiled %s y-z %s%s SS %0d", (k % 2 == 0) ? "45 deg" : "near 45 deg",
                             (k & 2) ? "down" : "up", (k & 4) ? " reversed" : "", 1 << ss_log2),
                   rows(1, 0, 0, 0, c, -dy * sn, 0, dy * dz * sn, dz * c), md + 4,
                   (k < 4) ? 2 * md + 5 : 3 * md - 2, (k % 4 == 1) ? 2 * md : 2 * md + 3, ss_log2);
      end
    end
    // Tilings refused by the ring, again with the 3x3 part in raw units
    // At exactly 45 degrees the raw signs keep the direction, so the tiling is the same
    // and only the inverse warp no longer fits.
    for (int k = 0; k < 8; k += 2) begin
      real dy = (k & 2) ? -1.0 : 1.0;
      real dz = (k & 4) ? -1.0 : 1.0;
      for (int ss_log2 = 1; ss_log2 < 3; ss_log2++) begin
        view_matrix_t m;
        status_e st;
        m = rows(1, 0, 0, 0, c45, -dy * c45, 0, dy * dz * c45, dz * c45);
        run_setup("tiling refused", m, md + 4, (k < 4) ? 2 * md + 5 : 3 * md - 2, 2 * md + 3,
                  ss_log2, 100000, 100000, s, st, 1'b1);
        if (st != ST_REJ_FIT) continue;
        for (int r = 0; r < 3; r++) begin
          for (int c = 0; c < 3; c++) begin
            m[r][c] = $signed(m[r][c]) > 0 ? 32'd1 : $signed(m[r][c]) < 0 ? '1 : '0;
          end
        end
        run_setup("tiling refused, raw units", m, md + 4, (k < 4) ? 2 * md + 5 : 3 * md - 2,
                  2 * md + 3, ss_log2, 100000, 100000, s, st, 1'b1);
        if (st != ST_REJ_VIEW) fail("tiling refused, raw units: not rejected by the view");
        view_over_tiling++;
      end
    end
    if (RING_ROWS < 2 * md && view_over_tiling == 0) fail("no refused tiling to put a view under");

    // Tile edges that hold one cell, and a job that fits one tile
    s = '0;
    plane_geometry(0, 0, md + 1, md + 1, md + 1, 0, s);
    run_job("tiled one-cell edge", s, 0, 0, 1'b1);
    s = '0;
    s.dir_neg = 1'b1;
    plane_geometry(-(1 << 23), (1 << 22), md - 3, md, md - 1, 1, s);
    run_job("tiled single tile", s, 1, 0, 1'b1);
    s = '0;
    plane_geometry(5000000, -3000000, 2 * md + 3, md + 5, 2 * md + 1, 2, s);
    run_job("tiled aborted", s, 2, 400, 1'b1);
    // Random shapes up to three tiles per axis
    for (int i = 0; i < random_count; i++) begin
      int ss_log2 = $urandom_range(2);
      s = '0;
      s.dir_neg = $urandom_range(1);
      plane_geometry(random_shear(), random_shear(), 1 + $urandom_range(3 * md - 1),
                     1 + $urandom_range(3 * md - 1), 1 + $urandom_range(3 * md - 1), ss_log2, s);
      vf_ready_pct = 20 + $urandom_range(80);
      sb_ready_pct = 20 + $urandom_range(80);
      pc_ready_pct = 20 + $urandom_range(80);
      run_job($sformatf("tiled random %0d", i), s, ss_log2, (i % 9 == 4) ? 50 + $urandom_range(2000
              ) : 0, 1'b1);
    end
  endtask

  // Supervolumes just past MAX_DIM along one axis at a time, both directions
  task automatic wide_tiled_tests();
    int md = CFG.max_dim;
    job_setup_t s;
    vf_ready_pct = 80;
    sb_ready_pct = 80;
    pc_ready_pct = 80;
    s = '0;
    plane_geometry(3000000, -2000000, md + 9, 6, 5, 1, s);
    run_job("wide x tiles", s, 1, 0, 1'b1);
    s = '0;
    plane_geometry(-(1 << 24), 9000000, md + 9, 6, 5, 0, s);
    run_job("wide x tiles, sx -1", s, 0, 0, 1'b1);
    s = '0;
    s.dir_neg = 1'b1;
    plane_geometry(-4000000, 11000000, 9, md + 6, 5, 2, s);
    run_job("wide y tiles", s, 2, 0, 1'b1);
    s = '0;
    plane_geometry(7000000, -(1 << 24), 10, 7, md + 3, 0, s);
    run_job("deep z tiles", s, 0, 0, 1'b1);
    s = '0;
    s.dir_neg = 1'b1;
    plane_geometry(-7000000, 5000000, 10, 7, md + 3, 1, s);
    run_job("deep z tiles reversed", s, 1, 0, 1'b1);
  endtask

  // Supervolume setups up to 2,048 per axis, and the tiling rule
  task automatic large_setup_tests(int random_count);
    bit full_ring = RING_ROWS == 2 * CFG.max_dim;
    job_setup_t s;
    status_e st;
    real c45;
    view_matrix_t m;
    c45 = $sqrt(0.5);
    run_setup("2048 cube axis z", rows(1, 0, 0, 0, 1, 0, 0, 0, 1), 2048, 2048, 2048, 2, 8192, 8192,
              s, st, 1'b1);
    run_setup("2048 cube 45 deg x-z", rows(c45, 0, c45, 0, 1, 0, -c45, 0, c45), 2048, 2048, 2048, 2,
              8192, 8192, s, st, 1'b1);
    if (st == ST_OK && s.bp_width != 13'd4096) fail($sformatf("2048 cube: BW %0d", s.bp_width));
    check_warp("2048 cube 45 deg", rows(c45, 0, c45, 0, 1, 0, -c45, 0, c45), s);
    m = rows(1, 0, 0, 0, c45, c45, 0, -c45, c45);
    // Exactly 45 degrees in y: every SS tiles, and SS 1 in full tiles
    for (int ss_log2 = 0; ss_log2 < 3; ss_log2++) begin
      run_setup($sformatf("45 deg y-z SS %0d", 1 << ss_log2), m, 100, 2048, 2048, ss_log2, 8192,
                8192, s, st, 1'b1);
      if (st != ST_OK && full_ring) fail($sformatf("45 deg y-z SS %0d: rejected", 1 << ss_log2));
      if (ss_log2 == 0 && s.tile_short && full_ring) fail("45 deg y-z SS 1: short tiles");
      for (int c = 0; c < 3; c++) m[2][c] = -m[2][c];
      run_setup($sformatf("45 deg y-z reversed SS %0d", 1 << ss_log2), m, 100, 2048, 2048, ss_log2,
                8192, 8192, s, st, 1'b1);
      if (st != ST_OK && full_ring) begin
        fail($sformatf("45 deg y-z reversed SS %0d: rejected", 1 << ss_log2));
      end
      for (int c = 0; c < 3; c++) m[2][c] = -m[2][c];
    end
    run_setup("45 deg y-z SS 4 plain flag", m, 100, 2048, 2048, 2, 8192, 8192, s, st, 1'b0);
    for (int i = 0; i < random_count; i++) begin
      m = rotation(
          $urandom_range(
              62831
          ) / 10000.0,
          $urandom_range(
              62831
          ) / 10000.0,
          $urandom_range(
              62831
          ) / 10000.0,
          1.0
      );
      run_setup("random large", m, 1 + $urandom_range(2047), 1 + $urandom_range(2047),
                1 + $urandom_range(2047), $urandom_range(2), 8192, 8192, s, st, 1'b1);
      if (st == ST_OK) check_warp("random large", m, s);
    end
  endtask

  // ---------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------

  initial begin
    rst_n = 1'b0;
    setup_valid = 1'b0;
    setup_desc = '0;
    setup_matrix = '0;
    bp_w_max = '0;
    bp_h_max = '0;
    job_cfg = '0;
    render_start = 1'b0;
    abort = 1'b0;
    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    $display("[%0t] traversal test: strip width %0d, MAX_DIM %0d", $time, W, CFG.max_dim);
    // The setup engine runs beside the sequencer, as it does for the next job.
    fork
      begin
        setup_tests(CFG.max_dim < 512 ? 50 : 300);
        large_setup_tests(CFG.max_dim < 512 ? 50 : 100);
      end
      sequencer_tests(CFG.max_dim < 512 ? 20 : 60);
    join
    // Tiled views share the setup engine, so they run after the setup tests
    if (CFG.max_dim < 512) tiled_tests(40);
    else wide_tiled_tests();
    $display("[%0t] %0d setups (%0d rejected), %0d blocks, %0d brick fetches, %0d refetched",
             $time, setup_count, setup_reject_count, total_blocks, total_fetch, total_refetch);
    $display("[%0t] %0d jobs walked in short tiles", $time, short_jobs);
    $display("[%0t] ring of %0d rows: %0d supervolume setups refused for their tiling", $time,
             RING_ROWS, tiling_reject_count);
    // Short tiles always fit the ring of 2 * MAX_DIM rows, and a smaller ring must refuse some
    if (RING_ROWS == 2 * CFG.max_dim && tiling_reject_count != 0) begin
      fail("a supervolume setup was refused for its tiling");
    end
    if (RING_ROWS < 2 * CFG.max_dim && tiling_reject_count == 0) begin
      fail("no supervolume setup overflowed the smaller ring");
    end
    if (errors != 0) $fatal(1, "traversal test: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
