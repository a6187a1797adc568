// Group dropping

    task drop_tests(string name);
      smooth_lut(8'h61, 4095);
      case (name)
        "drop_rows": drop_rows();
        "drop_modes": drop_modes();
        "drop_edges": drop_edges();
        "drop_super": drop_super();
        "drop_abort": drop_abort();
        default: env.fail("setup", $sformatf("unknown test %s", name));
      endcase
    endtask

    // Voxel level of one drop phantom at (x, y, z), from 0 to 1. Dense noise turns a ray
    // opaque within a few samples, and the faint noise never does at threshold 3000.
    function real drop_level(string kind, int x, int y, int z, int unsigned n[3], mvr_tb_rng rng);
      real dense = 0.3 + 0.7 * (rng.next() >> 16) / 65535.0;
      real faint = 0.170 + 0.010 * (rng.next() >> 16) / 65535.0;
      case (kind)
        // Opaque low rows, clear high rows
        "rows": return (y < int'(n[1]) * 3 / 5) ? dense : 0.0;

        // Block whose front face steps in depth, off the brick and group grid
        "edges":
          if (x >= 11 && x < 37 && y >= 5 && y < 23 && z >= 2 + ((x + 2 * y) / 3) % 7) return dense;
          else return faint;

        // Slab across the x seam and the z seam, and one across the y seam in the front z tile
        "seams":
          if ((x >= 22 && x < 42 && z >= 10) || (y >= 26 && y < 38 && z < 30)) return dense;
          else return faint;
        default: return 0.0;
      endcase
    endfunction

    // u12 job over a drop phantom, bitmap set everywhere
    function mvr_ref_desc drop_job(string kind, int unsigned nx, int unsigned ny, int unsigned nz,
                                   bit [1:0] mode, int ss_log2, int signed m[3][4]);
      mvr_ref_desc  d = env.make_job("point", nx, ny, nz, FMT_U12, mode, ss_log2, m, 8'h61);
      mvr_tb_volume vol = new(nx, ny, nz, FMT_U12);
      mvr_tb_rng    rng = new(env.seed * 613 + nx * 37 + ny * 11 + nz);
      mvr_ref_view  view = new();
      for (int z = 0; z < nz; z++)
        for (int y = 0; y < ny; y++)
          for (int x = 0; x < nx; x++)
            vol.value[vol.index(x, y, z)] = vol.quantise(drop_level(kind, x, y, z, vol.n, rng));
      vol.write(env.mem, d.vol_base, env.seed + nx);
      vol.write_bitmap(env.mem, d.map_base, 16'h0000);
      d.threshold = (kind == "rows") ? 12'd1500 : 12'd3000;
      view.compute(d);
      $display("[%s] %s phantom, %0dx%0dx%0d voxels, SS %0d, major axis %0d, sx %0.3f, sy %0.3f",
               env.test_name, kind, nx, ny, nz, 1 << ss_log2, view.major, view.sx / 16777216.0,
               view.sy / 16777216.0);
      return d;
    endfunction

    // Share of the job's samples that the model leaves out for opacity, with no crop, cut
    // or empty-brick skipping
    function real opaque_share(mvr_ref_result r);
      mvr_ref_render probe = new();
      longint unsigned all = longint'(1 << r.desc.ss_log2) * r.desc.n[0] * r.desc.n[1] * r.desc.n[2];
      probe.run(env.mem, r.desc, r.view, env.model.luts.current());
      return 1.0 - real'(probe.samples_taken) / real'(all);
    endfunction

    // Run a pair of jobs alone, with and without term_skip, and compare their records
    task drop_pair(string label, mvr_ref_desc base, output record_t on, output record_t off,
                   output int unsigned stops, output real share);
      mvr_ref_desc with_skip = own_copy(base, 0, 1);
      mvr_ref_desc without = own_copy(base, 0, 0);
      mvr_ref_result predicted;
      longint unsigned cycles;
      int unsigned bricks, map_reads;
      int first[2], last[2];
      bit [31:0] count_start, count_on, count_off;
      env.host.read_ok(REG_STOP_COUNT, count_start);
      run_alone(with_skip, predicted, cycles, bricks, map_reads, first, last);
      share = opaque_share(predicted);
      env.host.read_ok(REG_STOP_COUNT, count_on);
      run_alone(without, predicted, cycles, bricks, map_reads, first, last);
      env.host.read_ok(REG_STOP_COUNT, count_off);
      on = record_of(with_skip.job_id);
      off = record_of(without.job_id);
      stops = count_on - count_start;
      $display("[%s] %s: %0d cycles with term_skip, %0d without, crc %08h and %08h, %0d strips stopped, %0.1f%% of samples left out for opacity",
               env.test_name, label, on.cycles, off.cycles, on.crc, off.crc, stops, 100.0 * share);
      if (on.crc != off.crc)
        env.fail(label, $sformatf("crc %08h with term_skip, %08h without", on.crc, off.crc));
      if (count_off != count_on)
        env.fail(label, $sformatf("STOP_COUNT moved by %0d for the job without term_skip",
                                  count_off - count_on));
      for (int i = 0; i < 2; i++) begin
        record_t rec = i ? off : on;
        if (rec.corrected != 0 || rec.uncorrected != 0)
          env.fail(label, $sformatf("%s record counts %0d corrected and %0d uncorrected events, expected 0",
                                    i ? "the job without term_skip:" : "the job with term_skip:",
                                    rec.corrected, rec.uncorrected));
      end
    endtask

    // Low rows of every strip turn opaque within a few slices and the high rows stay clear,
    // so no strip stops but the groups inside the opaque rows can be left out. The issue
    // stage bounds a dense job, so the cycles must drop by at least a quarter of the share
    // of samples that opacity leaves out.
    task drop_rows();
      int signed m[3][4];
      record_t on, off;
      int unsigned stops;
      real share, saved;
      if (env.loopback) return;
      warm_lut(8'h61);
      mvr_tb_views::axis(2, 1, m);
      drop_pair("opaque rows", drop_job("rows", 72, 40, 36, MODE_COMPOSITE, 0, m), on, off,
                stops, share);
      saved = 1.0 - real'(on.cycles) / real'(off.cycles);
      $display("[%s] term_skip saves %0.1f%% of the cycles, at least %0.1f%% required",
               env.test_name, 100.0 * saved, 25.0 * share);
      if (stops != 0)
        env.fail("opaque rows", $sformatf("%0d strips stopped, so the case does not isolate group dropping", stops));
      if (share < 0.3)
        env.fail("opaque rows", "opacity leaves out under 30% of the samples, so the case is weak");
      if (on.cycles >= off.cycles)
        env.fail("opaque rows", $sformatf("%0d cycles with term_skip, no fewer than the %0d without",
                                          on.cycles, off.cycles));
      else if (saved < share / 4.0)
        env.fail("opaque rows", $sformatf("%0d cycles with term_skip against %0d, a saving under a quarter of the %0.1f%% of samples left out",
                                          on.cycles, off.cycles, 100.0 * share));
    endtask

    // MIP and MinIP over the opaque rows leave out no group, and a composite job at SS 4
    // with and without term_skip gives one image
    task drop_modes();
      int signed m[3][4];
      bit [1:0] modes[2] = '{MODE_MIP, MODE_MINIP};
      string names[2] = '{"MIP", "MinIP"};
      record_t on, off;
      int unsigned stops;
      real share;
      if (env.loopback) return;
      warm_lut(8'h61);
      mvr_tb_views::axis(2, 1, m);
      foreach (modes[i]) begin
        drop_pair(names[i], drop_job("rows", 72, 40, 36, modes[i], 0, m), on, off, stops, share);
        if (stops != 0) env.fail(names[i], $sformatf("%0d strips stopped early", stops));
        if (100 * on.cycles < 98 * off.cycles)
          env.fail(names[i], $sformatf("%0d cycles with term_skip, under 98%% of the %0d without",
                                       on.cycles, off.cycles));
      end
      mvr_tb_views::oblique(28.0, -17.0, m);
      drop_pair("composite at SS 4", drop_job("edges", 44, 28, 16, MODE_COMPOSITE, 2, m), on, off,
                stops, share);
    endtask

    // Flip one bit in every word of the gradient stores, so that a read of a word that the
    // job never wrote is counted as a corrected event
    task scribble_gradient_stores(output int words);
      words = 0;
      if (env.flipper == null) begin
        env.fail("scribble", "no RAM backdoor");
        return;
      end
      mvr_tb_ram_registry::link();
      for (int entry = 0; entry < env.flipper.count(); entry++)
        if (mvr_tb_ram::find(env.flipper.name(entry), "u_gradient") >= 0)
          for (int addr = 0; addr < env.flipper.depth(entry); addr++) begin
            env.flipper.flip(entry, addr, $urandom_range(env.flipper.width(entry) - 1, 0));
            words++;
          end
      $display("[%s] %0d words of the gradient stores scribbled", env.test_name, words);
      if (words == 0) env.fail("scribble", "no gradient store found by its path");
    endtask

    // A block with a stepped front face in faint noise, at oblique views, so that dropped
    // groups border issued ones in u, v and m. The first job starts from scribbled gradient
    // stores, and the second follows the first over stale contents.
    task drop_edges();
      int signed m[3][4];
      real angles[2][2] = '{'{27.0, -19.0}, '{-33.0, 23.0}};
      record_t on, off;
      int unsigned stops, words;
      real share;
      if (env.loopback) return;
      env.reset_dut(6, 0);
      scribble_gradient_stores(words);
      env.configure();
      warm_lut(8'h61);
      foreach (angles[i]) begin
        mvr_tb_views::oblique(angles[i][0], angles[i][1], m);
        drop_pair($sformatf("stepped block, view %0d", i), drop_job("edges", 48, 28, 30,
                  MODE_COMPOSITE, 0, m), on, off, stops, share);
        if (share < 0.2)
          env.fail("stepped block", "opacity leaves out under 20% of the samples, so the case is weak");
      end
    endtask

    // Tiled job at MAX_DIM 32 with opaque slabs across the x, y and z seams, with and without
    // term_skip, against the untiled model
    task drop_super();
      int signed m[3][4];
      real angles[2][2] = '{'{24.0, -21.0}, '{-31.0, 18.0}};
      mvr_ref_desc base, on, off;
      record_t rec_on, rec_off;
      bit [31:0] count_before, count_after;
      if (env.loopback) return;
      if (env.cfg.max_dim >= 44) begin
        env.fail("drop_super", $sformatf("MAX_DIM %0d does not tile the job", env.cfg.max_dim));
        return;
      end
      env.shr.order_read_id = 3;
      env.shr.order_write_id = 2;
      warm_lut(8'h61);
      foreach (angles[i]) begin
        mvr_tb_views::oblique(angles[i][0], angles[i][1], m);
        base = (drop_job("seams", 48, 44, 44, MODE_COMPOSITE, 0, m));
        base.supervolume = 1;
        on = own_copy(base, 0, 1);
        off = own_copy(base, 0, 0);
        env.host.read_ok(REG_STOP_COUNT, count_before);
        super_submit(on);
        super_run();
        env.host.read_ok(REG_STOP_COUNT, count_after);
        super_submit(off);
        super_run();
        rec_on = record_of(on.job_id);
        rec_off = record_of(off.job_id);
        $display("[%s] view %0d: %0d cycles with term_skip, %0d without, %0d strips stopped",
                 env.test_name, i, rec_on.cycles, rec_off.cycles, count_after - count_before);
        if (rec_on.crc != rec_off.crc)
          env.fail("drop_super", $sformatf("view %0d: crc %08h with term_skip, %08h without", i,
                                           rec_on.crc, rec_off.crc));
        if (rec_on.corrected != 0 || rec_on.uncorrected != 0)
          env.fail("drop_super", $sformatf("view %0d: %0d corrected and %0d uncorrected events", i,
                                           rec_on.corrected, rec_on.uncorrected));
      end
      if (env.shr.order_violations != 0)
        env.fail("drop_super", $sformatf("%0d partial-result reads overtook a base-plane write response",
                                         env.shr.order_violations));
    endtask

    // CTRL.abort at three points of a job that drops groups, each followed by the same job
    // to its end
    task drop_abort();
      int signed m[3][4];
      int percents[3] = '{15, 35, 60};
      mvr_ref_desc base, full, d, clean;
      mvr_ref_result predicted;
      longint unsigned cycles;
      int unsigned bricks, map_reads;
      int first[2], last[2];
      bit [31:0] crc;
      if (env.loopback) return;
      warm_lut(8'h61);
      mvr_tb_views::oblique(12.0, 0.0, m);
      base = drop_job("rows", 72, 40, 40, MODE_COMPOSITE, 0, m);

      // Measure the job to its end
      full = own_copy(base, 0, 1);
      run_alone(full, predicted, cycles, bricks, map_reads, first, last);
      crc = record_of(full.job_id).crc;
      $display("[%s] job with term_skip: %0d cycles, crc %08h", env.test_name, cycles, crc);

      foreach (percents[i]) begin
        int unsigned start = 0, wait_for = cycles * percents[i] / 100;
        int seen[2];
        d = own_copy(base, 0, 1);
        env.submit(d);
        expect_status(ST_ABORTED, 0, 0);
        clean = own_copy(base, 0, 1);
        env.submit(clean);
        env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
        env.doorbell();

        // Count from the job's first voxel read
        foreach (seen[p]) seen[p] = env.vox[p].ar_log_addr.size();
        for (int poll = 0; poll < 100_000 && start == 0; poll++) begin
          wait_cycles(4);
          foreach (env.vox[p])
            for (; seen[p] < env.vox[p].ar_log_addr.size(); seen[p]++)
              if (env.vox[p].ar_log_addr[seen[p]] >= d.vol_base &&
                  env.vox[p].ar_log_addr[seen[p]] < d.vol_base + d.volume_bytes())
                start = now();
        end
        if (start == 0) begin
          env.fail("abort", "the job never read its volume");
          wait_bounded("abort", 2_000_000);
          return;
        end
        wait_cycles(wait_for);
        env.host.write_ok(REG_CTRL, 32'h3);
        $display("[%s] CTRL.abort %0d cycles after the first voxel read (%0d%% of the job)",
                 env.test_name, now() - start, percents[i]);
        wait_bounded("abort", 2_000_000);
        check_irq($sformatf("abort at %0d%%", percents[i]), 9'h1 << IRQ_JOB_ABORT);
        if (record_of(clean.job_id).crc != crc)
          env.fail("abort", $sformatf("job after the abort at %0d%%: crc %08h, %08h before", percents[i],
                                      record_of(clean.job_id).crc, crc));
      end
    endtask
