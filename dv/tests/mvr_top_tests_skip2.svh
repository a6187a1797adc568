// Skipping gains and early strip stops

    // Copy a job onto its own volume and bitmap, so that the fetch scoreboard can tell its
    // reads from those of the job it was copied from
    function mvr_ref_desc own_copy(mvr_ref_desc base, bit skip_en, bit term_skip);
      mvr_ref_desc d = on_view(base, base.m);
      longint unsigned map_bytes = (base.bitmap_bytes() + 15) / 16 * 16;
      d.vol_base = env.mem.alloc(base.volume_bytes(), 128);
      for (longint unsigned a = 0; a < base.volume_bytes(); a += 16)
        env.mem.put_beat(d.vol_base + a, env.mem.rd_beat(base.vol_base + a));
      d.map_base = env.mem.alloc(map_bytes, 16);
      for (longint unsigned a = 0; a < map_bytes; a += 16)
        env.mem.put_beat(d.map_base + a, env.mem.rd_beat(base.map_base + a));
      d.skip_en = skip_en;
      d.term_skip = term_skip;
      return d;
    endfunction

    // Zero volume holding one ball, with the bitmap set where a voxel is not zero and
    // dilated by one brick. Fails when the ball's bricks are not a minority.
    function mvr_ref_desc ball_job(int unsigned nx, int unsigned ny, int unsigned nz,
                                   real radius, int signed m[3][4], bit [7:0] lut_set);
      mvr_ref_desc  d = env.make_job("point", nx, ny, nz, FMT_U12, MODE_COMPOSITE, 0, m, lut_set, 1);
      mvr_tb_volume vol = new(nx, ny, nz, FMT_U12);
      real centre[3] = '{0.45 * nx, 0.55 * ny, 0.5 * nz};
      int total = vol.bricks(0) * vol.bricks(1) * vol.bricks(2);
      int set = 0;
      vol.constant(0);
      for (int z = 0; z < nz; z++)
        for (int y = 0; y < ny; y++)
          for (int x = 0; x < nx; x++) begin
            real distance = $sqrt((x - centre[0]) ** 2 + (y - centre[1]) ** 2 + (z - centre[2]) ** 2);
            if (distance < radius)
              vol.value[vol.index(x, y, z)] = vol.quantise(0.35 + 0.6 * (radius - distance) / radius);
          end
      vol.write(env.mem, d.vol_base, env.seed + nx);
      vol.write_bitmap(env.mem, d.map_base, 16'h0100);
      for (int b = 0; b < total; b++)
        if (env.mem.rd8(d.map_base + b / 8) & (8'h1 << (b % 8))) set++;
      $display("[%s] %0dx%0dx%0d volume, ball of radius %0.1f, %0d of %0d bricks set in the bitmap",
               env.test_name, nx, ny, nz, radius, set, total);
      if (2 * set >= total)
        env.fail("ball", $sformatf("%0d of %0d bricks set, not a minority", set, total));
      return d;
    endfunction

    // Load a LUT set with a tiny job, so that the measured jobs find it loaded
    task warm_lut(bit [7:0] lut_set);
      int signed m[3][4];
      mvr_tb_views::oblique(10.0, 10.0, m);
      env.submit(env.make_job("noise", 8, 8, 8, FMT_U12, MODE_COMPOSITE, 0, m, lut_set));
      run_jobs();
    endtask

    // Run one job alone; returns its prediction, record cycles, brick and bitmap reads, and
    // the range of its requests in the voxel ports' logs
    task run_alone(mvr_ref_desc d, output mvr_ref_result predicted, output longint unsigned cycles,
                   output int unsigned bricks, output int unsigned map_reads,
                   output int log_first[2], output int log_end[2]);
      env.submit(d);
      predicted = env.expected[$];
      foreach (log_first[p]) log_first[p] = env.vox[p].ar_log_addr.size();
      run_jobs();
      foreach (log_end[p]) log_end[p] = env.vox[p].ar_log_addr.size();
      cycles = 0;
      bricks = 0;
      map_reads = 0;
      if (env.loopback) return;
      cycles = record_of(d.job_id).cycles;
      if (env.fetch_of.exists(d.job_id)) bricks = env.fetch_of[d.job_id].reads;
      else env.fail($sformatf("job %04h", d.job_id), "no fetch count");
      for (int i = log_first[0]; i < log_end[0]; i++)
        if (env.vox[0].ar_log_addr[i] >= d.map_base &&
            env.vox[0].ar_log_addr[i] < d.map_base + d.bitmap_bytes())
          map_reads++;
    endtask

    // Sparse ball at an oblique view without skipping, with skip_en, and with term_skip too
    task skip_sparse();
      int signed m[3][4];
      mvr_ref_desc base, jobs[3];
      string names[3] = '{"skipping off", "skip_en", "skip_en and term_skip"};
      longint unsigned cycles[3];
      int unsigned bricks[3], map_reads[3];
      int first[2], last[2];
      mvr_ref_result predicted[3];
      bit [31:0] crc[3];
      smooth_lut(8'h75, 4095);
      warm_lut(8'h75);

      // Build the ball and its three jobs
      mvr_tb_views::oblique(32.0, -24.0, m);
      base = ball_job(44, 36, 32, 9.0, m, 8'h75);
      base.threshold = 12'd3000;
      foreach (jobs[i]) jobs[i] = own_copy(base, i > 0, i == 2);

      // Run them one at a time
      foreach (jobs[i]) begin
        run_alone(jobs[i], predicted[i], cycles[i], bricks[i], map_reads[i], first, last);
        crc[i] = env.loopback ? 0 : record_of(jobs[i].job_id).crc;
      end
      if (predicted[1].crc != predicted[0].crc || predicted[2].crc != predicted[0].crc)
        env.fail("ball", "the model's images differ with skipping, so the bitmap is wrong");
      if (env.loopback) return;

      // Compare against the job without skipping
      foreach (jobs[i])
        $display("[%s] %s: %0d cycles, %0d brick reads, %0d bitmap reads, crc %08h",
                 env.test_name, names[i], cycles[i], bricks[i], map_reads[i], crc[i]);
      for (int i = 1; i < 3; i++) begin
        if (crc[i] != crc[0])
          env.fail(names[i], $sformatf("crc %08h, the job without skipping %08h", crc[i], crc[0]));
        if (bricks[i] >= bricks[0])
          env.fail(names[i], $sformatf("%0d brick reads, no fewer than the %0d without skipping",
                                       bricks[i], bricks[0]));
        if (cycles[i] >= cycles[0])
          env.fail(names[i], $sformatf("%0d cycles, no fewer than the %0d without skipping",
                                       cycles[i], cycles[0]));
      end
      if (bricks[2] >= bricks[1])
        $display("[%s] term_skip removed no brick read beyond skip_en (%0d against %0d)",
                 env.test_name, bricks[2], bricks[1]);
    endtask

    // True when opacity skipping can never drop the brick in the strip: its beams and rays
    // on a plane of its layer, limited to the strip, are empty or hold a ray that never
    // turns opaque. The planes of the block widen the ranges, so any block would keep it.
    function bit never_skipped(mvr_ref_result r, mvr_tb_fetch_job tracker, int strip,
                               int brick[3]);
      mvr_ref_view view = r.view;
      longint signed one = 64'sd1 <<< POS_FRAC;
      int slice = 4 * brick[view.perm[2]] + 1;
      int step, plane, u_lo, u_hi, v_lo, v_hi;
      longint signed fx, fy;
      if (slice > int'(view.p[2]) - 1) slice = view.p[2] - 1;
      step = view.dir_neg ? int'(view.p[2]) - 1 - slice : slice;
      plane = view.ss * step + view.ss / 2;
      fx = (view.x0 + view.shear_offset(view.sx, plane)) >>> POS_FRAC;
      fy = (view.y0 + view.shear_offset(view.sy, plane)) >>> POS_FRAC;
      u_lo = 4 * brick[view.perm[0]] - 2 - int'(fx);
      u_hi = 4 * brick[view.perm[0]] + 4 - int'(fx);
      v_lo = 4 * brick[view.perm[1]] - 2 - int'(fy);
      v_hi = 4 * brick[view.perm[1]] + 4 - int'(fy);
      if (u_lo < strip * tracker.strip_w) u_lo = strip * tracker.strip_w;
      if (u_hi > strip * tracker.strip_w + tracker.strip_w - 1) u_hi = strip * tracker.strip_w + tracker.strip_w - 1;
      if (v_lo < 0) v_lo = 0;
      if (v_hi > int'(r.bh) - 1) v_hi = r.bh - 1;
      if (u_lo > u_hi || v_lo > v_hi) return 1;
      for (int v = v_lo; v <= v_hi; v++)
        for (int u = u_lo; u <= u_hi && u < int'(r.bw); u++)
          if (r.pixel[v*r.bw+u][63:52] < r.desc.threshold) return 1;
      return 0;
    endfunction

    // Bricks of one run that only one strip reaches, by strip, as brick indices
    function void own_reads(mvr_tb_fetch_job tracker, int log_first[2], int log_end[2],
                            ref int reads[int][int]);
      foreach (env.vox[p])
        for (int i = log_first[p]; i < log_end[p]; i++) begin
          longint unsigned addr = env.vox[p].ar_log_addr[i];
          int brick[3];
          int owner = -1, reach = 0;
          if (!tracker.holds(addr) || !tracker.brick_of(addr, brick)) continue;
          for (int s = 0; s < tracker.strips; s++)
            if (tracker.meets[tracker.meets_index(s, brick[tracker.view.perm[0]],
                                                  brick[tracker.view.perm[2]])]) begin
              owner = s;
              reach++;
            end
          if (reach == 1)
            reads[owner][brick[0] + tracker.brick_count[0] * (brick[1] + tracker.brick_count[1] * brick[2])]++;
        end
    endfunction

    // Strips stopped early so far, from STOP_COUNT (offset 0x084)
    task read_stop_count(string label, output bit [31:0] count);
      bit slverr;
      env.host.read(12'h084, count, slverr);
      if (slverr) env.fail(label, "STOP_COUNT read answered pslverr");
    endtask

    // Opaque phantom at an oblique view with and without term_skip, tiled when MAX_DIM is
    // small. The traffic search for stopped strips is printed only, because a strip can
    // stop after its last bricks were read.
    task strip_stop();
      int signed m[3][4];
      mvr_ref_desc base, on, off;
      mvr_ref_result predicted, predicted_off;
      mvr_tb_fetch_job tracker;
      longint unsigned cycles_on, cycles_off;
      int unsigned bricks_on, bricks_off, map_on, map_off;
      int first_on[2], end_on[2], first_off[2], end_off[2];
      int reads_on[int][int], reads_off[int][int];
      bit [31:0] count_start, count_on, count_off;
      int stops, left_out = 0, witnesses = 0;
      bit tiled = env.cfg.max_dim < 40;
      string per_strip = "";
      smooth_lut(8'h75, 4095);
      warm_lut(8'h75);

      // Dense noise that turns most rays opaque within a few slices
      mvr_tb_views::oblique(24.0, 16.0, m);
      base = env.make_job("noise", 40, 20, tiled ? 40 : 28, FMT_U12, MODE_COMPOSITE, 0, m, 8'h75);
      base.threshold = 12'd1500;
      base.supervolume = tiled;
      on = own_copy(base, 0, 1);
      off = own_copy(base, 0, 0);
      if (!env.loopback) read_stop_count("strip stop", count_start);
      run_alone(on, predicted, cycles_on, bricks_on, map_on, first_on, end_on);
      if (!env.loopback) read_stop_count("strip stop", count_on);
      run_alone(off, predicted_off, cycles_off, bricks_off, map_off, first_off, end_off);
      if (env.loopback) return;
      read_stop_count("strip stop", count_off);
      stops = int'(count_on - count_start);

      // Strips whose traffic shows a stop
      tracker = env.fetch_of[off.job_id];
      if (!tiled) begin
        own_reads(env.fetch_of[on.job_id], first_on, end_on, reads_on);
        own_reads(tracker, first_off, end_off, reads_off);
      end
      for (int s = 0; s < tracker.strips && !tiled; s++) begin
        int kept = 0, missing = 0;
        int own[int];
        if (reads_off.exists(s)) own = reads_off[s];
        foreach (own[b]) begin
          int brick[3];
          brick[0] = b % tracker.brick_count[0];
          brick[1] = (b / tracker.brick_count[0]) % tracker.brick_count[1];
          brick[2] = b / (tracker.brick_count[0] * tracker.brick_count[1]);
          if (!never_skipped(predicted, tracker, s, brick)) continue;
          kept++;
          if (!reads_on.exists(s) || !reads_on[s].exists(b)) missing++;
        end
        witnesses += kept;
        if (missing != 0) left_out++;
        per_strip = {per_strip, $sformatf(" %0d/%0d", missing, kept)};
      end
      $display("[%s] bricks that only a stop can leave out, left out/read without term_skip, per strip:%s",
               env.test_name, per_strip);
      $display("[%s] STOP_COUNT %0d of %0d %s with term_skip, %0d without; traffic shows %0d strips stopped",
               env.test_name, stops, tracker.passes, tiled ? "subvolume strips" : "strips",
               int'(count_off - count_on), left_out);
      $display("[%s] %0d cycles with term_skip against %0d without (%0d saved), %0d brick reads against %0d",
               env.test_name, cycles_on, cycles_off, longint'(cycles_off) - longint'(cycles_on),
               bricks_on, bricks_off);

      // Stops counted, none without term_skip, no cycles lost, one image
      if (record_of(on.job_id).crc != record_of(off.job_id).crc)
        env.fail("strip stop", $sformatf("crc %08h with term_skip, %08h without",
                                         record_of(on.job_id).crc, record_of(off.job_id).crc));
      if (stops == 0) env.fail("strip stop", "no strip stopped early (STOP_COUNT did not move)");
      if (stops > tracker.passes)
        env.fail("strip stop", $sformatf("STOP_COUNT moved by %0d for a job of %0d strips", stops,
                                         tracker.passes));
      if (count_off != count_on)
        env.fail("strip stop", $sformatf("STOP_COUNT moved by %0d for the job without term_skip",
                                         int'(count_off - count_on)));
      if (witnesses == 0 && !tiled)
        env.fail("strip stop", "no strip reads a brick that only a stop can leave out, so the case is weak");
      if (cycles_on > cycles_off)
        env.fail("strip stop", $sformatf("%0d cycles with term_skip, more than the %0d without it",
                                         cycles_on, cycles_off));
    endtask
