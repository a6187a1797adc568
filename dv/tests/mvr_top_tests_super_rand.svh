// Random supervolume jobs and strict partial-result traffic

    localparam int STRIP_EMPTY = 0;
    localparam int STRIP_LOADS = 1;
    localparam int STRIP_OPEN = 2;

    // Uniform real in [0, 1)
    function real unit(mvr_tb_rng rng);
      return rng.below(1 << 20) / 1048576.0;
    endfunction

    function void normalize(inout real v[3]);
      real length = $sqrt(v[0] * v[0] + v[1] * v[1] + v[2] * v[2]);
      foreach (v[k]) v[k] = v[k] / length;
    endfunction

    function void cross_product(input real a[3], input real b[3], output real c[3]);
      c[0] = a[1] * b[2] - a[2] * b[1];
      c[1] = a[2] * b[0] - a[0] * b[2];
      c[2] = a[0] * b[1] - a[1] * b[0];
    endfunction

    // Rows of a view along d, rolled about it; row 0 cross row 1 points along d
    function void view_along(real d[3], real roll, output int signed m[3][4]);
      real side[3], up[3], helper[3];
      normalize(d);
      if (d[0] < 0.6 && d[0] > -0.6) helper = '{1.0, 0.0, 0.0};
      else helper = '{0.0, 1.0, 0.0};
      cross_product(helper, d, side);
      normalize(side);
      cross_product(d, side, up);
      for (int k = 0; k < 3; k++) begin
        m[0][k] = mvr_tb_views::fixed($cos(roll) * side[k] + $sin(roll) * up[k]);
        m[1][k] = mvr_tb_views::fixed(-$sin(roll) * side[k] + $cos(roll) * up[k]);
        m[2][k] = mvr_tb_views::fixed(d[k]);
      end
      for (int r = 0; r < 3; r++) m[r][3] = mvr_tb_views::fixed(4.5 * (r + 1));
    endfunction

    // Exactly 45 degrees in y: row 0 lies along e_i - s * e_j, so that the view direction,
    // the cross product of rows 0 and 1, has |d_i| = |d_j| whatever row 1 rounds to. Axes
    // (Y, Z) give slice axis Z and (X, Y) slice axis Y, both by the tie rule.
    function void view_diagonal(int family, int s, int facing, real tilt,
                                output int signed m[3][4]);
      real d[3], side[3], up[3];
      int i = family ? 0 : 1;
      int j = family ? 1 : 2;
      side = '{0.0, 0.0, 0.0};
      side[i] = 0.70710678;
      side[j] = -s * 0.70710678;
      if (family) d = '{s * 1.0, 1.0, tilt};
      else d = '{tilt, s * 1.0, 1.0};
      foreach (d[k]) d[k] = facing * d[k];
      normalize(d);
      cross_product(d, side, up);
      foreach (m[r, c]) m[r][c] = 0;
      m[0][i] = 46341;
      m[0][j] = -s * 46341;
      for (int k = 0; k < 3; k++) begin
        m[1][k] = mvr_tb_views::fixed(up[k]);
        m[2][k] = mvr_tb_views::fixed(d[k]);
      end
      for (int r = 0; r < 3; r++) m[r][3] = mvr_tb_views::fixed(3.5 * (r + 1));
    endfunction

    // Size with the given number of tiles, off the brick grid; third tiles stay thin
    function int unsigned rand_size(mvr_tb_rng rng, int tiles);
      int unsigned dim = env.cfg.max_dim;
      int unsigned size;
      do begin
        case (tiles)
          1: size = 5 + rng.below(dim - 5);
          2: size = dim + 1 + rng.below(dim / 2 + 4);
          default: size = 2 * dim + 1 + rng.below(10);
        endcase
      end while (size % 4 == 0);
      return size;
    endfunction

    // Face of a crop slab or point of a cut plane on a tile seam, in voxels
    function int seam_of(mvr_tb_rng rng, int unsigned n);
      int tiles = (n + env.cfg.max_dim - 1) / env.cfg.max_dim;
      if (tiles < 2) return int'(n / 2);
      return env.cfg.max_dim * (1 + int'(rng.below(tiles - 1)));
    endfunction

    // Empty a box of whole tiles, with or without the apron bricks around it, and mark its
    // bricks empty in the bitmap. The bitmap is not dilated into the box, so that every
    // subvolume inside it has no block to render.
    function void empty_tiles(mvr_tb_rng rng, mvr_ref_desc d, string phantom, bit apron);
      mvr_tb_volume vol = new(d.n[0], d.n[1], d.n[2], d.format);
      int dim = env.cfg.max_dim;
      int lo[3], hi[3];
      int single;
      case (phantom)
        "sphere": vol.sphere();
        "ramp": vol.ramp();
        default: vol.noise(env.seed * 131 + d.n[0]);
      endcase

      // Pick one tile or all of them along each axis, one tile along at least one axis
      do single = rng.below(3); while (d.n[single] <= dim);
      foreach (lo[k]) begin
        int tiles = (d.n[k] + dim - 1) / dim;
        if (tiles > 1 && (k == single || rng.below(3) != 0)) begin
          int t = rng.below(tiles);
          lo[k] = t * dim;
          hi[k] = ((t + 1) * dim < d.n[k]) ? (t + 1) * dim : d.n[k];
        end else begin
          lo[k] = 0;
          hi[k] = d.n[k];
        end
        if (apron) begin
          lo[k] = (lo[k] >= 4) ? lo[k] - 4 : 0;
          hi[k] = (hi[k] + 4 <= d.n[k]) ? hi[k] + 4 : d.n[k];
        end
      end
      $display("[%s] empty box x %0d..%0d, y %0d..%0d, z %0d..%0d%s", env.test_name, lo[0],
               hi[0] - 1, lo[1], hi[1] - 1, lo[2], hi[2] - 1, apron ? ", apron included" : "");

      // Clear the voxels, write the volume and its bitmap, then clear the box's bricks
      for (int z = lo[2]; z < hi[2]; z++)
        for (int y = lo[1]; y < hi[1]; y++)
          for (int x = lo[0]; x < hi[0]; x++) vol.value[vol.index(x, y, z)] = 0;
      vol.write(env.mem, d.vol_base, env.seed + d.n[1]);
      vol.write_bitmap(env.mem, d.map_base, 16'h2000);
      if (!apron) return;
      for (int bz = lo[2] / 4; bz <= (hi[2] - 1) / 4; bz++)
        for (int by = lo[1] / 4; by <= (hi[1] - 1) / 4; by++)
          for (int bx = lo[0] / 4; bx <= (hi[0] - 1) / 4; bx++) begin
            int b = bx + vol.bricks(0) * (by + vol.bricks(1) * bz);
            env.mem.wr8(d.map_base + b / 8, env.mem.rd8(d.map_base + b / 8) & ~(8'h1 << (b % 8)));
          end
    endfunction

    // Give a job that the model rejects a LUT set of its own, so that no other job's LUT
    // reads count against it
    function void own_lut_if_rejected(mvr_ref_desc d, int index);
      mvr_ref_result check = new();
      check.desc = d;
      check.view = new();
      check.view.compute(d);
      env.model.check(check, 0, 1);
      if (check.status == ST_OK) return;
      d.lut_set = 8'h50 + 8'(index);
      d.lut_base = env.lut_image(d.lut_set);
    endfunction

    // One random job of a seed
    function mvr_ref_desc rand_job(mvr_tb_rng rng, int index);
      string phantoms[3] = '{"sphere", "noise", "ramp"};
      string modes[3] = '{"composite", "MIP", "MinIP"};
      string kinds[4] = '{"oblique", "axis", "45 degrees in y", "near 45 degrees in y"};
      int signed m[3][4];
      int tiles[3];
      int kind, ss_log2, budget;
      int unsigned n[3];
      bit [1:0] mode, format;
      string phantom;
      mvr_ref_desc d;
      mvr_ref_view view = new();
      bit [7:0] lut_set;
      bit view_ok, skip_en, term_skip, ring_filler;
      int family;

      // View kind first. Two in three views at or near 45 degrees get two tiles or more
      // along their y and z axes, which is where a strip of full tiles can overflow the
      // accumulator ring.
      kind = rng.below(20);
      kind = (kind < 9) ? 0 : (kind < 12) ? 1 : (kind < 16) ? 2 : 3;
      ss_log2 = (kind >= 2) ? 1 + rng.below(2) : rng.below(3);
      if (kind >= 2 && rng.below(5) == 0) ss_log2 = 0;
      family = rng.below(2);
      ring_filler = kind >= 2 && rng.below(3) != 0;

      // Mode and skipping before the sizes. Opacity skipping together with empty-brick
      // skipping runs at about a tenth of the usual rate, so it gets a smaller budget.
      mode = (rng.below(2) == 0) ? MODE_COMPOSITE : (rng.below(2) ? MODE_MIP : MODE_MINIP);
      skip_en = rng.below(2) == 0;
      term_skip = mode == MODE_COMPOSITE && rng.below(3) == 0;
      budget = (skip_en && term_skip) ? 30_000 : 100_000;

      // Tiles and sizes, within the sample budget of one job
      do begin
        foreach (tiles[k]) tiles[k] = 1 + rng.below(3);
        if (tiles[0] * tiles[1] * tiles[2] == 1) tiles[rng.below(3)] = 2;
        foreach (n[k]) n[k] = rand_size(rng, tiles[k]);
      end while ((1 << ss_log2) * n[0] * n[1] * n[2] > budget ||
                 (ring_filler && (tiles[1 - family] < 2 || tiles[2 - family] < 2)));

      do begin
        int s = rng.below(2) ? 1 : -1;
        int facing = rng.below(2) ? 1 : -1;
        real tilt = 1.8 * unit(rng) - 0.9;
        real d_dir[3];
        case (kind)
          0: begin
            real z = 2.0 * unit(rng) - 1.0;
            real phi = 6.2831853 * unit(rng);
            d_dir = '{$sqrt(1.0 - z * z) * $cos(phi), $sqrt(1.0 - z * z) * $sin(phi), z};
            view_along(d_dir, 6.2831853 * unit(rng), m);
          end
          1: mvr_tb_views::axis(rng.below(3), s, m);
          2: view_diagonal(family, s, facing, tilt, m);
          default: begin
            real near = 1.0 - (0.05 + 0.9 * unit(rng)) / env.cfg.max_dim;
            if (family) d_dir = '{s * near, 1.0, tilt};
            else d_dir = '{tilt, s * near, 1.0};
            foreach (d_dir[k]) d_dir[k] = facing * d_dir[k];
            view_along(d_dir, 0.0, m);
          end
        endcase
        d = new();
        d.m = m;
        d.n = n;
        d.ss_log2 = ss_log2;
        view.compute(d);
        view_ok = view.valid;
        if (kind == 2) view_ok = view_ok && (view.sy == 64'sd1 << 24 || view.sy == -(64'sd1 << 24));
        if (kind == 3) begin
          longint signed magnitude = (view.sy < 0) ? -view.sy : view.sy;
          view_ok = view_ok && magnitude < (64'sd1 << 24) &&
              magnitude > (64'sd1 << 24) - (64'sd1 << 24) / env.cfg.max_dim;
        end
      end while (!view_ok);

      format = rng.below(3);
      phantom = phantoms[rng.below(3)];
      lut_set = (mode == MODE_COMPOSITE && rng.below(3) != 0) ? 8'h31 : 8'h01;
      d = super_job(phantom, n[0], n[1], n[2], format, mode, ss_log2, m, lut_set);
      own_lut_if_rejected(d, index);
      $display("[%s] draw %0d: %s view, sx %0.4f, sy %0.4f, slice axis %0d, SS %0d, %s, %s, %s",
               env.test_name, index, kinds[kind], view.sx / 16777216.0, view.sy / 16777216.0,
               view.major, 1 << ss_log2, modes[mode], (format == FMT_U8) ? "u8" :
               (format == FMT_U12) ? "u12" : "u16", phantom);

      // Crop slab with one face on a seam
      if (rng.below(4) == 0) begin
        int axis = rng.below(3);
        d.crop = rng.below(2) ? CROP_INSIDE : CROP_OUTSIDE;
        foreach (d.crop_lo[k]) begin
          d.crop_lo[k] = shortint'(int'(rng.below(d.n[k] * 5)) - 16);
          d.crop_hi[k] = shortint'(d.n[k] * 16 - rng.below(d.n[k] * 5));
        end
        if (rng.below(2)) d.crop_lo[axis] = shortint'(seam_of(rng, d.n[axis]) * 16 + int'(rng.below(40)) - 20);
        else d.crop_hi[axis] = shortint'(seam_of(rng, d.n[axis]) * 16 + int'(rng.below(40)) - 20);
        $display("[%s] draw %0d: crop %s, lo %0d %0d %0d, hi %0d %0d %0d (Q12.4)", env.test_name,
                 index, (d.crop == CROP_INSIDE) ? "inside" : "outside", d.crop_lo[0],
                 d.crop_lo[1], d.crop_lo[2], d.crop_hi[0], d.crop_hi[1], d.crop_hi[2]);
      end

      // Cut plane through a point on a seam
      if (rng.below(5) == 0) begin
        real normal[3], point[3], centre;
        int axis = rng.below(3);
        longint signed width = longint'(2 + rng.below(10)) <<< 18;
        normal = '{2.0 * unit(rng) - 1.0, 2.0 * unit(rng) - 1.0, 2.0 * unit(rng) - 1.0};
        normalize(normal);
        foreach (point[k]) point[k] = unit(rng) * d.n[k];
        point[axis] = seam_of(rng, d.n[axis]);
        d.cut = rng.below(2) ? CUT_BETWEEN : CUT_OUTSIDE;
        d.cut_a = shortint'(int'(normal[0] * 16384.0));
        d.cut_b = shortint'(int'(normal[1] * 16384.0));
        d.cut_c = shortint'(int'(normal[2] * 16384.0));
        centre = (d.cut_a * point[0] + d.cut_b * point[1] + d.cut_c * point[2]) * 16.0;
        d.cut_near = int'(longint'(centre) - width);
        d.cut_far = int'(longint'(centre) + width);
        $display("[%s] draw %0d: cut %s, normal %0d %0d %0d, D %0d..%0d (Q.18)", env.test_name,
                 index, (d.cut == CUT_BETWEEN) ? "between" : "outside", d.cut_a, d.cut_b, d.cut_c,
                 d.cut_near, d.cut_far);
      end

      // Empty bricks, skipping and opacity skipping
      d.skip_en = skip_en;
      d.term_skip = term_skip;
      if (skip_en && rng.below(4) != 0) empty_tiles(rng, d, phantom, rng.below(5) != 0);
      if (d.skip_en || d.term_skip)
        $display("[%s] draw %0d: skip_en %0d, term_skip %0d", env.test_name, index, d.skip_en,
                 d.term_skip);
      return d;
    endfunction

    // Draw the seed's jobs and run them two at a time, each pair with its own write-response
    // delay
    task super_rand();
      mvr_tb_rng rng = new(env.seed * 7919 + 3);
      int jobs = 4;
      int delays[4] = '{0, 40, 120, 250};
      for (int index = 0; index < jobs; index += 2) begin
        env.shr.b_delay_max = delays[rng.below(4)];
        $display("[%s] jobs %0d and %0d, write responses delayed up to %0d cycles",
                 env.test_name, index, index + 1, env.shr.b_delay_max);
        for (int i = index; i < index + 2 && i < jobs; i++) super_submit(rand_job(rng, i));
        super_run_strict();
      end
    endtask

    // Run the submitted jobs, then check the base-plane traffic of those that completed,
    // loosely and strictly
    task super_run_strict();
      run_jobs();
      foreach (super_checked[i]) begin
        super_traffic(super_checked[i]);
        super_strict(super_checked[i]);
      end
      super_checked.delete();
    endtask

    // super_empty's jobs, with the partial-result reads checked beat by beat, and once more
    // with opacity skipping
    task super_empty_strict();
      int signed m[3][4];
      mvr_ref_desc d;
      mvr_tb_views::axis(2, 1, m);
      super_submit(empty_tile_job(m, "noise"));
      mvr_tb_views::oblique(20.0, -15.0, m);
      super_submit(empty_tile_job(m, "sphere"));
      d = empty_tile_job(m, "sphere");
      d.term_skip = 1;
      super_submit(d);
      super_run_strict();
    endtask

    // Exactly 45 degrees in y at SS 4, where a strip of full tiles needs 65 ring rows: plain,
    // and with y 24 to 39 empty and skipped, which is the second short y tile (28 to 39)
    // with its apron row. The current rules reject both with ST_REJ_FIT; rules that render
    // them in short tiles get their loads checked strictly.
    task super_short_strict();
      int signed m[3][4];
      mvr_ref_desc d;
      mvr_tb_volume vol = new(9, 40, 34, FMT_U12);
      mvr_tb_views::diagonal(1, 1, m);
      d = super_job("sphere", 9, 40, 34, FMT_U12, MODE_COMPOSITE, 2, m);
      own_lut_if_rejected(d, 0);
      super_submit(d);

      // Empty the rows and clear their bricks in the bitmap
      d = super_job("noise", 9, 40, 34, FMT_U12, MODE_MIP, 2, m, 8'h01);
      d.skip_en = 1;
      vol.noise(env.seed * 131 + 9);
      for (int z = 0; z < 34; z++)
        for (int y = 24; y < 40; y++)
          for (int x = 0; x < 9; x++) vol.value[vol.index(x, y, z)] = 0;
      vol.write(env.mem, d.vol_base, env.seed + 40);
      vol.write_bitmap(env.mem, d.map_base, 16'h2000);
      for (int bz = 0; bz < vol.bricks(2); bz++)
        for (int by = 6; by < 10; by++)
          for (int bx = 0; bx < vol.bricks(0); bx++) begin
            int b = bx + vol.bricks(0) * (by + vol.bricks(1) * bz);
            env.mem.wr8(d.map_base + b / 8, env.mem.rd8(d.map_base + b / 8) & ~(8'h1 << (b % 8)));
          end
      own_lut_if_rejected(d, 1);
      super_submit(d);
      foreach (env.expected[i])
        $display("[%s] job %04h expected %s", env.test_name, env.expected[i].desc.job_id,
                 env.expected[i].allowed_text());
      super_run_strict();
    endtask

    function longint signed ceil_q28(longint signed value);
      return -((-value) >>> POS_FRAC);
    endfunction

    function int floor_div(int value, int divisor);
      return (value >= 0) ? value / divisor : -((-value + divisor - 1) / divisor);
    endfunction

    function bit brick_occupied(mvr_ref_desc d, int bx, int by, int bz);
      int b = bx + d.bricks(0) * (by + d.bricks(1) * bz);
      return env.mem.rd8(d.map_base + b / 8) >> (b % 8) & 1;
    endfunction

    // True when any brick of the box, given in the permuted axes, has its bitmap bit set
    function bit box_occupied(mvr_ref_desc d, mvr_ref_view view, int lo[3], int hi[3]);
      int obj[3];
      for (int bz = lo[2]; bz <= hi[2]; bz++)
        for (int by = lo[1]; by <= hi[1]; by++)
          for (int bx = lo[0]; bx <= hi[0]; bx++) begin
            obj[view.perm[0]] = bx;
            obj[view.perm[1]] = by;
            obj[view.perm[2]] = bz;
            if (brick_occupied(d, obj[0], obj[1], obj[2])) return 1;
          end
      return 0;
    endfunction

    // Does the strip own a sample whose cell lies in an occupied brick? The cell of an owned
    // sample is always walked, so such a strip has a block that is not skipped.
    function bit owns_occupied(mvr_ref_desc d, mvr_ref_view view, int first[3], int last[3],
                               int m_lo, int m_hi, int ray_first, int ray_last);
      longint signed one = 64'sd1 << POS_FRAC;
      longint signed half = one >>> 1;
      for (int m = m_lo; m <= m_hi; m++) begin
        longint signed fx = view.x0 + view.shear_offset(view.sx, m);
        longint signed fy = view.y0 + view.shear_offset(view.sy, m);
        longint signed u_a, u_b, v_a, v_b;
        int lo[3], hi[3], step;

        // Rays of the strip and rows that hold a sample on this plane
        u_a = ceil_q28(-half - fx);
        u_b = ceil_q28((longint'(view.p[0]) <<< POS_FRAC) - half - fx) - 1;
        if (u_a < ray_first) u_a = ray_first;
        if (u_b > ray_last) u_b = ray_last;
        v_a = ceil_q28(-half - fy);
        v_b = ceil_q28((longint'(view.p[1]) <<< POS_FRAC) - half - fy) - 1;
        if (u_a > u_b || v_a > v_b) continue;

        // Their cells within the tile, cell -1 counted as cell 0
        lo[0] = int'((u_a * one + fx) >>> POS_FRAC);
        hi[0] = int'((u_b * one + fx) >>> POS_FRAC);
        lo[1] = int'((v_a * one + fy) >>> POS_FRAC);
        hi[1] = int'((v_b * one + fy) >>> POS_FRAC);
        for (int k = 0; k < 2; k++) begin
          if (lo[k] < first[k]) lo[k] = first[k];
          if (hi[k] > last[k]) hi[k] = last[k];
          if (lo[k] < 0) lo[k] = 0;
          if (hi[k] < 0) hi[k] = 0;
        end
        if (lo[0] > hi[0] || lo[1] > hi[1]) continue;
        step = int'(view.step_pos(m) >>> POS_FRAC);
        if (step < 0) step = 0;
        lo[2] = view.object_slice(step) / 4;
        hi[2] = lo[2];
        for (int k = 0; k < 2; k++) begin
          lo[k] = lo[k] / 4;
          hi[k] = hi[k] / 4;
        end
        if (box_occupied(d, view, lo, hi)) return 1;
      end
      return 0;
    endfunction

    // Tile starts along x and y in cells and along z in steps from the front, each list
    // closed by the axis size. Short tiles start the y axis and a full front z tile one
    // brick early.
    function void tile_cuts(mvr_ref_view view, bit short_tiles, output int cuts[3][$]);
      int dim = env.cfg.max_dim;
      int first[3];
      first[0] = dim;
      first[1] = (short_tiles && view.p[1] > dim) ? dim - 4 : dim;
      first[2] = view.dir_neg ? (view.p[2] - 1) % dim + 1 : dim;
      if (short_tiles && view.p[2] > dim && first[2] == dim) first[2] = dim - 4;
      foreach (cuts[k]) begin
        cuts[k] = '{0};
        for (int c = first[k]; c < view.p[k]; c += dim) cuts[k].push_back(c);
        cuts[k].push_back(view.p[k]);
      end
    endfunction

    // Add the loads of every subvolume strip to the per-beat bounds. Returns 0 when a
    // strip needs more rows than the accumulator ring holds.
    function bit strip_loads(mvr_ref_desc d, mvr_ref_view view, bit short_tiles,
                             ref int least[], ref int most[], ref int bursts_least,
                             ref int bursts_most, ref int counts[3], output int widest);
      longint signed half = 64'sd1 << (POS_FRAC - 1);
      int width = env.cfg.strip_w;
      int beats = (view.bw + 1) / 2;
      int cuts[3][$];
      bit fits = 1;
      widest = 0;
      tile_cuts(view, short_tiles, cuts);

      for (int tz = 0; tz + 1 < cuts[2].size(); tz++) begin
        int step_first = cuts[2][tz];
        int step_end = cuts[2][tz+1];
        int slice_first, slice_last, m_lo, m_hi;
        longint signed fx_min, fx_max, fy_min, fy_max, f_a, f_b;
        slice_first = view.dir_neg ? view.p[2] - step_end : step_first;
        slice_last = view.dir_neg ? view.p[2] - 1 - step_first : step_end - 1;
        m_lo = (step_first > 0) ? view.ss * step_first + view.ss / 2 : 0;
        m_hi = (step_end < view.p[2]) ? view.ss * step_end + view.ss / 2 - 1 : view.planes() - 1;
        f_a = view.x0 + view.shear_offset(view.sx, m_lo);
        f_b = view.x0 + view.shear_offset(view.sx, m_hi);
        fx_min = (f_a < f_b) ? f_a : f_b;
        fx_max = (f_a < f_b) ? f_b : f_a;
        f_a = view.y0 + view.shear_offset(view.sy, m_lo);
        f_b = view.y0 + view.shear_offset(view.sy, m_hi);
        fy_min = (f_a < f_b) ? f_a : f_b;
        fy_max = (f_a < f_b) ? f_b : f_a;

        for (int ty = 0; ty + 1 < cuts[1].size(); ty++)
          for (int tx = 0; tx + 1 < cuts[0].size(); tx++) begin
            int first[3], last[3], lo[3], hi[3];
            longint signed x_lo, x_hi, y_lo, y_hi;
            int u_lo, u_hi, v_first, v_last;
            bit empty;
            first = '{cuts[0][tx], cuts[1][ty], slice_first};
            last = '{cuts[0][tx+1] - 1, cuts[1][ty+1] - 1, slice_last};

            // Rays and rows the subvolume can reach
            x_lo = (tx == 0) ? -half : longint'(first[0]) <<< POS_FRAC;
            x_hi = (tx + 2 == cuts[0].size()) ? (longint'(view.p[0]) <<< POS_FRAC) - half :
                (longint'(last[0] + 1) <<< POS_FRAC);
            y_lo = (ty == 0) ? -half : longint'(first[1]) <<< POS_FRAC;
            y_hi = (ty + 2 == cuts[1].size()) ? (longint'(view.p[1]) <<< POS_FRAC) - half :
                (longint'(last[1] + 1) <<< POS_FRAC);
            u_lo = int'(ceil_q28(x_lo - fx_max));
            u_hi = int'(ceil_q28(x_hi - fx_min)) - 1;
            v_first = int'(ceil_q28(y_lo - fy_max));
            v_last = int'(ceil_q28(y_hi - fy_min)) - 1;
            if (v_last - v_first + 1 > widest) widest = v_last - v_first + 1;
            if (v_last - v_first + 1 > 2 * env.cfg.max_dim) fits = 0;
            if (u_lo < 0 || u_hi >= view.bw || v_first < 0 || v_last >= view.bh) begin
              env.fail($sformatf("job %04h", d.job_id), $sformatf(
                       "subvolume %0d,%0d,%0d: rays %0d..%0d, rows %0d..%0d outside the base plane",
                       tx, ty, tz, u_lo, u_hi, v_first, v_last));
              continue;
            end

            // Tile and apron bricks, one brick past the tile on each side
            for (int k = 0; k < 3; k++) begin
              lo[k] = first[k] / 4 - 1;
              hi[k] = last[k] / 4 + 1;
              if (lo[k] < 0) lo[k] = 0;
              if (hi[k] > (view.p[k] + 3) / 4 - 1) hi[k] = (view.p[k] + 3) / 4 - 1;
            end
            empty = d.skip_en && !box_occupied(d, view, lo, hi);

            for (int s = floor_div(u_lo, width); s <= floor_div(u_hi, width); s++) begin
              int ray_first = s * width;
              int ray_last = (s * width + width < view.bw) ? s * width + width - 1 : view.bw - 1;
              int kind;
              if (empty) kind = STRIP_EMPTY;
              else if (d.term_skip) kind = STRIP_OPEN;
              else if (!d.skip_en) kind = STRIP_LOADS;
              else if (owns_occupied(d, view, first, last, m_lo, m_hi, ray_first, ray_last))
                kind = STRIP_LOADS;
              else kind = STRIP_OPEN;
              counts[kind]++;
              if (kind == STRIP_EMPTY) continue;
              for (int v = v_first; v <= v_last; v++) begin
                longint unsigned row = d.bp_base + v * d.bp_pitch;
                int pages = ((row + 16 * (ray_first / 2)) >> 12 == (row + 16 * (ray_last / 2)) >> 12) ? 1 : 2;
                for (int b = ray_first / 2; b <= ray_last / 2; b++) begin
                  most[v*beats+b]++;
                  if (kind == STRIP_LOADS) least[v*beats+b]++;
                end
                bursts_most += pages;
                if (kind == STRIP_LOADS) bursts_least += pages;
              end
            end
          end
      end
      return fits;
    endfunction

    // Partial-result reads beat by beat against the tiling rules. A subvolume strip whose
    // tile and apron bricks are all empty reads nothing. A strip that owns a sample in an
    // occupied brick, or any strip without skip_en and term_skip, reads rows v_first to
    // v_last of its columns once. Any other strip reads all of them or none, because the
    // rules do not say which blocks it walks, nor whether a block skipped for opacity
    // counts as skipped.
    function void super_strict(mvr_ref_desc d);
      string job = $sformatf("job %04h", d.job_id);
      mvr_ref_view view = new();
      int beats, bad = 0, checked = 0;
      int least[], most[], reads[];
      int bursts = 0, bursts_least = 0, bursts_most = 0;
      int counts[3] = '{0, 0, 0};
      int widest;

      view.compute(d);
      beats = (view.bw + 1) / 2;
      least = new[beats * view.bh];
      most = new[beats * view.bh];
      reads = new[beats * view.bh];

      // Expected loads of every subvolume strip, with short tiles where full ones overflow
      // the accumulator ring
      if (!strip_loads(d, view, 0, least, most, bursts_least, bursts_most, counts, widest)) begin
        $display("[%s] job %04h: a strip needs %0d ring rows of %0d, tiles cut short",
                 env.test_name, d.job_id, widest, 2 * env.cfg.max_dim);
        least = new[beats * view.bh];
        most = new[beats * view.bh];
        bursts_least = 0;
        bursts_most = 0;
        counts = '{0, 0, 0};
        if (!strip_loads(d, view, 1, least, most, bursts_least, bursts_most, counts, widest))
          env.fail(job, $sformatf("a strip of short tiles needs %0d ring rows", widest));
      end

      // Partial-result reads per beat
      foreach (env.shr.ar_log_addr[i]) begin
        longint unsigned addr = env.shr.ar_log_addr[i];
        if (env.shr.ar_log_id[i] != 3) continue;
        if (addr + env.shr.ar_log_bytes[i] <= d.bp_base || addr >= d.bp_base + d.bp_size) continue;
        bursts++;
        for (longint unsigned a = addr; a < addr + env.shr.ar_log_bytes[i]; a += 16) begin
          longint unsigned row = (a - d.bp_base) / d.bp_pitch;
          longint unsigned beat = ((a - d.bp_base) % d.bp_pitch) / 16;
          if (a >= d.bp_base && row < view.bh && beat < beats) reads[row*beats+beat]++;
        end
      end

      foreach (reads[b]) begin
        if (least[b] == most[b]) checked++;
        if (reads[b] < least[b] || reads[b] > most[b]) begin
          if (bad == 0)
            env.fail(job, $sformatf(
                     "beat %0d of row %0d read %0d times, expected %0d%s", b % beats, b / beats,
                     reads[b], least[b], (most[b] != least[b]) ? $sformatf(" to %0d", most[b]) : ""));
          bad++;
        end
      end
      if (bursts < bursts_least || bursts > bursts_most)
        env.fail(job, $sformatf("%0d partial-result bursts, expected %0d%s", bursts, bursts_least,
                                (bursts_most != bursts_least) ? $sformatf(" to %0d", bursts_most) : ""));
      $display("[%s] job %04h strict traffic: subvolume strips %0d empty, %0d loading, %0d open; %0d of %0d beats exact, %0d bursts, %0d beats in error",
               env.test_name, d.job_id, counts[STRIP_EMPTY], counts[STRIP_LOADS], counts[STRIP_OPEN],
               checked, reads.size(), bursts, bad);
    endfunction
