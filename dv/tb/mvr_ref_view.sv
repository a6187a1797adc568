// View setup

typedef logic signed [127:0] mvr_wide_t;

class mvr_ref_view;
  bit valid;
  mvr_wide_t d[3];
  int major;
  int perm[3];
  bit dir_neg;
  int ss;
  int unsigned p[3];
  int unsigned z_front;
  longint signed sx;
  longint signed sy;
  longint signed ax0;
  longint signed ay0;
  longint signed ax_last;
  longint signed ay_last;
  longint signed x0;
  longint signed y0;
  int unsigned bw;
  int unsigned bh;

  // Inverse warp terms, and whether they fit their formats
  mvr_wide_t inv[2][2];
  mvr_wide_t tx;
  mvr_wide_t ty;
  bit warp_fits;

  localparam longint signed HALF = 64'sd1 << (POS_FRAC - 1);

  static function mvr_wide_t wabs(mvr_wide_t value);
    return (value < 0) ? -value : value;
  endfunction

  // Shear offset of plane m, Q.28
  function longint signed shear_offset(longint signed s, int m);
    return s * (2 * m + 1 - ss) * (8 / ss);
  endfunction

  // Step position of plane m, Q.28
  function longint signed step_pos(int m);
    return longint'(2 * m + 1 - ss) * ((64'sd1 << 27) / ss);
  endfunction

  function void compute(mvr_ref_desc desc);
    mvr_wide_t r[3][3];
    mvr_wide_t dot;
    mvr_wide_t az;
    mvr_wide_t dp[3];
    longint signed span;
    int planes;

    ss = 1 << desc.ss_log2;
    for (int i = 0; i < 3; i++) for (int j = 0; j < 3; j++) r[i][j] = mvr_wide_t'(desc.m[i][j]);

    // Cross product of the first two rows, toward increasing depth
    d[0] = r[0][1] * r[1][2] - r[0][2] * r[1][1];
    d[1] = r[0][2] * r[1][0] - r[0][0] * r[1][2];
    d[2] = r[0][0] * r[1][1] - r[0][1] * r[1][0];
    dot  = d[0] * r[2][0] + d[1] * r[2][1] + d[2] * r[2][2];
    if (dot < 0) for (int k = 0; k < 3; k++) d[k] = -d[k];
    valid = (d[0] != 0) || (d[1] != 0) || (d[2] != 0);
    if (!valid) return;

    // Pick the major axis, ties to Z then Y
    if (wabs(d[2]) >= wabs(d[0]) && wabs(d[2]) >= wabs(d[1])) major = 2;
    else if (wabs(d[1]) >= wabs(d[0])) major = 1;
    else major = 0;
    case (major)
      0: perm = '{1, 2, 0};
      1: perm = '{2, 0, 1};
      default: perm = '{0, 1, 2};
    endcase
    for (int k = 0; k < 3; k++) begin
      dp[k] = d[perm[k]];
      p[k]  = desc.n[perm[k]];
    end

    // Shear against the slice axis, signed Q1.24
    dir_neg = dp[2] < 0;
    az = wabs(dp[2]);
    sx = longint'((dp[0] <<< SHEAR_FRAC) / az);
    sy = longint'((dp[1] <<< SHEAR_FRAC) / az);
    z_front = dir_neg ? p[2] - 1 : 0;

    // Base-plane origin and size
    planes = ss * p[2];
    ax0 = shear_offset(sx, 0);
    ay0 = shear_offset(sy, 0);
    ax_last = shear_offset(sx, planes - 1);
    ay_last = shear_offset(sy, planes - 1);
    x0 = -HALF - ((ax0 > ax_last) ? ax0 : ax_last);
    y0 = -HALF - ((ay0 > ay_last) ? ay0 : ay_last);
    span = (ax_last > ax0) ? ax_last - ax0 : ax0 - ax_last;
    bw = p[0] + int'((span + (64'sd1 << POS_FRAC) - 1) >>> POS_FRAC);
    span = (ay_last > ay0) ? ay_last - ay0 : ay0 - ay_last;
    bh = p[1] + int'((span + (64'sd1 << POS_FRAC) - 1) >>> POS_FRAC);

    // Invert the in-plane part of the view
    begin
      mvr_wide_t a[2][2], det, c[2];
      for (int i = 0; i < 2; i++) begin
        for (int j = 0; j < 2; j++) a[i][j] = r[i][perm[j]];
        c[i] = r[i][perm[2]] * mvr_wide_t'(z_front) + mvr_wide_t'(desc.m[i][3]);
      end
      det = a[0][0] * a[1][1] - a[0][1] * a[1][0];
      inv[0][0] = (a[1][1] <<< 32) / det;
      inv[0][1] = (-a[0][1] <<< 32) / det;
      inv[1][0] = (-a[1][0] <<< 32) / det;
      inv[1][1] = (a[0][0] <<< 32) / det;
      tx = (-(inv[0][0] * c[0] + inv[0][1] * c[1]) - 16 * mvr_wide_t'(x0) + (1 << 15)) >>> 16;
      ty = (-(inv[1][0] * c[0] + inv[1][1] * c[1]) - 16 * mvr_wide_t'(y0) + (1 << 15)) >>> 16;
      warp_fits = tx >= -(mvr_wide_t'(1) <<< 47) && tx < (mvr_wide_t'(1) <<< 47) &&
          ty >= -(mvr_wide_t'(1) <<< 47) && ty < (mvr_wide_t'(1) <<< 47);
      foreach (inv[i, j])
      if (inv[i][j] < -(mvr_wide_t'(1) <<< 31) || inv[i][j] >= (mvr_wide_t'(1) <<< 31))
        warp_fits = 0;
    end
  endfunction

  function int planes();
    return ss * p[2];
  endfunction

  // Object slice index of step position s (integer)
  function int object_slice(int step);
    return dir_neg ? int'(z_front) - step : int'(z_front) + step;
  endfunction
endclass
