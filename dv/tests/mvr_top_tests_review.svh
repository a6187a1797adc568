// Design review cases of the bitmap lines and the walk's hold

    task review_tests(string name);
      case (name)
        "bmp_once": bmp_once();
        "bmp_abort": bmp_abort();
        "bmp_evict": bmp_evict();
        "bmp_double": bmp_double();
        "drop_all": drop_all();
        "drop_all_abort": drop_all_abort();
        default: env.fail("setup", $sformatf("unknown test %s", name));
      endcase
    endtask

    // Find the bitmap lookup's probe
    function mvr_tb_ram bitmap_probe();
      mvr_tb_ram_registry::link();
      foreach (mvr_tb_ram_registry::rams[i])
        if (mvr_tb_ram_registry::rams[i].array_id == ARR_BITMAP) return mvr_tb_ram_registry::rams[i];
      env.fail("setup", "no bitmap line buffer found in the design");
      return null;
    endfunction

    // Sphere job with skip_en along Z, whose neighbouring bricks share bitmap lines from
    // block to block
    function mvr_ref_desc bitmap_job(bit [7:0] lut_set);
      int signed m[3][4];
      mvr_tb_views::axis(2, 1, m);
      return tight(env.make_job("sphere", 40, 36, 32, FMT_U12, MODE_COMPOSITE, 0, m, lut_set, 1));
    endfunction

    // One single-bit flip in a bitmap line, made in the cycle a brick reads the line, counts
    // exactly one corrected event however many later bricks read the line. Jobs run until
    // one of them has a brick reading the flipped line in the cycle right after the flip.
    task bmp_once();
      mvr_tb_ram ram;
      bit back_to_back = 0;
      if (env.loopback) return;
      ram = bitmap_probe();
      if (ram == null) return;
      env.host.write_ok(REG_SCRUB_IVAL, 0);
      for (int attempt = 0; attempt < 4 && !back_to_back; attempt++) begin
        mvr_ref_desc d = bitmap_job(8'h31);
        mvr_tb_flip_budget budget = new(1);
        int logged[array_id_e];
        string label;
        env.submit(d);
        env.expected[$].need_corrected = 1;
        label = $sformatf("bitmap flip, job %04h", d.job_id);

        // Flip at a brick some way into the job
        ram.arm(1, budget, 40 + 25 * attempt, 0);
        ecc_clear();
        ecc_run(label, d.job_id, 2'd1, logged);
        ram.disarm();
        $display("[%s] %s: %0d flips, %0d read, %0d later bricks read the line, %0d of them in the next cycle, %0d corrected events, record corrected %0d",
                 env.test_name, label, ram.flips_made(), ram.flips_read(), ram.rereads,
                 ram.next_cycle_rereads, ram.corrected, env.last_record.corrected);
        if (ram.flips_made() != 1 || ram.flips_read() != 1) begin
          env.fail(label, $sformatf("expected one flip read by its brick, %0d made and %0d read",
                                    ram.flips_made(), ram.flips_read()));
          return;
        end
        if (env.last_record.corrected != 1)
          env.fail(label, $sformatf("record corrected expected 1 (one flip), actual %0d",
                                    env.last_record.corrected));
        if (ram.corrected != 1)
          env.fail(label, $sformatf("ARR_BITMAP corrected events expected 1, actual %0d", ram.corrected));
        if (!logged.exists(ARR_BITMAP) || logged[ARR_BITMAP] != 1)
          env.fail(label, $sformatf("ARR_BITMAP log entries expected 1, actual %0d",
                                    logged.exists(ARR_BITMAP) ? logged[ARR_BITMAP] : 0));
        foreach (ram.faults[k]) env.fail(label, ram.faults[k]);
        ram.faults.delete();
        ecc_irq(label, 9'h011, 9'h100);
        back_to_back = ram.next_cycle_rereads != 0;
      end
      if (!back_to_back) env.fail("bmp_once", "no brick read a flipped line in the cycle after the flip");
    endtask

    // CTRL.abort right after a corrected bitmap read. The aborted job keeps exactly the one
    // event, and the same job run again counts none, because the abort forgets every line.
    task bmp_abort();
      mvr_tb_ram ram;
      mvr_ref_desc d, again;
      mvr_tb_flip_budget budget = new(1);
      int unsigned waited = 0;
      record_t rec;
      if (env.loopback) return;
      ram = bitmap_probe();
      if (ram == null) return;
      env.host.write_ok(REG_SCRUB_IVAL, 0);

      // Load the LUT set first, so that the job renders from its first cycles
      warm_lut(8'h31);
      d = bitmap_job(8'h31);
      env.submit(d);
      env.expected[$].allowed.delete();
      env.expected[$].allowed.push_back(ST_ABORTED);
      env.expected[$].status = ST_ABORTED;
      env.expected[$].allow_corrected = 1;
      again = own_copy(d, 1, 0);
      env.submit(again);
      ecc_clear();

      // Abort as soon as the flipped word's event is seen
      ram.arm(1, budget, 40, 0);
      env.doorbell();
      while (ram.corrected == 0 && waited < 200_000) begin
        wait_cycles(1);
        waited++;
      end
      if (ram.corrected == 0) begin
        env.fail("bmp_abort", "the flipped bitmap word was never read");
        wait_bounded("bmp_abort", 2_000_000);
        return;
      end
      env.host.write_ok(REG_CTRL, 32'h3);
      $display("[%s] CTRL.abort written %0d cycles after the job started, %0d bitmap events by then",
               env.test_name, waited, ram.corrected);
      wait_bounded("bmp_abort", 2_000_000);
      ram.disarm();
      check_irq("bmp_abort", 9'h1 << IRQ_JOB_ABORT | 9'h1 << IRQ_ECC_CORR);
      drain_elog();

      // Exactly one event for the aborted job, none for the job after it
      rec = record_of(d.job_id);
      $display("[%s] aborted job %04h: %s, corrected %0d, %0d later bricks read the line; job %04h corrected %0d",
               env.test_name, d.job_id, rec.status.name(), rec.corrected, ram.rereads, again.job_id,
               record_of(again.job_id).corrected);
      if (rec.corrected != 1)
        env.fail("bmp_abort", $sformatf("aborted job %04h: record corrected expected 1 (one flip), actual %0d",
                                        d.job_id, rec.corrected));
      if (ram.corrected != 1)
        env.fail("bmp_abort", $sformatf("ARR_BITMAP corrected events expected 1, actual %0d",
                                        ram.corrected));
    endtask

    // Single-bit flips early in a wide job of seven strips along Z. Each new strip reads
    // its five bitmap lines into the slots allocated longest ago, so the flipped slots are
    // filled again with other lines after their words were corrected. Each flip counts
    // exactly one event and the image is exact.
    task bmp_evict();
      mvr_tb_ram ram;
      mvr_ref_desc d;
      mvr_tb_flip_budget budget = new(4);
      int signed m[3][4];
      int logged[array_id_e];
      string label;
      if (env.loopback) return;
      ram = bitmap_probe();
      if (ram == null) return;
      env.host.write_ok(REG_SCRUB_IVAL, 0);
      mvr_tb_views::axis(2, 1, m);
      d = tight(env.make_job("sphere", 200, 16, 12, FMT_U12, MODE_COMPOSITE, 0, m, 8'h31, 1));
      env.submit(d);
      env.expected[$].need_corrected = 1;
      label = $sformatf("bitmap flips with lines replaced, job %04h", d.job_id);
      ram.arm(1, budget, 20, 20);
      ecc_clear();
      ecc_run(label, d.job_id, 2'd1, logged);
      ram.disarm();
      $display("[%s] %s: %0d flips, %0d read, %0d later bricks read a flipped line before its next fill, %0d flipped lines filled again, %0d corrected events, record corrected %0d",
               env.test_name, label, ram.flips_made(), ram.flips_read(), ram.rereads, ram.refills,
               ram.corrected, env.last_record.corrected);
      if (ram.flips_made() == 0 || ram.flips_read() != ram.flips_made())
        env.fail(label, $sformatf("%0d flips made and %0d read", ram.flips_made(), ram.flips_read()));
      if (ram.refills == 0)
        env.fail(label, "no flipped line was filled again, so the case was not reached");
      if (env.last_record.corrected != ram.flips_made())
        env.fail(label, $sformatf("record corrected expected %0d (one per flip), actual %0d",
                                  ram.flips_made(), env.last_record.corrected));
      if (ram.corrected != ram.flips_made())
        env.fail(label, $sformatf("ARR_BITMAP corrected events expected %0d, actual %0d",
                                  ram.flips_made(), ram.corrected));
      foreach (ram.faults[k]) env.fail(label, ram.faults[k]);
      ram.faults.delete();
      ecc_irq(label, 9'h011, 9'h100);
    endtask

    // A double-bit flip in a bitmap line is not written back, so every read of the word
    // until the line is filled again counts one uncorrectable event
    task bmp_double();
      mvr_tb_ram ram;
      mvr_ref_desc d;
      mvr_tb_flip_budget budget = new(1);
      int logged[array_id_e];
      string label;
      if (env.loopback) return;
      ram = bitmap_probe();
      if (ram == null) return;
      env.host.write_ok(REG_SCRUB_IVAL, 0);
      env.host.write_ok(REG_ABORT_POLICY, 0);
      d = bitmap_job(8'h31);
      env.submit(d);
      env.expected[$].allowed.delete();
      env.expected[$].allowed.push_back(ST_ERROR);
      env.expected[$].status = ST_ERROR;
      env.expected[$].need_uncorrected = 1;
      env.expected[$].image_defined = 0;
      env.expected[$].loose_poison_flag = 1;
      label = $sformatf("bitmap double-bit flip, job %04h", d.job_id);
      ram.arm(2, budget, 40, 0);
      ecc_clear();
      ecc_run(label, d.job_id, 2'd2, logged);
      ram.disarm();
      $display("[%s] %s: %0d reads of the flipped word, %0d later bricks, %0d uncorrectable events, record uncorrected %0d",
               env.test_name, label, ram.flipped_reads, ram.rereads, ram.uncorrected,
               env.last_record.uncorrected);
      if (ram.flips_made() != 1 || ram.double_read == 0) begin
        env.fail(label, "the double-bit flip was not made or not read");
        return;
      end
      if (ram.rereads == 0) env.fail(label, "no later brick read the flipped line, so the case was not reached");
      if (ram.corrected != 0) env.fail(label, $sformatf("%0d corrected events", ram.corrected));
      if (ram.uncorrected != ram.flipped_reads)
        env.fail(label, $sformatf("ARR_BITMAP uncorrectable events expected %0d (one per read of the word), actual %0d",
                                  ram.flipped_reads, ram.uncorrected));
      if (env.last_record.uncorrected != ram.flipped_reads)
        env.fail(label, $sformatf("record uncorrected expected %0d, actual %0d", ram.flipped_reads,
                                  env.last_record.uncorrected));
      foreach (ram.faults[k]) env.fail(label, ram.faults[k]);
      ram.faults.delete();
      ecc_irq(label, 9'h023, 9'h100);

      // Start from reset, so that the flipped word reaches no later test
      env.reset_dut();
    endtask

    // Dense u12 noise everywhere at threshold 1500, so that every ray of every group turns
    // opaque within a few slices
    function mvr_ref_desc dense_job(int unsigned nx, int unsigned ny, int unsigned nz,
                                    int signed m[3][4]);
      mvr_ref_desc  d = env.make_job("point", nx, ny, nz, FMT_U12, MODE_COMPOSITE, 0, m, 8'h61);
      mvr_tb_volume vol = new(nx, ny, nz, FMT_U12);
      mvr_tb_rng    rng = new(env.seed * 977 + nx * 13 + nz);
      for (int z = 0; z < nz; z++)
        for (int y = 0; y < ny; y++)
          for (int x = 0; x < nx; x++)
            vol.value[vol.index(x, y, z)] = vol.quantise(0.3 + 0.7 * (rng.next() >> 16) / 65535.0);
      vol.write(env.mem, d.vol_base, env.seed + nx);
      vol.write_bitmap(env.mem, d.map_base, 16'h0000);
      d.threshold = 12'd1500;
      return d;
    endfunction

    // A job in which opacity leaves out nearly every group, by the group rule and by strip
    // stops, down to its last block, against its twin without term_skip
    task drop_all();
      int signed m[3][4];
      record_t on, off;
      int unsigned stops;
      real share;
      if (env.loopback) return;
      smooth_lut(8'h61, 4095);
      warm_lut(8'h61);
      mvr_tb_views::oblique(20.0, -10.0, m);
      drop_pair("all opaque", dense_job(56, 28, 28, m), on, off, stops, share);
      if (stops == 0) env.fail("drop_all", "no strip stopped, so the case was not reached");
      if (on.cycles >= off.cycles)
        env.fail("drop_all", $sformatf("%0d cycles with term_skip, not below the %0d without it",
                                       on.cycles, off.cycles));
    endtask

    // CTRL.abort at 10% and 30% of the job's brick reads without opacity skipping, which
    // with term_skip falls early and late in the job, while its walk can be held and its
    // strips stop. Each abort is followed by the same job to its end.
    task drop_all_abort();
      int signed m[3][4];
      mvr_ref_desc base, d;
      int percents[2] = '{10, 30};
      bit aborted;
      if (env.loopback) return;
      smooth_lut(8'h61, 4095);
      warm_lut(8'h61);
      mvr_tb_views::oblique(20.0, -10.0, m);
      base = dense_job(56, 28, 28, m);
      foreach (percents[i]) begin
        d = own_copy(base, 0, 1);
        env.submit(d);
        expect_status(ST_ABORTED, 0, 0);
        env.submit(own_copy(base, 0, 1));
        env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
        env.doorbell();
        abort_midway(d, percents[i], aborted);
        wait_bounded("drop_all_abort", 2_000_000);
        if (aborted) check_irq($sformatf("abort at %0d%%", percents[i]), 9'h1 << IRQ_JOB_ABORT);
      end
    endtask
