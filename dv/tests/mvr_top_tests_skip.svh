// Skipping, early strip stop and poison footprint

    // Zero volume with noise in the listed bricks (x, y, z triples), and a bitmap set where
    // a voxel is not zero, dilated by one brick
    function mvr_ref_desc sparse_job(int unsigned nx, int unsigned ny, int unsigned nz,
                                     bit [1:0] format, bit [1:0] mode, int ss_log2,
                                     int signed m[3][4], int occupied[$], bit [7:0] lut_set = 1,
                                     bit skip = 1);
      mvr_ref_desc  d = env.make_job("point", nx, ny, nz, format, mode, ss_log2, m, lut_set, skip);
      mvr_tb_volume vol = new(nx, ny, nz, format);
      mvr_tb_rng    rng = new(env.seed * 977 + nx * 31 + ny * 7 + nz);
      int set = 0;
      vol.constant(0);
      for (int i = 0; i + 2 < occupied.size(); i += 3)
        for (int z = 4 * occupied[i+2]; z < 4 * occupied[i+2] + 4 && z < nz; z++)
          for (int y = 4 * occupied[i+1]; y < 4 * occupied[i+1] + 4 && y < ny; y++)
            for (int x = 4 * occupied[i]; x < 4 * occupied[i] + 4 && x < nx; x++)
              vol.value[vol.index(x, y, z)] = vol.quantise(0.3 + 0.7 * (rng.next() >> 16) / 65535.0);
      vol.write(env.mem, d.vol_base, env.seed + nx);
      vol.write_bitmap(env.mem, d.map_base, 16'h0100);
      for (int b = 0; b < vol.bricks(0) * vol.bricks(1) * vol.bricks(2); b++)
        if (env.mem.rd8(d.map_base + b / 8) & (8'h1 << (b % 8))) set++;
      $display("[%s] %0dx%0dx%0d volume, %0d bricks with data, %0d of %0d set in the bitmap",
               env.test_name, nx, ny, nz, occupied.size() / 3, set,
               vol.bricks(0) * vol.bricks(1) * vol.bricks(2));
      return d;
    endfunction

    // Table with alpha 0 below index 600, so that zero voxels are clear
    function void smooth_lut(bit [7:0] lut_set, int unsigned opacity);
      mvr_tb_lut_image lut = new();
      if (env.lut_base_of.exists(lut_set)) return;
      env.lut_base_of[lut_set] = env.mem.alloc(LUT_IMAGE_BYTES, 16);
      lut.smooth(opacity);
      lut.write(env.mem, env.lut_base_of[lut_set]);
    endfunction

    // Render the last submitted job again with a 2x2x2-voxel footprint, and name the pixels
    // where the 4x4x4 footprint of the specification skips a sample that it would take
    function int footprint_what_if(string label);
      mvr_ref_result r = env.expected[$];
      mvr_ref_render narrow = new();
      int differ = 0;
      narrow.footprint_lo = 0;
      narrow.footprint_hi = 1;
      narrow.run(env.mem, r.desc, r.view, env.model.luts.current());
      foreach (r.pixel[i])
      if (r.pixel[i] != narrow.pixel[i]) begin
        if (differ == 0)
          $display(
              "[%s] %s, job %04h: pixel (u %0d, v %0d) tells the footprints apart, %016h with 4x4x4, %016h with 2x2x2",
              env.test_name, label, r.desc.job_id, i % r.bw, i / r.bw, r.pixel[i], narrow.pixel[i]);
        differ++;
      end
      $display("[%s] %s, job %04h: %0d of %0d pixels differ with a 2x2x2 footprint, %0d samples taken",
               env.test_name, label, r.desc.job_id, differ, r.bw * r.bh, narrow.samples_taken);
      if (differ == 0)
        env.fail(label, "no pixel tells a 2x2x2 footprint from the 4x4x4 one, so the case is weak");
      return differ;
    endfunction

    // Empty-brick skipping on sparse phantoms, against the model with the 4x4x4 footprint
    task skip_footprint();
      int signed m[3][4];

      // Scattered blobs, oblique, SS 1
      mvr_tb_views::oblique(30.0, -20.0, m);
      env.submit(sparse_job(40, 16, 16, FMT_U12, MODE_COMPOSITE, 0, m, '{2, 1, 1, 7, 2, 2, 9, 0, 3}));
      void'(footprint_what_if("scattered blobs"));

      // One occupied brick, SS 2
      mvr_tb_views::oblique(-25.0, 35.0, m);
      env.submit(sparse_job(20, 20, 16, FMT_U16, MODE_COMPOSITE, 1, m, '{2, 2, 2}));
      void'(footprint_what_if("single brick"));

      // Bricks at the strip edges u = 32 and 64, straight and slightly sheared
      mvr_tb_views::axis(2, 1, m);
      env.submit(sparse_job(66, 8, 8, FMT_U8, MODE_COMPOSITE, 0, m, '{7, 1, 1, 16, 0, 1}));
      void'(footprint_what_if("strip edges, axis view"));
      mvr_tb_views::oblique(8.0, 6.0, m);
      env.submit(sparse_job(66, 12, 12, FMT_U12, MODE_COMPOSITE, 0, m, '{8, 1, 1, 15, 1, 1}));
      void'(footprint_what_if("strip edges, oblique"));
      env.doorbell();
      env.wait_and_check();

      // Bricks that meet only at corners, SS 4, and MIP over the same layout
      mvr_tb_views::oblique(40.0, 30.0, m);
      env.submit(sparse_job(20, 20, 16, FMT_U8, MODE_COMPOSITE, 2, m, '{1, 1, 1, 3, 3, 2}));
      void'(footprint_what_if("corner bricks"));
      mvr_tb_views::oblique(-50.0, -25.0, m);
      env.submit(sparse_job(20, 20, 20, FMT_U12, MODE_MIP, 0, m, '{1, 1, 1, 3, 3, 3, 0, 4, 2}));
      void'(footprint_what_if("corner bricks, MIP"));
      env.doorbell();
      env.wait_and_check();
    endtask

    // Error responses on bricks that sample footprints reach only with a corner or an edge,
    // and one on an empty brick that must never be fetched, under both abort policies
    task skip_errors();
      int signed m[3][4];
      mvr_tb_views::oblique(35.0, -25.0, m);
      for (int policy = 0; policy < 2; policy++)
        for (int variant = 0; variant < 2; variant++) begin
          mvr_ref_desc d;
          longint unsigned addr, unused;
          bit [1:0] resp = variant ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
          int beats;
          string job = $sformatf("%s on the %s brick, abort_axi %0d",
                                 variant ? "DECERR on every beat" : "SLVERR on beat 5",
                                 variant ? "edge" : "corner", policy);
          if (!env.loopback) begin
            env.host.write_ok(REG_ABORT_POLICY, policy ? 32'h1 << POLICY_ABORT_AXI : 32'h0);
            env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
            drain_elog();
          end

          // Data in brick (2, 2, 2) only, so the bitmap holds bricks 1 to 3 on every axis
          d = sparse_job(20, 20, 16, FMT_U12, MODE_COMPOSITE, 0, m, '{2, 2, 2});
          addr = variant ? d.brick_addr(2, 1, 3) : d.brick_addr(1, 1, 1);
          unused = d.brick_addr(4, 0, 3);
          env.mem.add_error(variant ? addr : addr + 16 * 5, variant ? d.brick_bytes() : 16, resp,
                            variant);
          env.mem.add_error(unused, d.brick_bytes(), AXI_RESP_SLVERR, 1);
          env.submit(d);
          if (env.expected[$].status != ST_ERROR || !env.expected[$].poison_used)
            env.fail(job, "the model takes no poisoned sample, so the case is weak");
          if (policy) expect_error(ST_ABORTED);
          else env.expected[$].need_uncorrected = 1;
          env.submit(sparse_job(20, 20, 16, FMT_U12, MODE_COMPOSITE, 0, m, '{2, 2, 2, 3, 2, 2}));
          run_jobs();
          env.mem.clear_errors();
          if (env.loopback) continue;

          beats = env.vox[0].error_beats(addr, d.brick_bytes()) +
              env.vox[1].error_beats(addr, d.brick_bytes());
          check_uncorrected(job, d.job_id, beats);
          if (env.vox[0].read_touched(unused, d.brick_bytes()) ||
              env.vox[1].read_touched(unused, d.brick_bytes()))
            env.fail(job, "the empty brick with the error window was fetched");
          if (!policy && record_of(d.job_id).flags[1] != 1)
            env.fail(job, "record flag bit 1 expected 1 for poisoned samples, actual 0");
          check_irq(job, 9'h1 << IRQ_AXI_ERROR |
                    9'h1 << (policy ? IRQ_JOB_ABORT : IRQ_JOB_ERROR));
          check_elog(job, d.job_id, '{ARR_AXI_VOX0, ARR_AXI_VOX1}, variant ? addr : addr + 16 * 5);
          $display("[%s] %s: %0d erroring beats counted, empty brick not fetched", env.test_name,
                   job, beats);
        end
      if (!env.loopback) env.host.write_ok(REG_ABORT_POLICY, 0);
    endtask

    // Copy a job with term_skip set or cleared, on its own base plane
    function mvr_ref_desc with_term_skip(mvr_ref_desc base, bit term_skip);
      mvr_ref_desc d = on_view(base, base.m);
      d.term_skip = term_skip;
      return d;
    endfunction

    // The records of two jobs carry one CRC, and the job with term_skip read fewer bricks
    function void compare_term_skip(string label, mvr_ref_desc on, mvr_ref_desc off);
      record_t with_skip = record_of(on.job_id);
      record_t without = record_of(off.job_id);
      int unsigned reads_on, reads_off;
      if (env.loopback) return;
      if (with_skip.crc != without.crc)
        env.fail(label, $sformatf("crc with term_skip %08h, without %08h", with_skip.crc,
                                  without.crc));
      if (!env.fetch_of.exists(on.job_id) || !env.fetch_of.exists(off.job_id)) begin
        env.fail(label, "no fetch count for the pair");
        return;
      end
      reads_on = env.fetch_of[on.job_id].reads;
      reads_off = env.fetch_of[off.job_id].reads;
      $display("[%s] %s: crc %08h both ways, %0d brick reads with term_skip, %0d without",
               env.test_name, label, with_skip.crc, reads_on, reads_off);
      if (reads_on >= reads_off)
        env.fail(label, $sformatf(
                 "term_skip read %0d bricks, no fewer than the %0d without it, on a phantom whose rays turn opaque",
                 reads_on, reads_off));
    endfunction

    // Oblique view whose permuted sy is below -0.2
    function void negative_sy_view(mvr_ref_desc probe, output int signed m[3][4]);
      real pitches[4] = '{-30.0, 30.0, -22.0, 22.0};
      foreach (pitches[i]) begin
        mvr_ref_view view = new();
        mvr_tb_views::oblique(20.0, pitches[i], m);
        probe.m = m;
        view.compute(probe);
        if (view.sy < -(64'sd1 <<< 24) / 5) begin
          $display("[%s] view yaw 20, pitch %0.1f: sx %0.3f, sy %0.3f", env.test_name, pitches[i],
                   view.sx / 16777216.0, view.sy / 16777216.0);
          return;
        end
      end
      env.fail("term_skip", "no candidate view has sy below -0.2");
    endfunction

    // Opacity skipping leaves the base plane and CRC alone: a dense phantom at negative sy
    // over two strips, then an opaque job and a sparse job back to back over the same
    // accumulator rows, each against the same job without term_skip
    task term_skip();
      int signed m[3][4];
      mvr_ref_desc dense, dense_on, dense_off, opaque, sparse, opaque_off, sparse_off;
      mvr_ref_desc dense_warm, sparse_warm, opaque_on, sparse_on;
      longint unsigned cycles_on, cycles_off;
      smooth_lut(8'h71, 4095);
      smooth_lut(8'h72, 600);

      // Dense phantom at negative sy
      dense = env.make_job("noise", 44, 16, 20, FMT_U12, MODE_COMPOSITE, 0, m, 8'h71);
      negative_sy_view(dense, m);
      dense.threshold = 12'd3000;
      dense_on = with_term_skip(dense, 1);
      dense_off = with_term_skip(dense, 0);

      // Run the dense jobs one at a time and compare their record cycle counts
      // The job without term_skip runs twice, so that the first run loads the LUT set and
      // the compared pair finds it loaded.
      dense_warm = with_term_skip(dense, 0);
      env.submit(dense_warm);
      run_jobs();
      env.submit(dense_on);
      run_jobs();
      env.submit(dense_off);
      run_jobs();
      compare_term_skip("dense, negative sy", dense_on, dense_off);
      if (!env.loopback) begin
        cycles_on = record_of(dense_on.job_id).cycles;
        cycles_off = record_of(dense_off.job_id).cycles;
        $display("[%s] dense job: %0d cycles with term_skip, %0d without", env.test_name,
                 cycles_on, cycles_off);
        if (cycles_on > cycles_off)
          env.fail("dense, negative sy", $sformatf(
                   "%0d cycles with term_skip, more than the %0d without it", cycles_on,
                   cycles_off));
      end

      // Opaque then sparse with term_skip, then the same two without
      mvr_tb_views::oblique(25.0, 18.0, m);
      opaque = env.make_job("noise", 40, 16, 16, FMT_U12, MODE_COMPOSITE, 0, m, 8'h71);
      opaque.threshold = 12'd3000;
      sparse = sparse_job(40, 16, 16, FMT_U12, MODE_COMPOSITE, 0, m,
                          '{1, 1, 3, 4, 2, 2, 7, 3, 1, 9, 0, 3}, 8'h72, 0);

      // Copy each job both ways, every copy with an image of its base plane's size
      // The record's cycle count includes the warp, which takes about 14 times longer on the
      // 144 by 144 image of make_job, so both jobs of a pair must warp images of one size.
      opaque_on = with_term_skip(opaque, 1);
      sparse_on = with_term_skip(sparse, 1);
      opaque_off = with_term_skip(opaque, 0);
      sparse_off = with_term_skip(sparse, 0);

      // Load set 0x72 before the pairs
      sparse_warm = with_term_skip(sparse, 0);
      env.submit(sparse_warm);
      run_jobs();

      env.submit(opaque_on);
      env.submit(sparse_on);
      run_jobs();
      env.submit(opaque_off);
      env.submit(sparse_off);
      run_jobs();
      compare_term_skip("opaque job", opaque_on, opaque_off);
      if (!env.loopback && record_of(sparse_on.job_id).crc != record_of(sparse_off.job_id).crc)
        env.fail("sparse job after an opaque one", "crc differs with term_skip");

      // Compare the opaque pair's record cycle counts
      if (!env.loopback) begin
        cycles_on = record_of(opaque_on.job_id).cycles;
        cycles_off = record_of(opaque_off.job_id).cycles;
        $display("[%s] opaque job: %0d cycles with term_skip, %0d without", env.test_name,
                 cycles_on, cycles_off);
        $display("[%s] sparse job: %0d cycles with term_skip, %0d without", env.test_name,
                 record_of(sparse_on.job_id).cycles, record_of(sparse_off.job_id).cycles);
        if (cycles_on > cycles_off)
          env.fail("opaque job", $sformatf(
                   "%0d cycles with term_skip, more than the %0d without it", cycles_on,
                   cycles_off));
      end
    endtask

    // Strips that stop early: a dense phantom seen along an axis, where every ray meets every
    // slice and turns opaque within a few, each against the same job without term_skip
    task term_stop();
      int signed m[3][4];
      mvr_ref_desc dense, dense_on, dense_off;
      smooth_lut(8'h71, 4095);
      for (int view = 0; view < 2; view++) begin
        mvr_tb_views::oblique(view == 0 ? 0.0 : 180.0, 0.0, m);
        dense = env.make_job("noise", 40, 20, 32, FMT_U12, MODE_COMPOSITE, 0, m, 8'h71);
        dense.threshold = 12'd1500;
        dense_on = with_term_skip(dense, 1);
        dense_off = with_term_skip(dense, 0);
        env.submit(dense_on);
        env.submit(dense_off);
        run_jobs();
        compare_term_skip($sformatf("axis view %0d", view), dense_on, dense_off);
      end
    endtask

    // Upper bound on a job's brick reads: every set brick once per strip that reaches it
    function int unsigned read_bound(mvr_tb_fetch_job tracker);
      int unsigned count = 0;
      for (int s = 0; s < tracker.strips; s++)
        for (int bz = 0; bz < tracker.brick_count[2]; bz++)
          for (int by = 0; by < tracker.brick_count[1]; by++)
            for (int bx = 0; bx < tracker.brick_count[0]; bx++) begin
              int brick[3] = '{bx, by, bz};
              int b = bx + tracker.brick_count[0] * (by + tracker.brick_count[1] * bz);
              if (!tracker.empty[b] &&
                  tracker.meets[tracker.meets_index(s, brick[tracker.view.perm[0]],
                                                    brick[tracker.view.perm[2]])])
                count++;
            end
      return count;
    endfunction

    // Abort the rendering job once it has read a share of its bricks, by CTRL.abort
    task abort_midway(mvr_ref_desc d, int percent, output bit aborted);
      mvr_tb_fetch_job tracker = env.fetch_of[d.job_id];
      int unsigned target = read_bound(tracker) * percent / 100;
      bit [31:0] status;
      aborted = 0;
      for (int poll = 0; poll < 40_000; poll++) begin
        wait_cycles(10);
        env.check_fetches();
        if (tracker.reads >= target) begin
          env.host.write_ok(REG_CTRL, 32'h3);
          env.host.read_ok(REG_STATUS, status);
          $display("[%s] CTRL.abort after %0d of at most %0d brick reads, port strips %0d and %0d of %0d",
                   env.test_name, tracker.reads, read_bound(tracker), tracker.port_strip[0],
                   tracker.port_strip[1], tracker.strips);
          aborted = 1;
          return;
        end
      end
      env.fail("abort", $sformatf("job %04h never reached %0d brick reads", d.job_id, target));
    endtask

    // Aborts in the middle of skipping strips, by CTRL.abort and by the policy, each
    // followed by clean jobs
    task skip_abort();
      int signed m[3][4];
      mvr_ref_desc d, clean;
      bit aborted;
      int blobs[$] = '{1, 2, 2, 5, 4, 3, 8, 1, 4, 10, 3, 1, 12, 4, 4};
      if (env.loopback) return;
      smooth_lut(8'h72, 600);
      mvr_tb_views::oblique(28.0, -22.0, m);

      // CTRL.abort with skip_en and term_skip, the next job waiting
      d = sparse_job(52, 20, 20, FMT_U12, MODE_COMPOSITE, 0, m, blobs, 8'h72);
      d.term_skip = 1;
      env.submit(d);
      env.expected[$].allowed.delete();
      env.expected[$].allowed.push_back(ST_ABORTED);
      env.expected[$].status = ST_ABORTED;
      clean = sparse_job(52, 20, 20, FMT_U12, MODE_COMPOSITE, 0, m, blobs, 8'h72);
      clean.term_skip = 1;
      env.submit(clean);
      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
      env.doorbell();
      abort_midway(d, 40, aborted);
      env.wait_and_check();
      check_irq("CTRL.abort", 9'h1 << IRQ_JOB_ABORT);

      // The same job once more, now to its end
      env.submit(sparse_job(52, 20, 20, FMT_U12, MODE_COMPOSITE, 0, m, blobs, 8'h72));
      run_jobs();

      // Policy abort on a brick of the second strip
      env.host.write_ok(REG_ABORT_POLICY, 32'h1 << POLICY_ABORT_AXI);
      d = sparse_job(52, 20, 20, FMT_U12, MODE_COMPOSITE, 0, m, blobs, 8'h72);
      env.mem.add_error(d.brick_addr(8, 1, 4), d.brick_bytes(), AXI_RESP_SLVERR, 1);
      env.submit(d);
      expect_error(ST_ABORTED);
      env.submit(sparse_job(52, 20, 20, FMT_U12, MODE_COMPOSITE, 0, m, blobs, 8'h72));
      run_jobs();
      env.mem.clear_errors();
      check_irq("policy abort", 9'h1 << IRQ_JOB_ABORT | 9'h1 << IRQ_AXI_ERROR);
      check_uncorrected("policy abort", d.job_id,
                        env.vox[0].error_beats(d.brick_addr(8, 1, 4), d.brick_bytes()) +
                        env.vox[1].error_beats(d.brick_addr(8, 1, 4), d.brick_bytes()));
      drain_elog();
      env.host.write_ok(REG_ABORT_POLICY, 0);
    endtask

    // Single-bit flips in the compositor's opacity sequence RAM, read and corrected with the
    // image unchanged. The RAM is found by its instance name, +opaque_ram=TEXT.
    task skip_ecc();
      string name = "u_opaque.u_seq";
      mvr_tb_ram found[$];
      int signed m[3][4];
      int logged[array_id_e];
      int flips = 0, flips_read = 0, corrected = 0;
      if (env.loopback) return;
      void'($value$plusargs("opaque_ram=%s", name));
      mvr_tb_ram_registry::link();
      foreach (mvr_tb_ram_registry::rams[i])
      if (mvr_tb_ram::find(mvr_tb_ram_registry::rams[i].path, name) >= 0)
        found.push_back(mvr_tb_ram_registry::rams[i]);
      if (found.size() == 0) begin
        foreach (mvr_tb_ram_registry::rams[i])
        $display("[%s] RAM %s (%s, %0d x %0d)", env.test_name, mvr_tb_ram_registry::rams[i].path,
                 mvr_tb_ram_registry::rams[i].array_id.name(), mvr_tb_ram_registry::rams[i].depth,
                 mvr_tb_ram_registry::rams[i].width);
        env.fail("opacity RAM", $sformatf("no RAM wrapper path holds %s", name));
        return;
      end

      // Dense phantom with term_skip, so the sequence numbers are written and read
      mvr_tb_views::oblique(22.0, -28.0, m);
      smooth_lut(8'h71, 4095);
      for (int job = 0; job < 2; job++) begin
        mvr_ref_desc d = env.make_job("noise", 40, 16, 16, FMT_U12, MODE_COMPOSITE, 0, m, 8'h71);
        mvr_tb_flip_budget budget = new(6);
        d.threshold = 12'd3000;
        d.term_skip = 1;
        env.submit(d);
        env.expected[$].need_corrected = 1;
        foreach (found[i]) found[i].arm(1, budget, $urandom_range(8, 0), 16);
        ecc_clear();
        ecc_run($sformatf("opacity RAM flips, job %04h", d.job_id), d.job_id, 2'd1, logged);
        foreach (found[i]) begin
          found[i].disarm();
          flips += found[i].flips_made();
          flips_read += found[i].flips_read();
          corrected += found[i].corrected;
          if (found[i].uncorrected != 0)
            env.fail("opacity RAM", $sformatf("%s: %0d uncorrectable events", found[i].path,
                                              found[i].uncorrected));
          foreach (found[i].faults[k])
          env.fail("opacity RAM", $sformatf("%s: %s", found[i].path, found[i].faults[k]));
          found[i].faults.delete();
        end
      end
      foreach (found[i])
      $display("[%s] %s: %s, %0d x %0d", env.test_name, found[i].path, found[i].array_id.name(),
               found[i].depth, found[i].width);
      $display("[%s] opacity RAM: %0d flips, %0d read, %0d corrected events", env.test_name, flips,
               flips_read, corrected);
      if (flips_read == 0) env.fail("opacity RAM", "no flipped word was read");
    endtask

    // The throughput workload again with skip_en and term_skip on. The figure is printed for
    // comparison with top/throughput and has no target of its own.
    task throughput_skip();
      real views[3][2] = '{'{25.0, -30.0}, '{-35.0, 20.0}, '{3.0, 30.0}};
      int signed m[3][4];
      mvr_ref_desc first, d;
      mvr_ref_desc jobs[2][3];
      longint unsigned samples = 0;
      longint unsigned cycles[2];
      int unsigned reads[2] = '{0, 0};

      mvr_ref_desc warm;

      env.set_throughput();
      mvr_tb_views::oblique(views[0][0], views[0][1], m);
      first = env.make_job("sphere", 128, 128, 128, FMT_U12, MODE_COMPOSITE, 0, m, 8'h70, 1, 0);

      // Load the jobs' LUT set with a small job first, so that neither pass loads it
      warm = env.make_job("sphere", 16, 16, 16, FMT_U12, MODE_COMPOSITE, 0, m, 8'h70, 1, 0);
      env.submit(warm);
      env.doorbell();
      env.wait_and_check(2000);
      if (env.loopback) return;

      // Run the three jobs with skipping on, then the same jobs with it off
      for (int pass = 0; pass < 2; pass++) begin
        longint unsigned start_cycle = 0, end_cycle, after;
        after = pass == 0 ? env.shr.last_write_response(warm.bp_base, warm.bp_size)
                          : env.shr.last_write_response(jobs[0][2].bp_base, jobs[0][2].bp_size);
        $display("[throughput_skip] pass %0d, skipping %s", pass, pass == 0 ? "on" : "off");
        foreach (views[i]) begin
          mvr_tb_views::oblique(views[i][0], views[i][1], m);
          d = on_view(first, m);
          d.skip_en = pass == 0;
          d.term_skip = pass == 0;
          env.submit(d);
          jobs[pass][i] = d;
          if (pass == 0) samples += longint'(1 << d.ss_log2) * d.n[0] * d.n[1] * d.n[2];
        end
        env.doorbell();
        env.wait_and_check(2000);
        if (env.loopback) return;

        foreach (env.shr.ar_log_id[i])
          if (env.shr.ar_log_id[i] == 0 && env.shr.ar_log_cycle[i] > after) begin
            start_cycle = env.shr.ar_log_cycle[i];
            break;
          end
        end_cycle = env.shr.last_write_response(jobs[pass][2].bp_base, jobs[pass][2].bp_size);
        if (start_cycle == 0 || end_cycle <= start_cycle) begin
          env.fail("throughput_skip", $sformatf(
                   "no measurement in pass %0d, start %0d, end %0d", pass, start_cycle,
                   end_cycle));
          return;
        end
        cycles[pass] = end_cycle - start_cycle;
        foreach (views[i]) reads[pass] += env.fetch_of[jobs[pass][i].job_id].reads;
      end

      // Compare the cycles of the two passes
      // The sphere's bitmap is not dilated, so skipping removes samples at its edge and the
      // images of the two passes differ. Each job is checked against the model on its own.
      $display("[throughput_skip] %0d sample positions in %0d cycles: %0.2f%% of 8 samples per cycle with skip_en and term_skip, %0d brick reads (the target of 85%% applies to top/throughput only)",
               samples, cycles[0], 100.0 * samples / (8.0 * cycles[0]), reads[0]);
      $display("[throughput_skip] the same jobs without skipping: %0d cycles, %0.2f%% of 8 samples per cycle, %0d brick reads",
               cycles[1], 100.0 * samples / (8.0 * cycles[1]), reads[1]);
      if (cycles[0] > cycles[1])
        env.fail("throughput_skip", $sformatf(
                 "skipping on takes %0d cycles, more than the %0d with it off", cycles[0],
                 cycles[1]));
    endtask
