// Traversal unit testbench

module tb_traverse;
  import mvr_pkg::*;

  localparam cfg_t CFG = CFG_DEFAULT;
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
      .CFG(CFG)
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

  // Full view setup, straight from the rules
  function automatic void model_setup(
      input view_matrix_t mat, input int nx, input int ny, input int nz, input int ss_log2,
      input longint w_max, input longint h_max, output job_setup_t s, output status_e status);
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
    if (longint'(s.bp_width) > w_max || longint'(s.bp_height) > h_max) begin
      status = ST_REJ_FIT;
      return;
    end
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
  int setup_reject_count = 0;

  // Run one setup and compare it with the model
  task automatic run_setup(string name, view_matrix_t mat, int nx, int ny, int nz, int ss_log2,
                           longint w_max, longint h_max, output job_setup_t result,
                           output status_e status);
    job_setup_t expected;
    status_e expected_status;
    int cycles;
    model_setup(mat, nx, ny, nz, ss_log2, w_max, h_max, expected, expected_status);
    setup_desc = '0;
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

  block_cmd_t expected_blocks[$];
  int window_lo[int];  // voxel column window per strip and layer, key strip * 4096 + layer
  int window_hi[int];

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

  // Build the expected block list of a job
  function automatic void model_blocks(job_setup_t s, int ss_log2, int seq_first);
    int nx = s.px;
    int ny = s.py;
    int nz = s.pz;
    int bw = s.bp_width;
    int strips = (bw + W - 1) / W;
    int layers = (nz + 3) / 4;
    int brows = (ny + 3) / 4;
    int ss = 1 << ss_log2;
    int planes = nz * ss;
    bit rows_up = s.sy[SHEAR_W-1];
    block_cmd_t b;
    expected_blocks.delete();
    window_lo.delete();
    window_hi.delete();
    for (int strip = 0; strip < strips; strip++) begin
      int uf = strip * W;
      int ul = (uf + W - 1 < bw - 1) ? uf + W - 1 : bw - 1;
      for (int layer = 0; layer < layers; layer++) begin
        int bz = s.dir_neg ? layers - 1 - layer : layer;
        int zlo = 4 * bz;
        int zhi = (4 * bz + 3 < nz - 1) ? 4 * bz + 3 : nz - 1;
        int wlo = s.dir_neg ? nz - 1 - zhi : zlo;
        int whi = s.dir_neg ? nz - 1 - zlo : zhi;
        longint lo = 1 << 30;
        longint hi = -(1 << 30);
        int pm_first = -1;
        int pm_last = -1;
        // Union over every plane whose cell meets a slice of the layer
        for (int m = 0; m < planes; m++) begin
          longint iz = iz_at(m, ss_log2);
          if (iz >= wlo - 1 && iz <= whi) begin
            longint f = floor_div(fx_at(s, m, ss_log2), ONE28);
            if (pm_first < 0) pm_first = m;
            pm_last = m;
            lo = min64(lo, uf + f - 1);
            hi = max64(hi, ul + f + 2);
          end
        end
        b = '0;
        b.strip = STRIP_IDX_W'(strip);
        b.strip_seq = STRIP_SEQ_W'(seq_first + strip);
        b.u_first = BP_COORD_W'(uf);
        b.u_last = BP_COORD_W'(ul);
        b.layer = BRICK_IDX_W'(layer);
        b.bz = BRICK_IDX_W'(bz);
        b.empty = (hi < 0) || (lo > nx - 1);
        if (!b.empty) begin
          b.bx_first = BRICK_IDX_W'(max64(lo, 0) / 4);
          b.bx_last  = BRICK_IDX_W'(min64(hi, nx - 1) / 4);
        end
        window_lo[strip*4096+layer] = b.empty ? 1 : int'(max64(lo, 0));
        window_hi[strip*4096+layer] = b.empty ? 0 : int'(min64(hi, nx - 1));
        b.m_first = plane_idx_t'(wlo * ss);
        b.m_last = plane_idx_t'(whi * ss + ss - 1);
        b.pm_first = plane_idx_t'(pm_first);
        b.pm_last = plane_idx_t'(pm_last);
        b.subvol.size_x = DIM_W'(nx);
        b.subvol.size_y = DIM_W'(ny);
        b.subvol.size_z = DIM_W'(nz);
        b.first_layer = (layer == 0);
        b.last_layer = (layer == layers - 1);
        // An empty layer sends its first row only
        for (int r = 0; r < brows; r++) begin
          b.brow = BRICK_IDX_W'(rows_up ? brows - 1 - r : r);
          b.first_brow = (r == 0);
          b.last_brow = (r == brows - 1);
          expected_blocks.push_back(b);
          if (b.empty) break;
        end
      end
      b.flush = 1'b1;
      b.empty = 1'b1;
      b.last_of_strip = 1'b1;
      b.last_of_job = (strip == strips - 1);
      expected_blocks.push_back(b);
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

  // ---------------------------------------------------------------------
  // Sequencer tests
  // ---------------------------------------------------------------------

  int strip_seq_next = 0;
  int total_blocks = 0;
  int total_refetch = 0;
  int total_fetch = 0;

  // Check that every existing sample's footprint columns lie in the fetched window
  task automatic check_coverage(job_setup_t s, int ss_log2, string name);
    int nx = s.px;
    int nz = s.pz;
    int bw = s.bp_width;
    int ss = 1 << ss_log2;
    int strips = (bw + W - 1) / W;
    int layers = (nz + 3) / 4;
    for (int strip = 0; strip < strips; strip++) begin
      int uf = strip * W;
      int ul = (uf + W - 1 < bw - 1) ? uf + W - 1 : bw - 1;
      for (int layer = 0; layer < layers; layer++) begin
        int bz = s.dir_neg ? layers - 1 - layer : layer;
        int zlo = 4 * bz;
        int zhi = (4 * bz + 3 < nz - 1) ? 4 * bz + 3 : nz - 1;
        int wlo = s.dir_neg ? nz - 1 - zhi : zlo;
        int whi = s.dir_neg ? nz - 1 - zlo : zhi;
        int lo = window_lo[strip*4096+layer];
        int hi = window_hi[strip*4096+layer];
        for (int m = 0; m < nz * ss; m++) begin
          longint iz = iz_at(m, ss_log2);
          if (iz >= wlo - 1 && iz <= whi) begin
            for (int u = uf; u <= ul; u++) begin
              longint x = longint'(u) * ONE28 + fx_at(s, m, ss_log2);
              if (x >= -(ONE28 / 2) && x < longint'(nx) * ONE28 - ONE28 / 2) begin
                // Sample and x-gradient neighbours need ix-1 .. ix+2, clamped
                longint ix = floor_div(x, ONE28);
                longint c_lo = max64(min64(ix - 1, nx - 1), 0);
                longint c_hi = max64(min64(ix + 2, nx - 1), 0);
                if (c_lo < lo || c_hi > hi) begin
                  fail($sformatf(
                       "%s: strip %0d layer %0d plane %0d ray %0d needs %0d..%0d, window %0d..%0d",
                       name,
                       strip,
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
          end
        end
      end
    end
  endtask

  task automatic run_job(string name, job_setup_t s, int ss_log2, int abort_after);
    int vf_index = 0;
    int sb_index = 0;
    int pc_count = 0;
    int cycles = 0;
    bit fetched[int];
    bit fetched_prev[int];
    int strip_cur = 0;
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
    model_blocks(s, ss_log2, strip_seq_next);
    job_cfg = '0;
    job_cfg.desc.ss_log2 = 2'(ss_log2);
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
        if (vf_blk.strip != STRIP_IDX_W'(strip_cur)) begin
          fetched_prev = fetched;
          fetched.delete();
          strip_cur = vf_blk.strip;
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
                   strip_cur
                   ));
            end
            fetched[key] = 1;
            if (fetched_prev.exists(key)) begin
              // A refetched brick must meet both strips' windows
              int key_prev = (strip_cur - 1) * 4096 + int'(vf_blk.layer);
              int key_this = strip_cur * 4096 + int'(vf_blk.layer);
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
            fail($sformatf("%s: empty layer %0d sent %0d cycles after the previous one", name,
                           sb_blk.layer, cycles - last_sb_cycle));
          end
        end
        after_empty = sb_blk.empty && !sb_blk.flush && !sb_blk.first_layer;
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
    if (empty_gap > 0) begin
      $display("[%0t] job %s: empty layers at most %0d cycles apart", $time, name, empty_gap);
    end
    if (!aborted) check_coverage(s, ss_log2, name);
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

  task automatic sequencer_tests(int random_count);
    job_setup_t s;
    // Directed shapes
    s = '0;
    plane_geometry(0, 0, 40, 24, 17, 0, s);
    run_job("axis", s, 0, 0);
    s = '0;
    s.dir_neg = 1'b1;
    plane_geometry(10066329, -5000000, 40, 24, 17, 1, s);
    run_job("sx 0.6 reversed", s, 1, 0);
    s = '0;
    plane_geometry(-(1 << 24), (1 << 24), 1, 1, 1, 2, s);
    run_job("one voxel", s, 2, 0);
    s = '0;
    s.dir_neg = 1'b1;
    plane_geometry((1 << 24), -(1 << 24), 70, 5, 90, 2, s);
    run_job("wide shear", s, 2, 0);
    // Runs of empty layers with every output ready
    vf_ready_pct = 100;
    sb_ready_pct = 100;
    pc_ready_pct = 100;
    for (int ss_log2 = 0; ss_log2 < 3; ss_log2++) begin
      s = '0;
      s.dir_neg = ss_log2 == 1;
      plane_geometry((1 << 24), (1 << 24) / 3, 40, 16, 67, ss_log2, s);
      run_job($sformatf("empty layers SS %0d", 1 << ss_log2), s, ss_log2, 0);
    end
    vf_ready_pct = 70;
    sb_ready_pct = 70;
    pc_ready_pct = 70;
    s = '0;
    plane_geometry(3000000, 7000000, 64, 9, 3, 0, s);
    run_job("aborted", s, 0, 150);
    run_job("after abort", s, 0, 0);
    // Random shapes
    for (int i = 0; i < random_count; i++) begin
      int ss_log2 = $urandom_range(2);
      s = random_geometry((i % 3 == 0) ? 100 : 40, random_shear(), random_shear(), ss_log2);
      vf_ready_pct = 20 + $urandom_range(80);
      sb_ready_pct = 20 + $urandom_range(80);
      pc_ready_pct = 20 + $urandom_range(80);
      run_job($sformatf("random %0d", i), s, ss_log2, (i % 7 == 3) ? 20 + $urandom_range(400) : 0);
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
    $display("[%0t] traversal test: strip width %0d", $time, W);
    // The setup engine runs beside the sequencer, as it does for the next job.
    fork
      setup_tests(300);
      sequencer_tests(60);
    join
    $display("[%0t] %0d setups (%0d rejected), %0d blocks, %0d brick fetches, %0d refetched",
             $time, setup_count, setup_reject_count, total_blocks, total_fetch, total_refetch);
    if (errors != 0) $fatal(1, "traversal test: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
