// Error accounting, overlap and recovery cases

    // Replace the prediction of the last submitted job by one status
    function void expect_status(status_e status, bit counts, bit defined = 1);
      mvr_ref_result r = env.expected[$];
      r.allowed.delete();
      r.allowed.push_back(status);
      r.status = status;
      r.need_uncorrected = counts;
      r.image_defined = defined;
    endfunction

    // Cycles of the RAM probes ahead of the bus models' cycles
    task probe_offset(output longint offset);
      @(posedge env.host.vif.clk_i);
      #2 offset = mvr_tb_ram_registry::cycle - longint'(env.vox[0].cycle);
    endtask

    // First voxel request of a job at or after a cycle, or 0
    function longint unsigned first_voxel_read(mvr_ref_desc d, longint unsigned after = 0);
      longint unsigned first = 0;
      foreach (env.vox[p]) begin
        longint unsigned t = env.vox[p].first_read(d.vol_base, d.volume_bytes(), after);
        if (t != 0 && (first == 0 || t < first)) first = t;
      end
      return first;
    endfunction

    // Read every entry of the error log, oldest first, and empty it
    task read_elog(output bit [31:0] infos[$], output bit [31:0] indices[$]);
      bit [31:0] count, info, index;
      infos.delete();
      indices.delete();
      env.host.read_ok(REG_ELOG_COUNT, count);
      repeat (count[4:0]) begin
        env.host.read_ok(REG_ELOG_INFO, info);
        env.host.read_ok(REG_ELOG_INDEX, index);
        env.host.write_ok(REG_ELOG_POP, 0);
        infos.push_back(info);
        indices.push_back(index);
      end
    endtask

    // Check that the log holds exactly one AXI error entry, of the job, array and index
    task expect_one_axi_entry(string job, bit [15:0] job_id, array_id_e array_id,
                              bit [31:0] index);
      bit [31:0] infos[$], indices[$];
      read_elog(infos, indices);
      if (infos.size() != 1) begin
        env.fail(job, $sformatf("error log expected 1 entry, actual %0d", infos.size()));
        if (infos.size() == 0) return;
      end
      if (infos[0][15:0] != job_id || infos[0][19:16] != array_id || infos[0][21:20] != 2'd3 ||
          indices[0] != index)
        env.fail(job, $sformatf(
                 "error log expected job %04h array %0d kind 3 index %08h, actual %08h index %08h",
                 job_id, array_id, index, infos[0], indices[0]));
    endtask

    // Sum of the events that the RAM probes saw since they were last cleared
    function void probe_totals(output int corrected, output int uncorrected);
      corrected = 0;
      uncorrected = 0;
      foreach (mvr_tb_ram_registry::rams[i]) begin
        corrected += mvr_tb_ram_registry::rams[i].corrected;
        uncorrected += mvr_tb_ram_registry::rams[i].uncorrected;
      end
    endfunction

    // Watch only the flipped array kind, because a watcher on every RAM slows the
    // simulation several times over; no other RAM holds a flipped bit
    function void count_rams(array_id_e kind);
      mvr_tb_ram_registry::link();
      foreach (mvr_tb_ram_registry::rams[i])
        if (mvr_tb_ram_registry::rams[i].array_id == kind) mvr_tb_ram_registry::rams[i].count_only();
    endfunction

    function void stop_counting();
      foreach (mvr_tb_ram_registry::rams[i]) mvr_tb_ram_registry::rams[i].disarm();
    endfunction

    // Wait for the records, and end the test when the design hangs
    task wait_bounded(string job, int unsigned limit);
      bit [31:0] tail, fatal;
      for (int unsigned waited = 0; waited < limit; waited += 200) begin
        wait_cycles(200);
        env.host.read_ok(REG_RING_TAIL, tail);
        if (tail == env.head) begin
          env.wait_and_check(1);
          return;
        end
      end
      env.host.read_ok(REG_FATAL, fatal);
      env.fail(job, $sformatf("records stopped at slot %0d of %0d, FATAL %0d", tail, env.head, fatal));
      env.report_progress();
      $fatal(1, "%s: %s, no record after %0d cycles", env.test_name, job, limit);
    endtask

    // Shrink the base-plane buffer and the image to the base plane, which keeps the warp
    // short
    function mvr_ref_desc tight(mvr_ref_desc d);
      mvr_ref_view view = new();
      view.compute(d);
      d.bp_pitch = 16 * ((view.bw + 1) / 2);
      d.bp_size = d.bp_pitch * view.bh;
      d.img_width = view.bw;
      d.img_height = view.bh;
      d.img_pitch = (4 * view.bw + 15) / 16 * 16;
      return d;
    endfunction

    function mvr_ref_desc small_job_of(string phantom, int unsigned nx, int unsigned ny,
                                       int unsigned nz, bit [7:0] lut_set, real yaw = 35.0,
                                       real pitch = -25.0);
      int signed m[3][4];
      mvr_tb_views::oblique(yaw, pitch, m);
      return tight(env.make_job(phantom, nx, ny, nz, FMT_U12, MODE_COMPOSITE, 0, m, lut_set));
    endfunction

    // A small clean job, checked bit for bit
    task clean_job(bit [7:0] lut_set = 1);
      env.submit(small_job_of("sphere", 12, 10, 8, lut_set));
      run_jobs();
    endtask

    // Host abort of the rendering job while the previous job warps (DR-1). The recovery
    // runs from the abort write to render_busy at 0, or with a job waiting, to that job's
    // first voxel request less its start latency from a run without the abort.
    task abort_during_warp();
      int signed m[3][4];
      mvr_ref_desc previous, victim, waiting;
      longint unsigned latency, abort_at, recovered;
      bit [31:0] status;
      if (env.loopback) return;
      env.set_throughput();
      mvr_tb_views::oblique(40.0, 20.0, m);

      // Measure the start latency of a waiting job behind a clean one. The previous job
      // warps briefly here, because a victim that is not aborted holds the render stage until
      // the warp stage is free.
      previous = tight(env.make_job("sphere", 16, 14, 12, FMT_U12, MODE_COMPOSITE, 0, m));
      victim = tight(env.make_job("noise", 28, 28, 24, FMT_U12, MODE_COMPOSITE, 0, m));
      waiting = tight(env.make_job("sphere", 16, 14, 12, FMT_U12, MODE_COMPOSITE, 0, m));
      env.submit(previous);
      env.submit(victim);
      env.submit(waiting);
      run_jobs();
      latency = env.shr.last_write_response(victim.bp_base, victim.bp_size);
      if (first_voxel_read(waiting) <= latency || latency == 0) begin
        env.fail("abort during warp", "start latency not measured");
        return;
      end
      latency = first_voxel_read(waiting) - latency;
      $display("[%s] start latency of a waiting job: %0d cycles", env.test_name, latency);

      for (int with_waiting = 1; with_waiting >= 0; with_waiting--) begin
        string job = $sformatf("abort during warp, %s", with_waiting ? "job waiting" : "no job waiting");
        foreach (env.vox[p]) env.vox[p].clear_logs();
        env.shr.clear_logs();
        previous = warp_heavy_job(m);
        victim = tight(env.make_job("noise", 28, 28, 24, FMT_U12, MODE_COMPOSITE, 0, m));
        env.submit(previous);
        env.submit(victim);
        expect_status(ST_ABORTED, 0, 0);
        if (with_waiting) begin
          waiting = tight(env.make_job("sphere", 16, 14, 12, FMT_U12, MODE_COMPOSITE, 0, m));
          env.submit(waiting);
        end
        env.doorbell();

        // Abort 300 cycles into the victim's render, with the previous job still warping
        for (int waited = 0; waited < 400_000 && first_voxel_read(victim) == 0; waited += 20)
          wait_cycles(20);
        wait_cycles(300);
        env.host.read_ok(REG_STATUS, status);
        if (!status[3] || !status[4])
          env.fail(job, $sformatf("STATUS %08h: the victim is not rendering while the previous job warps",
                                  status));
        env.host.write_ok(REG_CTRL, 32'h3);
        abort_at = now();
        recovered = 0;
        if (!with_waiting)
          for (int poll = 0; poll < 20_000 && recovered == 0; poll++) begin
            env.host.read_ok(REG_STATUS, status);
            if (!status[3]) recovered = now();
          end
        env.wait_and_check();
        if (with_waiting) begin
          longint unsigned next = first_voxel_read(waiting, abort_at);
          recovered = (next > abort_at + latency) ? next - latency : 0;
        end
        if (recovered == 0) env.fail(job, "no recovery measured");
        else begin
          $display("[%s] %s: recovery %0d cycles from the abort write", env.test_name, job,
                   recovered - abort_at);
          if (recovered - abort_at > 1500)
            env.fail(job, $sformatf("recovery %0d cycles, limit 1500", recovered - abort_at));
        end
        check_irq(job, 9'h1 << IRQ_JOB_ABORT | 9'h1 << IRQ_JOB_DONE);
      end
      clean_job();
    endtask

    // A small render with a large image, so that its warp outlasts the next job's start
    function mvr_ref_desc warp_heavy_job(int signed m[3][4]);
      mvr_ref_desc d = env.make_job("sphere", 16, 14, 12, FMT_U12, MODE_COMPOSITE, 0, m);
      d.img_width = 160;
      d.img_height = 160;
      d.img_pitch = 4 * 160;
      d.img_base = env.mem.alloc(d.img_pitch * d.img_height, 16);
      return d;
    endfunction

    // A double-bit flip in every word of one GM LUT copy of the loaded set drops the set,
    // and the next job naming it loads it again (DR-2)
    task lut_double_flip();
      int signed m[3][4];
      mvr_ref_desc d;
      mvr_tb_ram copy;
      int bank, corrected, uncorrected;
      bit [31:0] infos[$], indices[$];
      bit logged = 0;
      string job = "LUT double-bit flip";
      if (env.loopback) return;
      mvr_tb_ram_registry::link();
      mvr_tb_views::oblique(25.0, 30.0, m);
      env.submit(tight(env.make_job("noise", 14, 12, 10, FMT_U12, MODE_COMPOSITE, 0, m, 8'h61)));
      run_jobs();

      // Flip the first GM LUT copy of the bank that holds the set
      bank = env.model.luts.active;
      foreach (mvr_tb_ram_registry::rams[i])
        if (copy == null && mvr_tb_ram_registry::rams[i].array_id == ARR_GM_LUT &&
            mvr_tb_ram_registry::rams[i].lut_bank == bank)
          copy = mvr_tb_ram_registry::rams[i];
      if (copy == null) begin
        env.fail(job, $sformatf("no GM LUT copy of bank %0d found", bank));
        return;
      end
      count_rams(ARR_GM_LUT);
      for (int word = 0; word < copy.depth; word++) copy.plant(word, 2);
      $display("[%s] %s: two bits flipped in each of %0d words of %s", env.test_name, job,
               copy.depth, copy.path);

      // The job using the set meets the flips, and the set is dropped
      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
      d = tight(env.make_job("noise", 14, 12, 10, FMT_U12, MODE_COMPOSITE, 0, m, 8'h61));
      env.submit(d);
      env.expected[$].loose_poison_flag = 1;
      if (env.expected[$].lut_loaded) env.fail(job, "model loads the set again before the flip");
      expect_status(ST_ERROR, 1, 0);
      env.model.luts.invalidate(8'h61);
      run_jobs();
      probe_totals(corrected, uncorrected);
      stop_counting();
      $display("[%s] %s: %0d uncorrectable reads of the copy, record uncorrected %0d",
               env.test_name, job, copy.uncorrected, record_of(d.job_id).uncorrected);
      if (copy.uncorrected == 0) env.fail(job, "no uncorrectable read of the flipped copy");
      if (record_of(d.job_id).uncorrected != uncorrected)
        env.fail(job, $sformatf("record uncorrected expected %0d (reads at the RAMs), actual %0d",
                                uncorrected, record_of(d.job_id).uncorrected));
      check_irq(job, 9'h1 << IRQ_ECC_UNCORR | 9'h1 << IRQ_JOB_ERROR);
      read_elog(infos, indices);
      foreach (infos[i])
        if (infos[i][19:16] == ARR_GM_LUT && infos[i][21:20] == 2'd2 && infos[i][15:0] == d.job_id)
          logged = 1;
      if (!logged) env.fail(job, "no uncorrectable GM LUT entry of the job in the error log");

      // The next job of the set loads it again, flag bit 0 set, bit-exact
      env.submit(tight(env.make_job("noise", 14, 12, 10, FMT_U12, MODE_COMPOSITE, 0, m, 8'h61)));
      if (!env.expected[$].lut_loaded) env.fail(job, "model does not load the dropped set");
      run_jobs();
    endtask

    // A single bright voxel lands in the image where the descriptor matrix puts it, at a
    // front and a back view with sx = 0.6 (DR-11)
    task bright_voxel();
      real yaws[2] = '{30.96, 210.96};
      int signed m[3][4];
      if (env.loopback) return;
      foreach (yaws[v]) begin
        string job = $sformatf("bright voxel, yaw %0.2f", yaws[v]);
        int unsigned nx = 40, ny = 24, nz = 17;
        int voxel[3];
        real expected[2], low[2], high[2], sum, weight[2], peak;
        mvr_ref_desc d;
        mvr_ref_result r;
        mvr_tb_views::oblique(yaws[v], 0.0, m);
        d = env.make_job("bright", nx, ny, nz, FMT_U12, MODE_MIP, 1, m);
        voxel = '{nx / 3, ny / 2, nz / 2};

        // Translate so that the whole volume projects inside the image with a margin
        for (int row = 0; row < 2; row++) begin
          low[row] = 1.0e9;
          high[row] = -1.0e9;
          for (int corner = 0; corner < 8; corner++) begin
            real position = 0.0;
            for (int k = 0; k < 3; k++)
              position += d.m[row][k] / 65536.0 * (((corner >> k) & 1) ? d.n[k] - 1 : 0);
            if (position < low[row]) low[row] = position;
            if (position > high[row]) high[row] = position;
          end
          d.m[row][3] = int'((3.0 - low[row]) * 65536.0) + 1234;
        end
        d.img_width = int'(high[0] - low[0]) + 8;
        d.img_height = int'(high[1] - low[1]) + 8;
        d.img_pitch = (4 * d.img_width + 15) / 16 * 16;
        d.img_base = env.mem.alloc(d.img_pitch * d.img_height, 16);
        env.mem.fill_junk(d.img_base, d.img_pitch * d.img_height, 77);

        // Image position from the matrix alone
        for (int row = 0; row < 2; row++) begin
          expected[row] = d.m[row][3] / 65536.0;
          for (int k = 0; k < 3; k++) expected[row] += d.m[row][k] / 65536.0 * voxel[k];
        end
        env.submit(d);
        r = env.expected[$];
        $display("[%s] %s: dir_neg %0d, sx %0.3f, X0 %0.3f, base plane %0dx%0d, voxel (%0d, %0d, %0d) expected at (%0.2f, %0.2f)",
                 env.test_name, job, r.view.dir_neg, r.view.sx / 16777216.0,
                 r.view.x0 / 268435456.0, r.bw, r.bh, voxel[0], voxel[1], voxel[2], expected[0],
                 expected[1]);
        run_jobs();

        // Red-weighted centroid of the pixels above a quarter of the peak
        peak = 0;
        for (int j = 0; j < d.img_height; j++)
          for (int i = 0; i < d.img_width; i++)
            if (env.mem.rd8(d.img_base + j * d.img_pitch + 4 * i) > peak)
              peak = env.mem.rd8(d.img_base + j * d.img_pitch + 4 * i);
        sum = 0;
        weight = '{0.0, 0.0};
        for (int j = 0; j < d.img_height; j++)
          for (int i = 0; i < d.img_width; i++) begin
            real red = env.mem.rd8(d.img_base + j * d.img_pitch + 4 * i);
            if (red >= peak / 4) begin
              sum += red;
              weight[0] += red * i;
              weight[1] += red * j;
            end
          end
        if (peak == 0) begin
          env.fail(job, "no bright pixel in the image");
          continue;
        end
        $display("[%s] %s: peak %0d, centroid (%0.2f, %0.2f)", env.test_name, job, int'(peak),
                 weight[0] / sum, weight[1] / sum);
        if ((weight[0] / sum - expected[0]) ** 2 + (weight[1] / sum - expected[1]) ** 2 > 0.75 ** 2)
          env.fail(job, $sformatf("bright voxel at (%0.2f, %0.2f), expected (%0.2f, %0.2f)",
                                  weight[0] / sum, weight[1] / sum, expected[0], expected[1]));
      end
    endtask

    // Base planes wider than a strip, so strips end inside the volume, at SS 1, 2 and 4
    // (DR-12), bit-exact
    task strip_ends();
      int unsigned sizes[4][3] = '{'{70, 15, 9}, '{45, 24, 8}, '{72, 9, 5}, '{37, 30, 6}};
      real views[4][2] = '{'{25.0, -18.0}, '{-33.0, 12.0}, '{150.0, 20.0}, '{10.0, 40.0}};
      string phantoms[4] = '{"noise", "sphere", "ramp", "noise"};
      int signed m[3][4];
      foreach (sizes[i]) begin
        mvr_ref_result r;
        mvr_tb_views::oblique(views[i][0], views[i][1], m);
        env.submit(tight(env.make_job(phantoms[i], sizes[i][0], sizes[i][1], sizes[i][2], FMT_U12,
                                      i == 3 ? MODE_MIP : MODE_COMPOSITE, i % 3, m)));
        r = env.expected[$];
        $display("[%s] job %04h: SS %0d, base plane %0dx%0d, %0d strips, last strip %0d rays",
                 env.test_name, r.desc.job_id, 1 << (i % 3), r.bw, r.bh,
                 (r.bw + env.cfg.strip_w - 1) / env.cfg.strip_w, r.bw % env.cfg.strip_w);
        if (r.bw <= env.cfg.strip_w) env.fail("strip ends", "base plane fits one strip");
      end
      run_jobs();
    endtask

    // The first job after reset, with every RAM word scribbled over (DR-9)
    task reset_random_rams();
      int signed m[3][4];
      longint unsigned words = 0;
      if (env.loopback) return;
      mvr_tb_views::oblique(-31.0, 24.0, m);
      env.submit(tight(env.make_job("noise", 24, 20, 12, FMT_U16, MODE_COMPOSITE, 2, m, 8'h21)));
      env.submit(tight(env.make_job("sphere", 40, 17, 9, FMT_U12, MODE_COMPOSITE, 0, m, 8'h22)));
      run_jobs();
      env.reset_dut(6, 0);
      if (env.flipper == null || env.flipper.count() == 0) begin
        env.fail("random RAMs", "no RAM list from the backdoor");
        return;
      end
      for (int entry = 0; entry < env.flipper.count(); entry++)
        for (int word = 0; word < env.flipper.depth(entry); word++) begin
          if (!env.flipper.holds(entry, word)) continue;
          repeat ($urandom_range(3, 1))
            env.flipper.flip(entry, word, $urandom_range(env.flipper.width(entry) - 1, 0));
          words++;
        end
      $display("[%s] random bits flipped in %0d words of %0d RAMs", env.test_name, words,
               env.flipper.count());
      env.configure();
      env.submit(tight(env.make_job("ramp", 24, 20, 12, FMT_U16, MODE_COMPOSITE, 2, m, 8'h21)));
      env.submit(tight(env.make_job("noise", 40, 17, 9, FMT_U12, MODE_COMPOSITE, 0, m, 8'h22)));
      run_jobs();
    endtask

    // Image and base plane against every other region and both rings, overlapping by one
    // beat and touching, then a clean job
    task overlaps();
      string names[7] = '{"volume", "bitmap", "LUT image", "descriptor ring", "record ring",
                           "base plane", "bitmap without skip_en"};
      if (env.loopback) return;
      for (int moved = 0; moved < 2; moved++)
        foreach (names[other]) begin
          if (moved == 1 && other >= 5) continue;
          for (int place = 0; place < 3; place++) begin
            mvr_ref_desc d = small_job();
            longint unsigned base, bytes, size;
            mvr_ref_result r;
            status_e status;
            string job;
            d.skip_en = other == 1;
            case (other)
              0: begin base = d.vol_base; bytes = d.volume_bytes(); end
              1, 6: begin
                base = d.map_base;
                bytes = d.bitmap_region_bytes();
              end
              2: begin base = d.lut_base; bytes = LUT_IMAGE_BYTES; end
              3: begin base = env.ring_base; bytes = longint'(env.ring_size) * DESC_BYTES; end
              4: begin base = env.rec_base; bytes = longint'(env.ring_size) * REC_BYTES; end
              default: begin base = d.bp_base; bytes = d.bp_size; end
            endcase

            // Place the image (or base plane) on the last beat of the other region, just
            // after it, or just before it
            size = moved ? d.bp_size : d.img_pitch * d.img_height;
            case (place)
              0: base = base + bytes - 16;
              1: base = base + bytes;
              default: base = base - size;
            endcase
            base = base / 16 * 16;
            if (moved) d.bp_base = base;
            else d.img_base = base;

            // Forget earlier traffic, so that the check of a rejected job sees only its own
            foreach (env.vox[p]) env.vox[p].clear_logs();
            env.shr.clear_logs();
            env.submit(d);
            r = env.expected[$];
            status = (place == 0 && other != 6) ? STATUS_REJ_OVERLAP : ST_OK;
            job = $sformatf("%s %s %s", moved ? "base plane" : "image",
                            place == 0 ? "overlapping" : (place == 1 ? "after" : "before"),
                            names[other]);
            if (r.status != status)
              env.fail(job, $sformatf("model predicts %s", r.allowed_text()));
            $display("[%s] %s at %010h: expect %s", env.test_name, job, base, r.allowed_text());

            run_jobs();
          end
          clean_job();
        end

      // The image range check comes first when both apply
      begin
        mvr_ref_desc d = small_job();
        d.img_base = d.lut_base;
        d.img_width = 16'hFFF0 / 4;
        d.img_pitch = 16'hFFF0;
        d.img_height = 16'hFFFF;
        env.submit(d);
        expect_status(ST_REJ_RANGE, 0);
        run_jobs();
      end
      clean_job();
    endtask

    // A 9x8x7 job with an 8x8 image and a base-plane buffer of exactly its size, so that
    // either fits in the allocator's guard gap
    function mvr_ref_desc small_job();
      int signed m[3][4];
      mvr_ref_desc d;
      mvr_ref_view view = new();
      mvr_tb_views::oblique(35.0, -25.0, m);
      d = env.make_job("sphere", 9, 8, 7, FMT_U12, MODE_COMPOSITE, 0, m, 8'h7A);
      view.compute(d);
      d.bp_pitch = 16 * ((view.bw + 1) / 2);
      d.bp_size = d.bp_pitch * view.bh;
      d.img_width = 8;
      d.img_height = 8;
      d.img_pitch = 32;
      return d;
    endfunction

    // A voxel burst whose RLAST comes early or late, and a read beat with an ID that is not
    // in flight, each with the abort policy off and on, then a clean job
    task broken_bursts();
      int signed m[3][4];
      mvr_ref_desc d;
      mvr_tb_views::oblique(20.0, 15.0, m);
      if (env.loopback) return;

      // Turn a hang on a broken burst into a fatal error soon
      env.host.write_ok(REG_RSP_TIMEOUT, 20_000);
      foreach (env.vox[p]) env.vox[p].clear_logs();
      for (int policy = 0; policy < 2; policy++)
        for (int variant = 0; variant < 3; variant++) begin
          string names[3] = '{"early RLAST", "late RLAST", "stray ID"};
          string job = $sformatf("%s, policy %0d", names[variant], policy);
          longint unsigned addr;
          int port, reads = 0;
          env.host.write_ok(REG_ABORT_POLICY, policy ? 32'h1 << POLICY_ABORT_AXI : 32'h0);
          env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
          drain_elog();
          foreach (env.vox[p]) env.vox[p].clear_logs();
          d = tight(env.make_job("noise", 16, 14, 12, FMT_U12, MODE_COMPOSITE, 0, m, 8'h7C));

          // Brick (1, 2, 1) sits in slot 4, on voxel port 0
          addr = d.brick_addr(1, 2, 1);
          port = ((1 + 2 + 1) & 7) & 1;
          if (variant < 2) begin
            env.vox[port].rlast_addr = addr;
            env.vox[port].rlast_shift = variant == 0 ? -3 : 2;
            env.vox[port].rlast_armed = 1;
            env.mem.add_poison(addr, d.brick_bytes());
          end
          env.submit(d);
          expect_status(policy ? ST_ABORTED : ST_ERROR, 1, 1);
          if (variant < 2 && !policy && env.expected[$].poisoned_bricks != 1)
            env.fail(job, "model does not poison the broken brick");
          env.doorbell();
          if (variant == 2) begin
            for (int waited = 0; waited < 200_000 && env.vox[0].ar_log_addr.size() < 20; waited += 10)
              wait_cycles(10);
            env.vox[0].stray_armed = 1;
          end
          wait_bounded(job, 300_000);
          env.mem.clear_errors();
          if (variant < 2) begin
            foreach (env.vox[port].ar_log_addr[i]) if (env.vox[port].ar_log_addr[i] == addr) reads++;
            if (env.vox[port].rlast_armed || reads != 1)
              env.fail(job, $sformatf("the broken brick was read %0d times, expected once", reads));
            env.vox[port].rlast_armed = 0;
          end else if (env.vox[0].stray_armed) begin
            env.fail(job, "the stray beat was never sent");
            env.vox[0].stray_armed = 0;
          end else
            $display("[%s] %s: beat with ID %0d at cycle %0d", env.test_name, job,
                     env.vox[0].stray_id, env.vox[0].stray_cycle);
          check_uncorrected(job, d.job_id, 1);
          check_irq(job, 9'h1 << IRQ_AXI_ERROR | 9'h1 << (policy ? IRQ_JOB_ABORT : IRQ_JOB_ERROR));
          if (variant < 2)
            expect_one_axi_entry(job, d.job_id, port ? ARR_AXI_VOX1 : ARR_AXI_VOX0, 32'(addr >> 4));
          else expect_one_axi_entry(job, d.job_id, ARR_AXI_VOX0, 0);
          env.host.write_ok(REG_ABORT_POLICY, 0);
          clean_job(8'h7C);
        end
    endtask

    // Single-bit flips in every word of every GM LUT copy of the loaded set, so that the
    // lanes correct in the same cycles. The record counts every corrected read, the log keeps
    // 16 entries and ELOG_LOST counts the rest. A clearing write during the stream is checked
    // against the probes' event cycles.
    task lost_events();
      int signed m[3][4];
      mvr_ref_desc d;
      int bank, corrected, uncorrected, copies = 0;
      bit [31:0] value, infos[$], indices[$];
      longint offset, cleared_at;
      string job;
      if (env.loopback) return;
      mvr_tb_ram_registry::link();
      env.host.read_ok(ELOG_LOST_OFFSET, value);
      if (value != 0) env.fail("ELOG_LOST", $sformatf("reset value expected 0, actual %0d", value));
      mvr_tb_views::oblique(-25.0, 35.0, m);
      env.submit(tight(env.make_job("noise", 14, 12, 10, FMT_U12, MODE_COMPOSITE, 0, m, 8'h71)));
      run_jobs();
      bank = env.model.luts.active;
      probe_offset(offset);

      for (int pass = 0; pass < 2; pass++) begin
        job = pass ? "ELOG_LOST cleared during the stream" : "events in one cycle";
        drain_elog();
        env.host.write_ok(ELOG_LOST_OFFSET, 0);
        env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
        count_rams(ARR_GM_LUT);
        copies = 0;

        // Flip the words that hold no flip from the first pass, so that none gets two
        foreach (mvr_tb_ram_registry::rams[i]) begin
          mvr_tb_ram ram = mvr_tb_ram_registry::rams[i];
          if (ram.array_id == ARR_GM_LUT && ram.lut_bank == bank) begin
            for (int word = 0; word < ram.depth; word++) if (!ram.holds_flip(word)) ram.plant(word, 1);
            copies++;
          end
        end
        mvr_tb_ram_registry::clear_event_log();
        mvr_tb_ram_registry::log_events = 1;
        d = tight(env.make_job("noise", 14, 12, 10, FMT_U12, MODE_COMPOSITE, 0, m, 8'h71));
        env.submit(d);
        env.expected[$].need_corrected = 1;
        env.doorbell();

        // Clear the counter again and again while the stream runs, the last clear counts
        cleared_at = 0;
        if (pass) begin
          for (int waited = 0; waited < 200_000 && mvr_tb_ram_registry::event_log_cycle.size() < 200;
               waited += 10)
            wait_cycles(10);
          for (int clear = 0; clear < 5; clear++) begin
            wait_cycles($urandom_range(40, 5));
            env.host.write_ok(ELOG_LOST_OFFSET, $urandom);
            cleared_at = mvr_tb_ram_registry::cycle;
          end
        end
        env.wait_and_check();
        mvr_tb_ram_registry::log_events = 0;
        probe_totals(corrected, uncorrected);
        stop_counting();
        env.host.read_ok(ELOG_LOST_OFFSET, value);
        $display("[%s] %s: %0d GM LUT copies flipped, %0d corrected reads at the RAMs, %0d cycles with several, record %0d, ELOG_LOST %0d",
                 env.test_name, job, copies, corrected, mvr_tb_ram_registry::crowded_cycles(),
                 record_of(d.job_id).corrected, value);
        if (copies < 2) env.fail(job, "fewer than two GM LUT copies found");
        if (mvr_tb_ram_registry::crowded_cycles() == 0)
          env.fail(job, "no cycle with several events, the case was not reached");
        if (record_of(d.job_id).corrected != corrected)
          env.fail(job, $sformatf("record corrected expected %0d (reads at the RAMs), actual %0d",
                                  corrected, record_of(d.job_id).corrected));
        check_irq(job, 9'h1 << IRQ_ECC_CORR | 9'h1 << IRQ_ELOG_OVF);

        if (!pass) begin
          // Every event but the 16 logged ones is lost
          read_elog(infos, indices);
          if (infos.size() != 16)
            env.fail(job, $sformatf("error log expected 16 entries, actual %0d", infos.size()));
          if (value != corrected - infos.size())
            env.fail(job, $sformatf("ELOG_LOST expected %0d, actual %0d", corrected - infos.size(),
                                    value));
          foreach (infos[i])
            if (infos[i][15:0] != d.job_id || infos[i][19:16] != ARR_GM_LUT || infos[i][21:20] != 1)
              env.fail(job, $sformatf("error log entry %0d: %08h, expected a corrected GM LUT event of job %04h",
                                      i, infos[i], d.job_id));
          env.host.write_ok(ELOG_LOST_OFFSET, 0);
          env.host.read_ok(ELOG_LOST_OFFSET, value);
          if (value != 0) env.fail(job, $sformatf("ELOG_LOST after a clear expected 0, actual %0d", value));
        end else begin
          // The register and the probes need not agree on the cycle of an event. Accept the
          // first alignment within a few cycles that explains the count, where the events
          // of the clearing cycle are counted after the clear.
          int matched = -99;
          for (int lag = -8; lag <= 24 && matched == -99; lag++) begin
            longint boundary = cleared_at + lag;
            int after = 0, at = 0;
            foreach (mvr_tb_ram_registry::event_log_cycle[i]) begin
              if (mvr_tb_ram_registry::event_log_cycle[i] > boundary) after++;
              if (mvr_tb_ram_registry::event_log_cycle[i] == boundary) at++;
            end
            if (value == after + at) matched = lag;
          end
          if (matched == -99) begin
            int after = 0;
            string around = "";
            foreach (mvr_tb_ram_registry::event_log_cycle[i])
              if (mvr_tb_ram_registry::event_log_cycle[i] > cleared_at) after++;
            for (longint c = cleared_at - 6; c <= cleared_at + 2; c++) begin
              int here = 0;
              foreach (mvr_tb_ram_registry::event_log_cycle[i])
                if (mvr_tb_ram_registry::event_log_cycle[i] == c) here++;
              around = {around, $sformatf(" %0d:%0d", c, here)};
            end
            $display("[%s] %s: events per cycle around the clear:%s", env.test_name, job, around);
            env.fail(job, $sformatf(
                     "ELOG_LOST %0d matches no alignment of the last clear (cycle %0d, %0d events after it, %0d events from cycle %0d to %0d) with the event cycles",
                     value, cleared_at, after, mvr_tb_ram_registry::event_log_cycle.size(),
                     mvr_tb_ram_registry::event_log_cycle[0], mvr_tb_ram_registry::event_log_cycle[$]));
          end
          else
            $display("[%s] %s: ELOG_LOST %0d matches the events from %0d cycles after the clear",
                     env.test_name, job, value, matched);
          drain_elog();
        end
      end
      clean_job(8'h72);
    endtask

    // An AXI error in the last beat of a stage's reads, with a job on each side: the error
    // job counts exactly its own erroring beats and its neighbours count none
    task stage_exits();
      int signed m[3][4];
      string stages[3] = '{"check", "load", "warp"};
      mvr_tb_views::oblique(35.0, -20.0, m);
      if (env.loopback) return;
      clean_job(8'h11);
      foreach (stages[s]) begin
        mvr_ref_desc leading, victim, trailing;
        longint unsigned addr;
        mvr_ref_result r;
        string job = $sformatf("error leaving the %s stage", stages[s]);
        bit [31:0] infos[$], indices[$];
        int beats;
        drain_elog();
        env.shr.clear_logs();
        leading = tight(env.make_job("sphere", 12, 10, 8, FMT_U12, MODE_COMPOSITE, 0, m, 8'h11));
        victim = tight(env.make_job("noise", 12, 10, 8, FMT_U12, MODE_COMPOSITE, 0, m, 8'h12 + 8'(s)));
        trailing = tight(env.make_job("ramp", 12, 10, 8, FMT_U12, MODE_COMPOSITE, 0, m, 8'h11));
        env.submit(leading);
        case (s)
          0: addr = env.ring_base + DESC_BYTES * env.head + DESC_BYTES - 16;
          1: addr = victim.lut_base + LUT_IMAGE_BYTES - 16;
          default: addr = 0;
        endcase
        if (s == 2) begin
          mvr_ref_view view = new();
          view.compute(victim);
          addr = victim.bp_base + (view.bh - 1) * victim.bp_pitch + 16 * ((view.bw + 1) / 2 - 1);
        end
        // Error only the read-back of the last beat, not the job's own base-plane write
        env.mem.add_error(addr, 16, AXI_RESP_SLVERR, 0, s == 2);
        env.submit(victim);
        r = env.expected[$];
        if (s == 1) expect_status(ST_ERROR, 1, 1);
        if (s == 2) expect_status(ST_ERROR, 1, 0);
        env.submit(trailing);
        run_jobs();
        env.mem.clear_errors();
        beats = env.shr.error_beats(addr, 16);
        $display("[%s] %s: %0d erroring beats at %010h", env.test_name, job, beats, addr);
        if (record_of(leading.job_id).uncorrected != 0 || record_of(trailing.job_id).uncorrected != 0)
          env.fail(job, $sformatf("neighbours counted %0d and %0d",
                                  record_of(leading.job_id).uncorrected,
                                  record_of(trailing.job_id).uncorrected));
        if (s != 0) check_uncorrected(job, victim.job_id, beats);
        read_elog(infos, indices);
        if (infos.size() != beats)
          env.fail(job, $sformatf("error log expected %0d entries, actual %0d", beats, infos.size()));
        foreach (infos[i])
          if (infos[i][15:0] != victim.job_id || infos[i][21:20] != 2'd3)
            env.fail(job, $sformatf("error log entry %08h, expected an AXI error of job %04h",
                                    infos[i], victim.job_id));
        if (s == 1) env.model.luts.invalidate(victim.lut_set);
      end
      clean_job(8'h12);
    endtask

    // A stray voxel beat reported in the exact cycle a job leaves the render stage counts for
    // that job as an AXI error but poisons nothing, so record flag bit 1 stays clear
    task stray_exit();
      int signed m[3][4];
      mvr_ref_desc victim, trailing;
      string job = "stray beat in the render stage's exit cycle";
      mvr_tb_views::oblique(25.0, -10.0, m);
      if (env.loopback) return;
      clean_job(8'h21);
      env.host.write_ok(REG_ABORT_POLICY, 0);
      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
      drain_elog();
      victim = tight(env.make_job("noise", 12, 10, 8, FMT_U12, MODE_COMPOSITE, 0, m, 8'h21));
      trailing = tight(env.make_job("ramp", 12, 10, 8, FMT_U12, MODE_COMPOSITE, 0, m, 8'h21));
      env.submit(victim);
      expect_status(ST_ERROR, 1, 1);
      env.submit(trailing);

      // Arm the frontend probe, which sends the beat on voxel port 0 before the exit
      mvr_tb_stage_count::exit_port = env.vox[0];
      mvr_tb_stage_count::exit_sent = 0;
      mvr_tb_stage_count::exit_hits = 0;
      mvr_tb_stage_count::exit_armed = 1;
      run_jobs();
      mvr_tb_stage_count::exit_armed = 0;

      $display("[%s] %s: %0d beat sent with ID %0d, %0d exits with a stray beat, record flags %02h",
               env.test_name, job, mvr_tb_stage_count::exit_sent, env.vox[0].stray_id,
               mvr_tb_stage_count::exit_hits, record_of(victim.job_id).flags);
      if (mvr_tb_stage_count::exit_sent != 1) env.fail(job, "the stray beat was never sent");
      if (mvr_tb_stage_count::exit_hits != 1)
        env.fail(job, "no exit cycle of the render stage carried the stray beat, the case was not reached");
      check_uncorrected(job, victim.job_id, 1);
      if (record_of(victim.job_id).flags[1])
        env.fail(job, "record flag bit 1 expected 0 for a stray beat, actual 1");
      if (record_of(trailing.job_id).uncorrected != 0)
        env.fail(job, $sformatf("the next job counted %0d errors, expected 0",
                                record_of(trailing.job_id).uncorrected));
      check_irq(job, 9'h1 << IRQ_AXI_ERROR | 9'h1 << IRQ_JOB_ERROR);
      expect_one_axi_entry(job, victim.job_id, ARR_AXI_VOX0, 0);
      clean_job(8'h21);
    endtask

    // An uncorrectable ECC error in the reorder buffer on the last voxel beat of a job while
    // the next descriptor is read, with the abort policy off and on
    task last_beat_ecc();
      int signed m[3][4];
      mvr_ref_desc first, again, second;
      longint unsigned last_burst = 0, last_cycle = 0;
      int port = 0, reads = 0, rob_reads = 0, bursts = 0, per_brick;
      longint offset;
      mvr_tb_ram robs[$];
      mvr_tb_views::oblique(20.0, 15.0, m);
      if (env.loopback) return;
      mvr_tb_ram_registry::link();
      env.set_throughput();
      foreach (mvr_tb_ram_registry::rams[i])
        if (mvr_tb_ram_registry::rams[i].array_id == ARR_ROB) robs.push_back(mvr_tb_ram_registry::rams[i]);
      if (robs.size() == 0) begin
        env.fail("last beat ECC", "no reorder buffer RAM found");
        return;
      end

      // Load the set, then count the reorder-buffer reads per brick in a job that loads
      // nothing, and find its last voxel burst
      first = tight(env.make_job("noise", 16, 14, 12, FMT_U12, MODE_COMPOSITE, 0, m));
      env.submit(first);
      run_jobs();
      foreach (env.vox[p]) env.vox[p].clear_logs();
      foreach (robs[i]) begin
        mvr_tb_flip_budget budget = new(1);
        robs[i].arm(3, budget, 0, 0);
        robs[i].reads_seen = 0;
      end
      env.submit(on_view(first, m));
      env.expected[$].loose_poison_flag = 1;
      run_jobs();
      foreach (robs[i]) begin
        rob_reads += robs[i].reads_seen;
        robs[i].disarm();
      end
      foreach (env.vox[p]) begin
        bursts += env.vox[p].ar_log_addr.size();
        foreach (env.vox[p].r_last_addr[i])
          if (env.vox[p].r_last_cycle[i] > last_cycle) begin
            last_cycle = env.vox[p].r_last_cycle[i];
            last_burst = env.vox[p].r_last_addr[i];
            port = p;
          end
      end
      per_brick = bursts ? rob_reads / bursts : 0;
      $display("[%s] %0d reorder-buffer reads for %0d bursts, last burst %010h on %s",
               env.test_name, rob_reads, bursts, last_burst, env.vox[port].name);
      if (per_brick == 0 || rob_reads % bursts != 0) begin
        env.fail("last beat ECC", "reorder-buffer reads are not a whole number per brick");
        return;
      end
      foreach (env.vox[port].ar_log_addr[i]) if (env.vox[port].ar_log_addr[i] == last_burst) reads++;
      if (reads != 1) begin
        env.fail("last beat ECC", "the last brick is read more than once, choose another view");
        return;
      end
      probe_offset(offset);

      for (int policy = 0; policy < 2; policy++) begin
        string job = $sformatf("last-beat ECC error, policy %0d", policy);
        longint unsigned slot_addr, error_at = 0, desc_at = 0, desc_done = 0;
        longint unsigned busy_clear = 0, next_request = 0;
        mvr_tb_flip_budget budget = new(1);
        int uncorrected = 0;
        bit [31:0] status;

        env.host.write_ok(REG_ABORT_POLICY, policy ? 32'h1 << POLICY_ABORT_ECC : 32'h0);
        env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
        drain_elog();
        foreach (env.vox[p]) env.vox[p].clear_logs();
        env.shr.clear_logs();
        env.vox[port].hold_addr = last_burst;
        env.vox[port].hold = 1;
        again = on_view(first, m);
        env.submit(again);
        expect_status(policy ? ST_ABORTED : ST_ERROR, 1, 0);
        env.expected[$].loose_poison_flag = 1;
        env.doorbell();
        second = tight(env.make_job("sphere", 12, 10, 8, FMT_U12, MODE_COMPOSITE, 0, m));
        slot_addr = env.ring_base + DESC_BYTES * env.head;
        env.submit(second);
        for (int waited = 0; waited < 1_000_000 && !env.vox[port].holding(); waited += 10)
          wait_cycles(10);
        if (!env.vox[port].holding()) begin
          env.fail(job, "the held burst was never requested");
          env.vox[port].hold = 0;
          env.wait_and_check();
          return;
        end

        // Let the reorder buffer empty, then flip the word of the held burst's last read
        wait_cycles(64);
        foreach (robs[i]) robs[i].arm(2, budget, per_brick - 1, 0);
        env.doorbell();
        for (int waited = 0; waited < 10_000 && desc_at == 0; waited++) begin
          wait_cycles(1);
          foreach (env.shr.ar_log_addr[i])
            if (env.shr.ar_log_id[i] == 0 && env.shr.ar_log_addr[i] == slot_addr)
              desc_at = env.shr.ar_log_cycle[i];
        end
        env.vox[port].hold = 0;
        for (int poll = 0; poll < 20_000 && busy_clear == 0; poll++) begin
          env.host.read_ok(REG_STATUS, status);
          if (error_at == 0)
            foreach (robs[i]) if (robs[i].uncorrected != 0) error_at = robs[i].last_event_cycle - offset;
          if (error_at != 0 && !status[3]) busy_clear = now();
          if (first_voxel_read(second) != 0) poll = 20_000;
        end
        env.wait_and_check();
        foreach (robs[i]) begin
          uncorrected += robs[i].uncorrected;
          if (error_at == 0 && robs[i].uncorrected != 0) error_at = robs[i].last_event_cycle - offset;
          robs[i].disarm();
          robs[i].faults.delete();
        end
        foreach (env.shr.r_last_addr[i])
          if (env.shr.r_last_id[i] == 0 && env.shr.r_last_addr[i] == slot_addr)
            desc_done = env.shr.r_last_cycle[i];
        if (budget.left != 0 || uncorrected == 0)
          env.fail(job, "the flipped reorder-buffer word was never read");
        else if (error_at <= desc_at || error_at >= desc_done)
          env.fail(job, $sformatf("uncorrectable read at cycle %0d outside the descriptor read, %0d to %0d",
                                  error_at, desc_at, desc_done));
        else
          $display("[%s] %s: uncorrectable read at cycle %0d, descriptor read from %0d to %0d",
                   env.test_name, job, error_at, desc_at, desc_done);
        if (record_of(again.job_id).uncorrected != uncorrected)
          env.fail(job, $sformatf("record uncorrected expected %0d (reads at the RAMs), actual %0d",
                                  uncorrected, record_of(again.job_id).uncorrected));
        check_irq(job, 9'h1 << IRQ_ECC_UNCORR | 9'h1 << (policy ? IRQ_JOB_ABORT : IRQ_JOB_ERROR));

        // Recovery to render_busy at 0, or bounded by the next job's first voxel request
        if (policy && error_at != 0) begin
          longint unsigned recovered = busy_clear;
          next_request = first_voxel_read(second);
          if (recovered == 0) recovered = next_request;
          if (recovered <= error_at) env.fail(job, "no recovery measured");
          else begin
            $display("[%s] %s: recovery %s%0d cycles", env.test_name, job,
                     busy_clear != 0 ? "" : "at most ", recovered - error_at);
            if (recovered - error_at > 1500)
              env.fail(job, $sformatf("recovery %0d cycles, limit 1500", recovered - error_at));
          end
        end
      end
      env.host.write_ok(REG_ABORT_POLICY, 0);
      clean_job();
    endtask

    // Run the error case named by the plusarg
    task error_cases(string name);
      case (name)
        "abort_warp": abort_during_warp();
        "lut_double": lut_double_flip();
        "bright_voxel": bright_voxel();
        "strip_ends": strip_ends();
        "reset_random": reset_random_rams();
        "overlap": overlaps();
        "broken_bursts": broken_bursts();
        "lost_events": lost_events();
        "stage_exits": stage_exits();
        "stray_exit": stray_exit();
        default: last_beat_ecc();
      endcase
    endtask
