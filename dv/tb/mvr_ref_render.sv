// Bit-exact base-plane renderer

class mvr_ref_render;
  mvr_ref_desc desc;
  mvr_ref_view view;
  mvr_ref_lut_set lut;

  int unsigned n[3];
  int unsigned nb[3];
  int ss;
  int planes;
  int bw;
  int bh;

  // Volume and brick state in object axes
  int unsigned voxel[];
  bit brick_empty[];
  bit brick_poison[];
  int unsigned poisoned_bricks;

  // Bricks that the footprint of a taken sample meets, and the brick box of the last
  // footprint checked
  bit brick_met[];
  int box_lo[3];
  int box_hi[3];

  // Fine samples (Q16.8) of every plane, [m][v][u]
  int unsigned fine[];
  bit exists[];

  // Footprint offsets around the sample's voxel; only a what-if run changes them
  int footprint_lo = -1;
  int footprint_hi = 2;

  // Trace one ray when set
  int trace_u = -1;
  int trace_v = -1;

  // Results
  bit [63:0] pixel[];
  bit poison_used;
  bit lut_poison_used;
  bit refl_poison_read;
  longint unsigned samples_taken;

  // Taken samples whose footprint meets a poisoned brick
  longint unsigned samples_poisoned;

  // Samples taken, and the MIP and MinIP samples that changed their ray, [m][v][u]
  bit taken[];
  bit changed[];

  localparam longint signed ONE = 64'sd1 << POS_FRAC;
  localparam longint signed HALF = 64'sd1 << (POS_FRAC - 1);

  function int brick_index(int bx, int by, int bz);
    return bx + nb[0] * (by + nb[1] * bz);
  endfunction

  // Read the bricked volume, the bitmap and the poisoned bricks
  function void load_volume(mvr_tb_mem mem);
    nb[0] = desc.bricks(0);
    nb[1] = desc.bricks(1);
    nb[2] = desc.bricks(2);
    brick_empty = new[nb[0] * nb[1] * nb[2]];
    brick_poison = new[nb[0] * nb[1] * nb[2]];
    poisoned_bricks = 0;
    for (int bz = 0; bz < nb[2]; bz++)
    for (int by = 0; by < nb[1]; by++)
    for (int bx = 0; bx < nb[0]; bx++) begin
      int b = brick_index(bx, by, bz);
      if (desc.skip_en) begin
        byte unsigned bits = mem.rd8(desc.map_base + b / 8);
        brick_empty[b] = !bits[b%8];
      end else begin
        brick_empty[b] = 0;
      end
      brick_poison[b] = !brick_empty[b] &&
          mem.poisoned(desc.brick_addr(bx, by, bz), desc.brick_bytes());
      if (brick_poison[b]) poisoned_bricks++;
    end

    voxel = new[n[0] * n[1] * n[2]];
    for (int z = 0; z < n[2]; z++)
    for (int y = 0; y < n[1]; y++)
    for (int x = 0; x < n[0]; x++) begin
      longint unsigned raw;
      int unsigned value;
      raw = mem.rd(desc.voxel_addr(x, y, z), desc.voxel_bytes());
      case (desc.format)
        FMT_U8:  value = int'(raw[7:0]) << 8;
        FMT_U12: value = int'(raw[11:0]) << 4;
        default: value = int'(raw[15:0]);
      endcase
      if (brick_poison[brick_index(x>>2, y>>2, z>>2)]) value = 0;
      voxel[x+n[0]*(y+n[1]*z)] = value;
    end
  endfunction

  static function int clamp(int value, int lo, int hi);
    return (value < lo) ? lo : (value > hi) ? hi : value;
  endfunction

  // Voxel at permuted (x, y, step), clamped to the volume
  function int unsigned voxel_at(int px, int py, int step);
    int obj[3];
    obj[view.perm[0]] = clamp(px, 0, view.p[0] - 1);
    obj[view.perm[1]] = clamp(py, 0, view.p[1] - 1);
    obj[view.perm[2]] = view.object_slice(clamp(step, 0, view.p[2] - 1));
    return voxel[obj[0]+n[0]*(obj[1]+n[1]*obj[2])];
  endfunction

  // First step along x, from 16-bit voxels to Q16.8
  static function int unsigned first(int unsigned a, int unsigned b, int unsigned f);
    return (int'(a) << 8) + ((((int'(b) - int'(a)) * int'(f)) + 8) >>> 4);
  endfunction

  static function int unsigned lerp(int unsigned a, int unsigned b, int unsigned f);
    return int'(longint'(a) + (((longint'(b) - longint'(a)) * longint'(f) + 2048) >>> 12));
  endfunction

  // Fine sample Sf in Q16.8
  function int unsigned trilinear(int ix, int iy, int iw, int unsigned fx, int unsigned fy,
                                  int unsigned fw);
    int unsigned c00, c10, c01, c11, c0, c1;
    c00 = first(voxel_at(ix, iy, iw), voxel_at(ix + 1, iy, iw), fx);
    c10 = first(voxel_at(ix, iy + 1, iw), voxel_at(ix + 1, iy + 1, iw), fx);
    c01 = first(voxel_at(ix, iy, iw + 1), voxel_at(ix + 1, iy, iw + 1), fx);
    c11 = first(voxel_at(ix, iy + 1, iw + 1), voxel_at(ix + 1, iy + 1, iw + 1), fx);
    c0  = lerp(c00, c10, fy);
    c1  = lerp(c01, c11, fy);
    return lerp(c0, c1, fw);
  endfunction

  // Check the footprint ix-1 .. ix+2 on every axis against empty and poisoned bricks
  function void footprint(int ix, int iy, int iw, output bit empty, output bit poison);
    int lo[3], hi[3], blo[3], bhi[3];
    int a, b;
    empty = 0;
    poison = 0;
    lo[view.perm[0]] = clamp(ix + footprint_lo, 0, view.p[0] - 1);
    hi[view.perm[0]] = clamp(ix + footprint_hi, 0, view.p[0] - 1);
    lo[view.perm[1]] = clamp(iy + footprint_lo, 0, view.p[1] - 1);
    hi[view.perm[1]] = clamp(iy + footprint_hi, 0, view.p[1] - 1);
    a = view.object_slice(clamp(iw + footprint_lo, 0, view.p[2] - 1));
    b = view.object_slice(clamp(iw + footprint_hi, 0, view.p[2] - 1));
    lo[view.perm[2]] = (a < b) ? a : b;
    hi[view.perm[2]] = (a < b) ? b : a;
    for (int k = 0; k < 3; k++) begin
      blo[k] = lo[k] >> 2;
      bhi[k] = hi[k] >> 2;
    end
    box_lo = blo;
    box_hi = bhi;
    for (int bz = blo[2]; bz <= bhi[2]; bz++)
    for (int by = blo[1]; by <= bhi[1]; by++)
    for (int bx = blo[0]; bx <= bhi[0]; bx++) begin
      int idx = brick_index(bx, by, bz);
      if (brick_empty[idx]) empty = 1;
      if (brick_poison[idx]) poison = 1;
    end
  endfunction

  function int sidx(int m, int v, int u);
    return (m * bh + v) * bw + u;
  endfunction

  // Sample every plane
  function void sample_planes();
    fine   = new[planes * bh * bw];
    exists = new[planes * bh * bw];
    for (int m = 0; m < planes; m++) begin
      longint signed fxm = view.x0 + view.shear_offset(view.sx, m);
      longint signed fym = view.y0 + view.shear_offset(view.sy, m);
      longint signed wm = view.step_pos(m);
      int iw = int'(wm >>> POS_FRAC);
      int unsigned fw = int'((wm >>> (POS_FRAC - WEIGHT_W)) & 12'hFFF);
      int unsigned fx = int'((fxm >>> (POS_FRAC - WEIGHT_W)) & 12'hFFF);
      int unsigned fy = int'((fym >>> (POS_FRAC - WEIGHT_W)) & 12'hFFF);
      for (int v = 0; v < bh; v++) begin
        longint signed y = (longint'(v) <<< POS_FRAC) + fym;
        bit in_y = (y >= -HALF) && (y < (longint'(view.p[1]) <<< POS_FRAC) - HALF);
        int iy = int'(y >>> POS_FRAC);
        for (int u = 0; u < bw; u++) begin
          longint signed x = (longint'(u) <<< POS_FRAC) + fxm;
          bit in_x = (x >= -HALF) && (x < (longint'(view.p[0]) <<< POS_FRAC) - HALF);
          int i = sidx(m, v, u);
          exists[i] = in_x && in_y;
          fine[i]   = exists[i] ? trilinear(int'(x >>> POS_FRAC), iy, iw, fx, fy, fw) : 0;
        end
      end
    end
  endfunction

  function int signed neighbour(int m, int v, int u, int signed centre);
    if (m < 0 || m >= planes || v < 0 || v >= bh || u < 0 || u >= bw) return centre;
    if (!exists[sidx(m, v, u)]) return centre;
    return int'(fine[sidx(m, v, u)]);
  endfunction

  static function longint unsigned isqrt(longint unsigned value);
    longint unsigned root = 0;
    longint unsigned bit_ = 64'd1 << 62;
    while (bit_ > value) bit_ >>= 2;
    while (bit_ != 0) begin
      if (value >= root + bit_) begin
        value -= root + bit_;
        root = (root >> 1) + bit_;
      end else begin
        root >>= 1;
      end
      bit_ >>= 2;
    end
    return root;
  endfunction

  static function int unsigned expand8(byte unsigned c8);
    return (int'(c8) << 4) | (int'(c8) >> 4);
  endfunction

  static function int unsigned mul12(int unsigned a, int unsigned b);
    return (a * b + 2048) >> 12;
  endfunction

  function int unsigned window(int signed s);
    longint signed value;
    value = ((longint'(s) - longint'(desc.win_lo)) * longint'(desc.win_scale)) >>> desc.win_shift;
    if (value < 0) return 0;
    if (value > 4095) return 4095;
    return int'(value);
  endfunction

  // Cube-map face and coordinates of a gradient in object axes
  static function void cube_index(longint signed g[3], output int face, output int qa,
                                  output int qb);
    longint signed mag[3];
    int axis, a, b;
    for (int k = 0; k < 3; k++) mag[k] = (g[k] < 0) ? -g[k] : g[k];
    if (mag[0] == 0 && mag[1] == 0 && mag[2] == 0) begin
      face = 4;
      qa   = 512;
      qb   = 512;
      return;
    end
    if (mag[2] >= mag[0] && mag[2] >= mag[1]) axis = 2;
    else if (mag[1] >= mag[0]) axis = 1;
    else axis = 0;
    face = 2 * axis + ((g[axis] < 0) ? 1 : 0);
    a = (axis + 1) % 3;
    b = (axis + 2) % 3;
    qa = int'(((g[a] + mag[axis]) * 512) / mag[axis]);
    qb = int'(((g[b] + mag[axis]) * 512) / mag[axis]);
  endfunction

  function void reflectance(int face, int qa, int qb, output int unsigned id,
                            output int unsigned is);
    int ia = (qa >> 6 > 15) ? 15 : qa >> 6;
    int ib = (qb >> 6 > 15) ? 15 : qb >> 6;
    int fa = qa - 64 * ia;
    int fb = qb - 64 * ib;
    bit [23:0] e00 = lut.refl[face*289+ia*17+ib];
    bit [23:0] e10 = lut.refl[face*289+(ia+1)*17+ib];
    bit [23:0] e01 = lut.refl[face*289+ia*17+ib+1];
    bit [23:0] e11 = lut.refl[face*289+(ia+1)*17+ib+1];
    if (lut.refl_poison[face*289+ia*17+ib] || lut.refl_poison[face*289+(ia+1)*17+ib] ||
        lut.refl_poison[face*289+ia*17+ib+1] || lut.refl_poison[face*289+(ia+1)*17+ib+1])
      refl_poison_read = 1;
    id = ((e00[11:0] * (64 - fa) + e10[11:0] * fa) * (64 - fb) +
          (e01[11:0] * (64 - fa) + e11[11:0] * fa) * fb + 2048) >> 12;
    is = ((e00[23:12] * (64 - fa) + e10[23:12] * fa) * (64 - fb) +
          (e01[23:12] * (64 - fa) + e11[23:12] * fa) * fb + 2048) >> 12;
  endfunction

  // Crop and cut on the object-space position, Q.28
  function bit removed(longint signed pos[3]);
    bit kept = 1;
    longint signed distance;
    if (desc.crop != CROP_OFF) begin
      for (int k = 0; k < 3; k++)
      if (pos[k] < (longint'(desc.crop_lo[k]) <<< 24) ||
            pos[k] > (longint'(desc.crop_hi[k]) <<< 24))
        kept = 0;
      if (desc.crop == CROP_INSIDE && !kept) return 1;
      if (desc.crop == CROP_OUTSIDE && kept) return 1;
    end
    if (desc.cut != CUT_OFF) begin
      distance = longint'(desc.cut_a) * (pos[0] >>> 24) + longint'(desc.cut_b) * (pos[1] >>> 24) +
          longint'(desc.cut_c) * (pos[2] >>> 24);
      kept = (distance >= desc.cut_near) && (distance <= desc.cut_far);
      if (desc.cut == CUT_BETWEEN && !kept) return 1;
      if (desc.cut == CUT_OUTSIDE && kept) return 1;
    end
    return 0;
  endfunction

  // Composite one ray and return its pixel
  function bit [63:0] cast(int u, int v);
    int unsigned acc[4] = '{0, 0, 0, 0};
    int unsigned spec12[3];
    for (int k = 0; k < 3; k++) spec12[k] = expand8(desc.spec[k]);

    for (int m = 0; m < planes; m++) begin
      int i = sidx(m, v, u);
      int signed s, centre;
      longint signed gp[3], g[3], pos[3];
      longint signed x, y, wm;
      bit empty, poison;
      int unsigned index;

      if (!exists[i]) continue;
      centre = int'(fine[i]);
      s = centre >>> 8;
      x = (longint'(u) <<< POS_FRAC) + view.x0 + view.shear_offset(view.sx, m);
      y = (longint'(v) <<< POS_FRAC) + view.y0 + view.shear_offset(view.sy, m);
      wm = view.step_pos(m);

      // Skip on empty bricks, note poison
      footprint(int'(x >>> POS_FRAC), int'(y >>> POS_FRAC), int'(wm >>> POS_FRAC), empty, poison);
      if (empty) continue;

      // Remove by crop and cut
      pos[view.perm[0]] = x;
      pos[view.perm[1]] = y;
      pos[view.perm[2]] = (longint'(view.z_front) <<< POS_FRAC) + (view.dir_neg ? -wm : wm);
      if (removed(pos)) continue;

      // Stop at the opacity threshold
      if (desc.mode == MODE_COMPOSITE && (acc[3] >> 4) >= desc.threshold) continue;

      // Window the sample
      index = window(s);

      samples_taken++;
      taken[i] = 1;
      for (int bz = box_lo[2]; bz <= box_hi[2]; bz++)
      for (int by = box_lo[1]; by <= box_hi[1]; by++)
      for (int bx = box_lo[0]; bx <= box_hi[0]; bx++) brick_met[brick_index(bx, by, bz)] = 1;
      if (poison) begin
        poison_used = 1;
        samples_poisoned++;
      end

      if (desc.mode != MODE_COMPOSITE) begin
        int unsigned best = acc[0] >> 4;
        if (acc[3] == 0 || (desc.mode == MODE_MIP && index > best) ||
            (desc.mode == MODE_MINIP && index < best)) begin
          acc[0] = index << 4;
          acc[1] = index << 4;
          acc[2] = index << 4;
          acc[3] = ACC_ONE;
          changed[i] = 1;
        end
        continue;
      end

      // Gradient in plane axes from fine samples (Q.8), shear removed
      gp[0] = neighbour(m, v, u + 1, centre) - neighbour(m, v, u - 1, centre);
      gp[1] = neighbour(m, v + 1, u, centre) - neighbour(m, v - 1, u, centre);
      gp[2] = (neighbour(m + 1, v, u, centre) - neighbour(m - 1, v, u, centre)) * ss;
      gp[2] = gp[2] - ((view.sx * gp[0] + (64'sd1 <<< 23)) >>> 24) -
          ((view.sy * gp[1] + (64'sd1 <<< 23)) >>> 24);
      if (view.dir_neg) gp[2] = -gp[2];
      for (int k = 0; k < 3; k++) g[view.perm[k]] = gp[k];

      begin
        longint unsigned mag, whole[3];
        int unsigned gm_index, face, qa, qb, id, is, alpha, dg, f, sg, sp, lit[3], t, wa;
        bit [35:0] colour, gm;

        // Magnitude from components rounded to whole sample steps
        for (int k = 0; k < 3; k++) whole[k] = (((g[k] < 0) ? -g[k] : g[k]) + 128) >> 8;
        mag = isqrt(whole[0] * whole[0] + whole[1] * whole[1] + whole[2] * whole[2]);
        gm_index = ((mag >> desc.gm_shift) > 255) ? 255 : int'(mag >> desc.gm_shift);
        cube_index(g, face, qa, qb);
        refl_poison_read = 0;
        reflectance(face, qa, qb, id, is);
        if (refl_poison_read || lut.color_poison[index] || lut.gm_poison[gm_index]) begin
          poison_used = 1;
          lut_poison_used = 1;
        end

        // Classify and light
        colour = lut.color[index];
        gm = lut.gm[gm_index];
        alpha = mul12(colour[35:24], gm[35:24]);
        dg = mul12(id, gm[11:0]);
        f = desc.ke + mul12(desc.kd, dg);
        sg = mul12(is, gm[23:12]);
        sp = mul12(desc.ks, sg);
        for (int k = 0; k < 3; k++) begin
          int unsigned c12 = expand8(colour[8*k+:8]);
          lit[k] = mul12(f, c12) + mul12(sp, spec12[k]);
          if (lit[k] > 4095) lit[k] = 4095;
        end

        if (u == trace_u && v == trace_v)
          $display(
              "trace m %0d s %0d g %0d %0d %0d mag %0d face %0d q %0d %0d id %0d is %0d index %0d alpha %0d lit %0d %0d %0d acc %0d",
              m,
              s,
              g[0],
              g[1],
              g[2],
              mag,
              face,
              qa,
              qb,
              id,
              is,
              index,
              alpha,
              lit[0],
              lit[1],
              lit[2],
              acc[3]
          );

        // Blend front to back
        t  = ACC_ONE - acc[3];
        wa = mul12(t, alpha);
        for (int k = 0; k < 3; k++) acc[k] += mul12(wa, lit[k]);
        acc[3] += wa;
      end
    end
    return {16'(acc[3]), 16'(acc[2]), 16'(acc[1]), 16'(acc[0])};
  endfunction

  function void run(mvr_tb_mem mem, mvr_ref_desc job, mvr_ref_view setup, mvr_ref_lut_set set);
    desc = job;
    view = setup;
    lut  = set;
    for (int k = 0; k < 3; k++) n[k] = desc.n[k];
    ss = view.ss;
    planes = view.planes();
    bw = view.bw;
    bh = view.bh;
    poison_used = 0;
    lut_poison_used = 0;
    samples_taken = 0;
    samples_poisoned = 0;
    load_volume(mem);
    brick_met = new[nb[0] * nb[1] * nb[2]];
    sample_planes();
    taken = new[planes * bh * bw];
    changed = new[planes * bh * bw];
    pixel = new[bw * bh];
    for (int v = 0; v < bh; v++) for (int u = 0; u < bw; u++) pixel[v*bw+u] = cast(u, v);
  endfunction

  // CRC-32 of the base plane in raster order
  function bit [31:0] crc();
    byte unsigned bytes[$];
    foreach (pixel[i]) for (int b = 0; b < 8; b++) bytes.push_back(pixel[i][8*b+:8]);
    return mvr_ref_crc::update(0, bytes);
  endfunction
endclass
