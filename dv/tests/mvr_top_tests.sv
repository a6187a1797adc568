// Top-level directed and random tests

package mvr_top_tests_pkg;
  import mvr_pkg::*;
  import mvr_tb_pkg::*;

  class mvr_top_tests;
    mvr_tb_env env;

    function new(mvr_tb_env env_value);
      env = env_value;
    endfunction

    task run(string name);
      case (name)
        "smoke": smoke();
        "views": views();
        "dims": dims();
        "modes": modes();
        "supersample": supersample();
        "crop_all": crop_all();
        "reject": reject();
        "lut_sets": lut_sets();
        "registers": registers();
        "random": random_jobs(12);
        "throughput": throughput();
        "frame_256": frame_256();
        "render_warp": render_warp();
        "errors": errors();
        "errors_recovery": recovery();
        "errors_fatal": fatal_timeouts();
        "errors_reset": reset_in_traffic();
        "integrity", "last_beat_error": integrity_tests(name);
        "ecc": ecc();
        "lut_reload": lut_reload();
        "reset_start": reset_start();
        "data_change": data_change();
        "common": common();
        "image": image_views();
        "accuracy": accuracy();
        "bp_write_errors": bp_write_errors();
        "register_rules": register_rules();
        "strip_watchdog": strip_watchdog();
        "image_write_errors": image_write_errors();
        "overlap_wait": overlap_wait();
        "stage_watchdogs": stage_watchdogs();
        "drain_watchdog": drain_watchdog();
        "record_errors": record_errors();
        "status_queue_entry": status_queue_entry();
        "ready_stall": ready_stall();
        "regress": regress();
        "record_timing": record_timing();
        "ring_refusals": ring_refusals();
        "warp_limits": warp_limits();
        "abort_warp", "lut_double", "bright_voxel", "strip_ends", "reset_random", "overlap",
            "broken_bursts", "lost_events", "stage_exits", "stray_exit", "last_beat_ecc":
          error_cases(name);
        "skip_footprint": skip_footprint();
        "skip_errors": skip_errors();
        "term_skip": term_skip();
        "term_stop": term_stop();
        "skip_abort": skip_abort();
        "skip_ecc": skip_ecc();
        "throughput_skip": throughput_skip();
        "skip_sparse": skip_sparse();
        "strip_stop", "strip_stop_super": strip_stop();
        "super_45_ss2", "super_45_ss4", "super_45_near", "super_fit_edge": super45_tests(name);
        "super_axes", "super_axes_back", "super_diagonal", "super_oblique", "super_modes", "super_ss4",
            "super_crop_cut", "super_bdelay", "super_empty", "super_integrity", "super_abort",
            "super_errors", "super_long", "super_cycles", "super_cycles_plain", "super_wide", "super_rand",
            "super_empty_strict", "super_short_strict", "super_stop":
          super_tests(name);
        "drop_rows", "drop_modes", "drop_edges", "drop_super", "drop_abort": drop_tests(name);
        "bmp_once", "bmp_abort", "bmp_evict", "bmp_double", "drop_all", "drop_all_abort":
          review_tests(name);
        "timeout_slow", "timeout_stall", "record_cycles_wait", "record_cycles_busy",
            "shared_read_ids":
          port_tests(name);
        "records_check_order": records_check_order();
        "records_bp_write": records_bp_write();
        "records_flag_poison": records_flag_poison();
        "records_abort_last": records_abort_last();
        "flag_poison_mip": flag_poison_mip();
        "flag_poison_gradient": flag_poison_gradient();
        "status_load_busy": status_load_busy();
        "poison_sweep": poison_sweep();
        "flag_poison_stop": flag_poison_stop();
        "wdog_wait": wdog_wait();
        "desc_order": desc_order();
        "needmap_ecc": needmap_ecc();
        default: env.fail("setup", $sformatf("unknown test %s", name));
      endcase
    endtask

    // Copy a job onto another view, with its own base plane and image but the same volume
    function mvr_ref_desc on_view(mvr_ref_desc base, int signed m[3][4]);
      mvr_ref_desc d = base.copy();
      mvr_ref_view view = new();
      d.m = m;
      d.job_id = 16'(env.jobs_submitted + 16'h0100);
      view.compute(d);
      d.bp_pitch = (8 * view.bw + 15) / 16 * 16 + 16;
      d.bp_size = d.bp_pitch * view.bh;
      d.bp_base = env.mem.alloc(d.bp_size, 16);
      d.img_width = view.bw;
      d.img_height = view.bh;
      d.img_pitch = (4 * d.img_width + 15) / 16 * 16;
      d.img_base = env.mem.alloc(d.img_pitch * d.img_height, 16);
      env.mem.fill_junk(d.bp_base, d.bp_size, env.seed + d.job_id);
      env.mem.fill_junk(d.img_base, d.img_pitch * d.img_height, env.seed + d.job_id + 1);
      return d;
    endfunction

    task run_jobs();
      env.doorbell();
      env.wait_and_check();
    endtask

    function int unsigned now();
      return int'(env.vox[0].cycle);
    endfunction

    task wait_cycles(int unsigned count);
      repeat (count) @(posedge env.host.vif.clk_i);
    endtask

    // Run the target workload with scrubbing at SCRUB_IVAL's reset value
    task throughput();
      bit [31:0] interval;
      if (!env.loopback) begin
        env.host.read_ok(REG_SCRUB_IVAL, interval);
        $display("[%s] SCRUB_IVAL %0d", env.test_name, interval);
        if (interval != 32'h400)
          env.fail("throughput", $sformatf(
                   "SCRUB_IVAL expected its reset value 1024, actual %0d", interval));
      end
      throughput_views(1);
    endtask

    // Three oblique views of a 128-cube 12-bit phantom back to back, one of them with a
    // single group in its last strip, against the 40-cycle full-ready memory
    task throughput_views(bit check_target);
      real views[3][2] = '{'{25.0, -30.0}, '{-35.0, 20.0}, '{3.0, 30.0}};
      int signed m[3][4];
      mvr_ref_desc first, d;
      mvr_ref_desc jobs[3];
      longint unsigned samples = 0;
      longint unsigned start_cycle = 0, end_cycle;
      bit  narrow = 0;
      real percent;

      // Build the volume once and share it
      env.set_throughput();
      mvr_tb_views::oblique(views[0][0], views[0][1], m);
      first = env.make_job("sphere", 128, 128, 128, FMT_U12, MODE_COMPOSITE, 0, m, 8'h70, 0, 0);
      foreach (views[i]) begin
        mvr_tb_views::oblique(views[i][0], views[i][1], m);
        d = on_view(first, m);
        d.skip_en = 0;
        d.term_skip = 0;
        d.threshold = 12'hFFF;
        env.submit(d);
        jobs[i] = d;
        samples += longint'(1 << d.ss_log2) * d.n[0] * d.n[1] * d.n[2];
        begin
          mvr_ref_result r = env.expected[$];
          int unsigned   last_rays = r.bw % env.cfg.strip_w;
          $display("[%s] view %0d: major axis %0d, sx %0.3f, sy %0.3f, last strip %0d rays",
                   env.test_name, i, r.view.major, r.view.sx / 16777216.0,
                   r.view.sy / 16777216.0, last_rays);
          if (last_rays != 0 && last_rays <= env.cfg.npipe) narrow = 1;
        end
      end
      if (!narrow) env.fail("throughput", "no view has a single group in its last strip");
      env.doorbell();
      env.wait_and_check(2000);
      if (env.loopback) return;

      // First descriptor read to the last job's final base-plane write response
      foreach (env.shr.ar_log_id[i])
        if (env.shr.ar_log_id[i] == 0) begin
          start_cycle = env.shr.ar_log_cycle[i];
          break;
        end
      end_cycle = env.shr.last_write_response(jobs[2].bp_base, jobs[2].bp_size);
      if (start_cycle == 0 || end_cycle <= start_cycle) begin
        env.fail("throughput", $sformatf(
                 "no measurement, start %0d, end %0d", start_cycle, end_cycle));
        return;
      end
      percent = 100.0 * samples / (8.0 * (end_cycle - start_cycle));
      $display("[%s] %0d samples in %0d cycles: %0.2f%% of 8 samples per cycle", env.test_name,
               samples, end_cycle - start_cycle, percent);
      if (check_target && percent < 85.0)
        env.fail("throughput", $sformatf("%0.2f%% is below the 85%% target", percent));
    endtask

    // Expect the last submitted job to end with an error response counted
    function void expect_error(status_e status);
      mvr_ref_result r = env.expected[$];
      r.allowed.delete();
      r.allowed.push_back(status);
      r.status = status;
      r.need_uncorrected = 1;
    endfunction

    // Read and clear the interrupt status, and check the bits that must be set
    task check_irq(string job, bit [8:0] must_set);
      bit [31:0] status;
      env.host.read_ok(REG_IRQ_STATUS, status);
      if ((status[8:0] & must_set) != must_set)
        env.fail(job, $sformatf(
                 "IRQ_STATUS expected bits %03h set, actual %03h", must_set, status[8:0]));
      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
    endtask

    // Check that the oldest error log entry is an AXI error of the job, then empty the log
    task check_elog(string job, bit [15:0] job_id, bit [3:0] array_id[$], longint unsigned addr);
      bit [31:0] count, info, index;
      env.host.read_ok(REG_ELOG_COUNT, count);
      if (count == 0) begin
        env.fail(job, "error log expected an entry, actual empty");
        return;
      end
      env.host.read_ok(REG_ELOG_INFO, info);
      env.host.read_ok(REG_ELOG_INDEX, index);
      if (info[15:0] != job_id || info[21:20] != 2'd3 || !(info[19:16] inside {array_id}))
        env.fail(job, $sformatf(
                 "error log entry expected job %04h kind 3, actual %08h", job_id, info));
      if (addr != 0 && index != 32'(addr >> 4))
        env.fail(job, $sformatf("error log index expected %08h, actual %08h", 32'(addr >> 4), index
                 ));
      for (int i = 0; i < count; i++) env.host.write_ok(REG_ELOG_POP, 0);
    endtask

    function mvr_ref_desc error_job(bit [7:0] lut_set = 1);
      int signed m[3][4];
      mvr_tb_views::oblique(35.0, -25.0, m);
      return env.make_job("sphere", 20, 18, 16, FMT_U12, MODE_COMPOSITE, 0, m, lut_set);
    endfunction

    // Error responses, the abort policy, recovery, rejection, fatal timeouts and reset
    task errors();
      mvr_ref_desc d;
      longint unsigned addr;
      string job;

      // Voxel SLVERR on one beat and DECERR on every beat, with the policy off, poison the
      // brick, give ST_ERROR and count each erroring beat
      for (int kind = 0; kind < 2; kind++) begin
        bit [1:0] resp = kind ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
        d = error_job();
        addr = d.brick_addr(2, 2, 2);
        env.mem.add_error(addr + 16 * 3, 16, resp, kind);
        env.submit(d);
        expect_error(ST_ERROR);
        run_jobs();
        job = $sformatf("voxel %s", kind ? "DECERR on every beat" : "SLVERR on beat 3");
        if (!env.loopback) begin
          check_irq(job, 9'h1 << IRQ_AXI_ERROR | 9'h1 << IRQ_JOB_ERROR);
          check_uncorrected(job, d.job_id, env.vox[0].error_beats(addr, d.brick_bytes()) +
                            env.vox[1].error_beats(addr, d.brick_bytes()));
          check_elog(job, d.job_id, '{ARR_AXI_VOX0, ARR_AXI_VOX1}, kind ? addr : addr + 16 * 3);
        end
        env.mem.clear_errors();
      end

      // A LUT read SLVERR on one beat poisons the entries of that beat, and the set stays
      // invalid and reloads
      d = error_job(8'h51);
      addr = d.lut_base + LUT_COLOR_OFFSET + 8 * 4094;
      env.mem.add_error(addr, 16, AXI_RESP_SLVERR);
      env.submit(d);
      expect_error(ST_ERROR);
      run_jobs();
      if (!env.loopback) begin
        check_uncorrected("LUT SLVERR", d.job_id, 1);
        check_elog("LUT SLVERR", d.job_id, '{ARR_AXI_SHARED}, addr);
      end
      env.mem.clear_errors();
      d = error_job(8'h51);
      env.submit(d);
      if (!env.expected[$].lut_loaded) env.fail("LUT SLVERR", "model does not reload the set");
      run_jobs();
      if (!env.loopback) lut_burst_error();

      // Descriptor read errors reject the job, and only an error on the first beat clears
      // its ID: beat 2 alone, beat 0 alone, then every beat
      for (int variant = 0; variant < 3; variant++) begin
        longint unsigned slot = env.ring_base + DESC_BYTES * env.head;
        int beat = (variant == 1) ? 0 : 2;
        d = error_job(8'h52 + 8'(variant));
        env.mem.add_error(slot + 16 * beat, 16, (variant == 1) ? AXI_RESP_DECERR : AXI_RESP_SLVERR,
                          variant == 2);
        env.submit(d);
        run_jobs();
        job = $sformatf("descriptor error, variant %0d", variant);
        if (!env.loopback)
          check_elog(job, (variant == 0) ? d.job_id : 16'h0, '{ARR_AXI_SHARED},
                     (variant == 2) ? slot : slot + 16 * beat);
        env.mem.clear_errors();
      end

      // With the abort policy on the job aborts and the next one is exact
      if (!env.loopback) env.host.write_ok(REG_ABORT_POLICY, 32'h1 << POLICY_ABORT_AXI);
      d = error_job();
      env.mem.add_error(d.brick_addr(2, 1, 2), d.brick_bytes(), AXI_RESP_SLVERR);
      env.submit(d);
      expect_error(ST_ABORTED);
      env.submit(error_job());
      run_jobs();
      if (!env.loopback) check_irq("voxel abort", 9'h1 << IRQ_JOB_ABORT | 9'h1 << IRQ_AXI_ERROR);
      env.mem.clear_errors();

      // A LUT error aborts the load, and the next job of that set loads it again
      d = error_job(8'h56);
      env.mem.add_error(d.lut_base + LUT_GM_OFFSET + 16 * 7, 16, AXI_RESP_DECERR);
      env.submit(d);
      expect_error(ST_ABORTED);

      // The aborted load never reaches the render stage, so the active bank stays
      env.model.luts.active = 1 - env.model.luts.active;
      run_jobs();
      env.mem.clear_errors();
      env.submit(error_job(8'h56));
      run_jobs();
      if (!env.loopback) env.host.write_ok(REG_ABORT_POLICY, 0);

      // A rejected descriptor between two good jobs fetches nothing
      env.submit(error_job());
      d = error_job(8'h57);
      d.skip_en = 1;
      d.bp_pitch = 8;
      env.submit(d);
      env.submit(error_job());
      run_jobs();

      if (env.loopback) return;
      recovery();
      fatal_timeouts();
      reset_in_traffic();
    endtask

    // Recovery from an aborting error, on the 40-cycle full-ready memory. With no job
    // waiting it ends when render_busy reads 0. With a job waiting it ends at that job's
    // first voxel request, less its start latency from a run without the error.
    task recovery();
      mvr_ref_desc first, second;
      longint unsigned error_at, busy_clear, latency, calibration;
      bit [31:0] status;
      int signed m[3][4];
      mvr_tb_views::oblique(40.0, 20.0, m);
      env.set_throughput();
      env.host.write_ok(REG_ABORT_POLICY, 32'h1 << POLICY_ABORT_AXI);

      // Calibrate the start latency of a waiting job
      first  = env.make_job("noise", 40, 40, 40, FMT_U12, MODE_COMPOSITE, 0, m);
      second = env.make_job("sphere", 24, 20, 18, FMT_U12, MODE_COMPOSITE, 0, m);
      env.submit(first);
      env.submit(second);
      run_jobs();
      calibration = env.vox[0].first_read(second.vol_base, second.volume_bytes());
      if (env.vox[1].first_read(
              second.vol_base, second.volume_bytes()
          ) != 0 && (calibration == 0 || env.vox[1].first_read(
              second.vol_base, second.volume_bytes()
          ) < calibration))
        calibration = env.vox[1].first_read(second.vol_base, second.volume_bytes());
      latency = env.shr.last_write_response(first.bp_base, first.bp_size);
      if (calibration == 0 || latency == 0 || calibration < latency) begin
        env.fail("recovery", "start latency not measured");
        return;
      end
      latency = calibration - latency;
      $display("[%s] start latency of a waiting job: %0d cycles", env.test_name, latency);

      // Error with a job waiting
      foreach (env.vox[p]) env.vox[p].clear_logs();
      first  = env.make_job("noise", 40, 40, 40, FMT_U12, MODE_COMPOSITE, 0, m);
      second = env.make_job("sphere", 24, 20, 18, FMT_U12, MODE_COMPOSITE, 0, m);
      env.mem.add_error(first.brick_addr(5, 5, 5), first.brick_bytes(), AXI_RESP_SLVERR);
      env.submit(first);
      expect_error(ST_ABORTED);
      env.submit(second);
      run_jobs();
      env.mem.clear_errors();
      begin
        longint unsigned next = 0;
        error_at = 0;
        foreach (env.vox[p]) begin
          longint unsigned t = env.vox[p].first_read(second.vol_base, second.volume_bytes());
          if (t != 0 && (next == 0 || t < next)) next = t;
          if (env.vox[p].r_error_cycle.size() != 0 &&
              (error_at == 0 || env.vox[p].r_error_cycle[0] < error_at))
            error_at = env.vox[p].r_error_cycle[0];
        end
        if (error_at == 0 || next <= error_at + latency) begin
          env.fail("recovery", $sformatf(
                   "no recovery measured, error %0d, next request %0d", error_at, next));
        end else begin
          $display("[%s] recovery with a waiting job: %0d cycles", env.test_name,
                   next - error_at - latency);
          if (next - error_at - latency > 1500)
            env.fail("recovery", $sformatf(
                     "%0d cycles with a job waiting, limit 1500", next - error_at - latency));
        end
      end

      // Error with no job waiting, while the previous job warps: poll render_busy
      foreach (env.vox[p]) env.vox[p].clear_logs();
      env.submit(env.make_job("sphere", 40, 40, 40, FMT_U12, MODE_COMPOSITE, 0, m));
      first = env.make_job("noise", 40, 40, 40, FMT_U12, MODE_COMPOSITE, 0, m);
      env.mem.add_error(first.brick_addr(6, 4, 5), first.brick_bytes(), AXI_RESP_DECERR);
      env.submit(first);
      expect_error(ST_ABORTED);
      env.doorbell();
      error_at   = 0;
      busy_clear = 0;
      for (int poll = 0; poll < 200_000 && busy_clear == 0; poll++) begin
        if (error_at == 0)
          foreach (env.vox[p])
          if (env.vox[p].r_error_cycle.size() != 0) error_at = env.vox[p].r_error_cycle[0];
        env.host.read_ok(REG_STATUS, status);
        if (error_at != 0 && !status[3]) busy_clear = now();
      end
      env.wait_and_check();
      env.mem.clear_errors();
      if (error_at == 0) env.fail("recovery", "the erroring beat was never returned");
      else begin
        $display("[%s] recovery with no job waiting: %0d cycles", env.test_name,
                 busy_clear - error_at);
        if (busy_clear - error_at > 1500)
          env.fail("recovery", $sformatf(
                   "%0d cycles with no job waiting, limit 1500", busy_clear - error_at));
      end
      env.host.write_ok(REG_ABORT_POLICY, 0);
    endtask

    // A memory that stops answering on each manager in turn is fatal, and reset clears it
    task fatal_timeouts();
      fatal_e codes[3] = '{FATAL_TMO_VOX0, FATAL_TMO_VOX1, FATAL_TMO_SHARED};
      int signed m[3][4];
      mvr_tb_views::oblique(-20.0, 25.0, m);
      for (int port = 0; port < 3; port++) begin
        mvr_tb_axi_sub sub = (port < 2) ? env.vox[port] : env.shr;
        string job = $sformatf("timeout on %s", sub.name);
        bit [31:0] value;
        int requests;
        env.host.write_ok(REG_RSP_TIMEOUT, 2000);
        env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
        sub.stop = 1;
        env.submit(env.make_job("sphere", 20, 20, 12, FMT_U12, MODE_COMPOSITE, 0, m));
        env.doorbell();

        // Wait for the fatal status, then look for requests after it
        value = 0;
        for (int poll = 0; poll < 200 && !value[5]; poll++) begin
          wait_cycles(100);
          env.host.read_ok(REG_STATUS, value);
        end
        if (!value[5]) env.fail(job, "STATUS.fatal not set");
        env.host.read_ok(REG_FATAL, value);
        if (value[3:0] != codes[port])
          env.fail(job, $sformatf("FATAL expected %0d, actual %0d", codes[port], value[3:0]));
        env.host.read_ok(REG_IRQ_STATUS, value);
        if (!value[IRQ_FATAL]) env.fail(job, "IRQ_FATAL not set");
        if (env.ctrl.irq !== 1'b1) env.fail(job, "interrupt not raised");
        requests = 0;
        foreach (env.vox[p]) requests += env.vox[p].ar_log_addr.size();
        requests += env.shr.ar_log_addr.size() + env.shr.aw_log_addr.size();
        wait_cycles(500);
        foreach (env.vox[p]) requests -= env.vox[p].ar_log_addr.size();
        requests -= env.shr.ar_log_addr.size() + env.shr.aw_log_addr.size();
        if (requests != 0)
          env.fail(job, $sformatf("%0d requests after the fatal error", -requests));
        $display("[%s] %s: fatal source %0d, interrupt raised", env.test_name, sub.name,
                 codes[port]);

        // Reset, then a clean job
        sub.stop = 0;
        env.reset_dut();
        env.submit(error_job());
        run_jobs();
      end
    endtask

    // Reset in the middle of traffic, an APB access in the first cycle after it, a clean job
    task reset_in_traffic();
      bit [31:0] id;
      bit slverr;
      int signed m[3][4];
      mvr_tb_views::oblique(60.0, -15.0, m);
      env.submit(env.make_job("noise", 40, 36, 30, FMT_U16, MODE_COMPOSITE, 1, m));
      env.submit(env.make_job("sphere", 30, 36, 20, FMT_U8, MODE_COMPOSITE, 0, m));
      env.doorbell();
      while (env.vox[0].beats_read < 160) wait_cycles(10);
      env.reset_dut(3, 0);

      // The shared port holds b_ready high from the first edge out of reset
      fork
        begin
          @(posedge env.host.vif.clk_i);
          if (!env.shr.vif.req.b_ready)
            env.fail("reset in traffic", "shared b_ready low at the first edge after reset");
        end
      join_none
      env.host.transfer(0, REG_ID, 0, 0, id, slverr, 1);
      if (id != MVR_ID_VALUE || slverr)
        env.fail("reset in traffic", $sformatf(
                 "ID read in the first cycle after reset: %08h, slverr %0b", id, slverr));
      env.configure();
      env.submit(error_job());
      run_jobs();
    endtask

    // A reload whose LUT read fails bars the old copy, and the next job of the set loads
    // the edited table, with the abort policy off (one beat errors) and on (every beat of
    // the burst errors)
    task lut_reload();
      int signed   m [3][4];
      mvr_ref_desc d;
      mvr_tb_views::oblique(15.0, 35.0, m);
      for (int policy = 0; policy < 2; policy++) begin
        bit [7:0] set_id = 8'hC0 + 8'(policy);
        string job = $sformatf("failed reload, policy %0d", policy);
        if (!env.loopback) env.host.write_ok(REG_ABORT_POLICY, policy ? 32'h2 : 32'h0);

        // Load the set, then edit it in place and ask for a reload that fails
        env.submit(env.make_job("sphere", 9, 8, 7, FMT_U12, MODE_COMPOSITE, 0, m, set_id));
        run_jobs();
        if (!env.loopback) check_lut_reads(set_id);
        env.edit_lut(set_id, 1);
        d = env.make_job("sphere", 9, 8, 7, FMT_U12, MODE_COMPOSITE, 0, m, set_id);
        d.reload = 1;
        env.mem.add_error(d.lut_base + LUT_REFL_OFFSET + 16 * 20, 16, AXI_RESP_SLVERR, policy);
        env.submit(d);
        expect_error(policy ? ST_ABORTED : ST_ERROR);
        if (policy) env.model.luts.active = 1 - env.model.luts.active;
        run_jobs();
        if (!env.loopback)
          check_uncorrected(job, d.job_id, env.shr.error_beats(d.lut_base, LUT_IMAGE_BYTES));
        env.mem.clear_errors();

        // The next job of the set loads the new table
        d = env.make_job("sphere", 9, 8, 7, FMT_U12, MODE_COMPOSITE, 0, m, set_id);
        env.submit(d);
        if (!env.expected[$].lut_loaded) env.fail(job, "model does not load the set again");
        run_jobs();
      end
      if (!env.loopback) env.host.write_ok(REG_ABORT_POLICY, 0);
      lut_sets();
    endtask

    // The load reads every beat of the LUT image, the padding after the reflectance
    // table included
    function void check_lut_reads(bit [7:0] set_id);
      longint unsigned base = env.lut_image(set_id);
      int beats = LUT_IMAGE_BYTES / 16;
      bit seen[] = new[beats];
      foreach (env.shr.ar_log_addr[i])
      if (env.shr.ar_log_id[i] == 1)
        for (
            longint unsigned a = env.shr.ar_log_addr[i];
            a < env.shr.ar_log_addr[i] + env.shr.ar_log_bytes[i];
            a += 16
        )
        if (a >= base && a < base + LUT_IMAGE_BYTES) seen[(a-base)/16] = 1;
      foreach (seen[i])
      if (!seen[i]) begin
        env.fail("LUT load", $sformatf(
                 "beat %0d of %0d of the LUT image (offset %0d) never read", i, beats, 16 * i));
        return;
      end
    endfunction

    // Scribble over every listed RAM, so that a job that reads a word it did not write
    // sees junk. Without a list the simulator's start state is all there is.
    task scribble_rams(int words_per_ram);
      if (env.flipper == null || env.flipper.count() == 0) begin
        $display("[%s] no backdoor list, RAMs keep the simulator's start state", env.test_name);
        return;
      end
      for (int entry = 0; entry < env.flipper.count(); entry++)
        for (int i = 0; i < words_per_ram; i++) begin
          int addr;
          do addr = $urandom_range(env.flipper.depth(entry) - 1, 0);
          while (!env.flipper.holds(entry, addr));
          env.flipper.flip(entry, addr, $urandom_range(env.flipper.width(entry) - 1, 0));
        end
    endtask

    // The first job after reset is exact whatever the RAMs held, also after a reset that
    // left stale data in them
    task reset_start();
      int signed m[3][4];
      mvr_tb_views::oblique(31.0, -28.0, m);
      env.submit(env.make_job("noise", 23, 19, 14, FMT_U12, MODE_COMPOSITE, 0, m));
      run_jobs();
      env.submit(env.make_job("sphere", 40, 12, 9, FMT_U16, MODE_COMPOSITE, 1, m));
      run_jobs();
      env.reset_dut(6, 0);
      scribble_rams(200);
      env.configure();
      env.submit(env.make_job("ramp", 23, 19, 14, FMT_U12, MODE_COMPOSITE, 0, m));
      run_jobs();
    endtask

    // A job after a job of the same shape with other data, at a steep shear so that some
    // groups meet their rows late
    task data_change();
      int signed m[3][4];
      string phantoms[3] = '{"noise", "sphere", "ramp"};
      mvr_tb_views::oblique(31.0, 20.0, m);
      foreach (phantoms[i])
        env.submit(env.make_job(phantoms[i], 37, 21, 13, FMT_U12, MODE_COMPOSITE, 0, m));
      run_jobs();
      mvr_tb_views::oblique(-31.0, -20.0, m);
      foreach (phantoms[i]) begin
        env.submit(env.make_job(phantoms[2-i], 37, 21, 13, FMT_U8, MODE_COMPOSITE, 1, m));
        run_jobs();
      end
    endtask

    // Run one fixed set of jobs in every configuration, so the digests can be compared
    task common();
      int signed m[3][4];
      bit [31:0] digest = 0;
      int views[4][2] = '{'{20, 30}, '{125, -40}, '{-60, 10}, '{200, 55}};
      int unsigned sizes[4][3] = '{'{33, 17, 9}, '{70, 5, 12}, '{16, 40, 6}, '{1, 21, 13}};
      env.seed = 1;
      foreach (views[i]) begin
        mvr_tb_views::oblique(views[i][0], views[i][1], m);
        env.submit(env.make_job(
                   i % 2 ? "noise" : "sphere",
                   sizes[i][0],
                   sizes[i][1],
                   sizes[i][2],
                   2'(i % 3),
                   2'(i == 3 ? MODE_MIP : MODE_COMPOSITE),
                   i % 3,
                   m,
                   8'(i % 2 + 1)
                   ));
        digest = digest * 33 + env.expected[$].crc;
      end
      mvr_tb_views::axis(0, -1, m);
      env.submit(env.make_job("ramp", 65, 9, 7, FMT_U12, MODE_COMPOSITE, 2, m));
      digest = digest * 33 + env.expected[$].crc;
      mvr_tb_views::diagonal(1, 1, m);
      env.submit(env.make_job("sphere", 35, 31, 10, FMT_U16, MODE_MINIP, 0, m));
      digest = digest * 33 + env.expected[$].crc;
      run_jobs();
      $display("[%s] digest of the expected CRCs: %08h", env.test_name, digest);
    endtask

    // One small 12-bit volume, composite, axis-aligned, SS 1
    task smoke();
      int signed m[3][4];
      mvr_tb_views::axis(2, 1, m);
      env.submit(env.make_job("sphere", 12, 10, 8, FMT_U12, MODE_COMPOSITE, 0, m));
      env.doorbell();
      env.wait_and_check();
    endtask

    // Axis-aligned and 45-degree views, the base plane flipping from job to job
    task views();
      int signed m[3][4];
      for (int view_axis = 0; view_axis < 3; view_axis++)
        for (int sign = 1; sign >= -1; sign -= 2) begin
          mvr_tb_views::axis(view_axis, sign, m);
          env.submit(env.make_job("noise", 13, 11, 9, FMT_U12, MODE_COMPOSITE, 0, m));
          mvr_tb_views::diagonal((view_axis + 1) % 3, -sign, m);
          env.submit(env.make_job("sphere", 10, 14, 7, FMT_U16, MODE_COMPOSITE, 0, m));
        end
      env.doorbell();
      env.wait_and_check();
    endtask

    // Sizes that are not multiples of a brick or a strip, down to one voxel
    task dims();
      int unsigned sizes[8][3] = '{
          '{1, 9, 6},
          '{7, 1, 5},
          '{6, 5, 1},
          '{1, 1, 1},
          '{33, 3, 5},
          '{17, 21, 2},
          '{65, 2, 3},
          '{5, 70, 4}
      };
      int signed m[3][4];
      foreach (sizes[i]) begin
        mvr_tb_views::oblique(20.0 + 45 * i, (i % 2) ? 25.0 : -35.0, m);
        env.submit(env.make_job(
                   "noise", sizes[i][0], sizes[i][1], sizes[i][2], FMT_U8, MODE_COMPOSITE, i % 3, m
                   ));
      end
      env.doorbell();
      env.wait_and_check();
    endtask

    task modes();
      int signed m[3][4];
      mvr_tb_views::oblique(200.0, 30.0, m);
      env.submit(env.make_job("sphere", 14, 12, 10, FMT_U12, MODE_MIP, 0, m));
      env.submit(env.make_job("noise", 14, 12, 10, FMT_U12, MODE_MINIP, 1, m));
      env.submit(env.make_job("ramp", 9, 12, 10, FMT_U16, MODE_MIP, 2, m));
      env.doorbell();
      env.wait_and_check();
    endtask

    task supersample();
      int signed m[3][4];
      mvr_tb_views::oblique(-70.0, 15.0, m);
      env.submit(env.make_job("sphere", 15, 11, 9, FMT_U12, MODE_COMPOSITE, 1, m, 1, 1));
      mvr_tb_views::oblique(110.0, -40.0, m);
      env.submit(env.make_job("ramp", 12, 10, 11, FMT_U16, MODE_COMPOSITE, 2, m));
      env.doorbell();
      env.wait_and_check();
    endtask

    // A crop slab that removes every sample gives an all-zero base plane in every mode
    task crop_all();
      int signed m[3][4];
      mvr_tb_views::oblique(30.0, 20.0, m);
      for (int mode = 0; mode < 3; mode++) begin
        mvr_ref_desc d = env.make_job("sphere", 11, 9, 8, FMT_U12, 2'(mode), 0, m);
        d.crop = CROP_INSIDE;
        d.crop_lo = '{16'sh1000, 16'sh1000, 16'sh1000};
        d.crop_hi = '{16'sh1100, 16'sh1100, 16'sh1100};
        env.submit(d);
        d = env.make_job("sphere", 11, 9, 8, FMT_U12, 2'(mode), 0, m);
        d.crop = CROP_OUTSIDE;
        d.crop_lo = '{-16'sh0400, -16'sh0400, -16'sh0400};
        d.crop_hi = '{16'sh0400, 16'sh0400, 16'sh0400};
        env.submit(d);
      end

      // Confirm the prediction itself is empty, so the check cannot pass on a wrong model
      foreach (env.expected[i])
        foreach (env.expected[i].pixel[p])
          if (env.expected[i].pixel[p] != 0) begin
            env.fail("crop_all", "model predicts a nonzero pixel with every sample cropped");
            break;
          end
      env.doorbell();
      env.wait_and_check();
    endtask

    // Rejected descriptors between good ones
    task reject();
      int signed   m [3][4];
      mvr_ref_desc d;
      mvr_tb_views::oblique(40.0, 30.0, m);
      env.submit(env.make_job("sphere", 10, 9, 8, FMT_U12, MODE_COMPOSITE, 0, m));
      for (int fault = 0; fault < 11; fault++) begin
        d = env.make_job("noise", 10, 9, 8, FMT_U12, MODE_COMPOSITE, 0, m, 8'(40 + fault), 1);
        case (fault)
          0: d.n[1] = 0;
          1: d.format = 2'd3;
          2: d.ss_log2 = 2'd3;
          3: d.vol_base += 64;
          4: d.reserved0 = 2'b01;
          5: for (int c = 0; c < 4; c++) d.m[0][c] = d.m[1][c];
          6: d.m[2][1] = 32'sh0080_0000;
          7: d.bp_size = 64;
          8: d.vol_base = env.win_limit + 64'h1000;
          9: begin
            d.img_width = 16;
            d.img_pitch = 32;
          end
          default: d.img_base = env.win_limit + 64'h1000;
        endcase
        env.submit(d);
        env.submit(env.make_job("ramp", 9, 8, 7, FMT_U16, MODE_COMPOSITE, 0, m));
      end
      env.doorbell();
      env.wait_and_check();
    endtask

    // LUT sets A, A, B, A, B with in-place edits, without and with reload
    task lut_sets();
      int signed m[3][4];
      bit [7:0] sequence_[5] = '{8'hA0, 8'hA0, 8'hB0, 8'hA0, 8'hB0};
      mvr_tb_views::oblique(15.0, 35.0, m);
      for (int reload = 0; reload < 2; reload++)
        foreach (sequence_[i]) begin
          mvr_ref_desc d = env.make_job(
              "sphere", 9, 8, 7, FMT_U12, MODE_COMPOSITE, 0, m, sequence_[i]
          );
          d.reload = reload;
          env.edit_lut(sequence_[i], 10 * reload + i + 1);
          env.submit(d);
          env.doorbell();
          env.wait_and_check();
        end
    endtask

    // Identification registers and an unmapped address
    task registers();
      bit [31:0] value;
      bit slverr;
      if (env.loopback) return;
      env.host.read_ok(REG_ID, value);
      if (value != MVR_ID_VALUE)
        env.fail("registers", $sformatf("ID expected %08h, actual %08h", MVR_ID_VALUE, value));
      env.host.read_ok(REG_BUILD, value);
      if (value != {8'(env.cfg.vox_outstanding), 8'(env.cfg.rec_depth), 8'(env.cfg.strip_w), 8'(env.cfg.npipe)})
        env.fail("registers", $sformatf("BUILD actual %08h", value));
      env.host.read_ok(REG_BUILD_DIM, value);
      if (value != {16'h0100, 16'(env.cfg.max_dim)})
        env.fail("registers", $sformatf(
                 "BUILD_DIM expected %08h, actual %08h", {16'h0100, 16'(env.cfg.max_dim)}, value));
      env.host.read(12'hFF0, value, slverr);
      if (!slverr || value != 0)
        env.fail("registers", $sformatf("unmapped read %08h, slverr %0b", value, slverr));
      smoke();
    endtask

    // Random descriptors over formats, modes, views and options
    task random_jobs(int count);
      int signed m[3][4];
      for (int i = 0; i < count; i++) begin
        mvr_ref_desc d;
        int unsigned
            nx = $urandom_range(20, 1), ny = $urandom_range(20, 1), nz = $urandom_range(12, 1);
        string phantoms[4] = '{"sphere", "ramp", "noise", "point"};
        case ($urandom_range(
            2, 0
        ))
          0: mvr_tb_views::axis($urandom_range(2, 0), $urandom_range(1, 0) ? 1 : -1, m);
          1: mvr_tb_views::diagonal($urandom_range(2, 0), $urandom_range(1, 0) ? 1 : -1, m);
          default: mvr_tb_views::oblique($urandom_range(359, 0), $urandom_range(120, 0) - 60.0, m);
        endcase
        d = env.make_job(
            phantoms[$urandom_range(
                3, 0
            )],
            nx,
            ny,
            nz,
            2'($urandom_range(
                2, 0
            )),
            2'($urandom_range(
                2, 0
            )),
            $urandom_range(
                2, 0
            ),
            m,
            8'($urandom_range(
                3, 0
            )),
            $urandom_range(
                1, 0)
        );
        d.threshold = 12'($urandom_range(4095, 2048));
        d.gm_shift = 4'($urandom_range(12, 6));
        if ($urandom_range(3, 0) == 0) begin
          d.crop = 2'($urandom_range(2, 1));
          foreach (d.crop_lo[k]) begin
            d.crop_lo[k] = 16'($urandom_range(16 * 8, 0)) - 16'sd16;
            d.crop_hi[k] = d.crop_lo[k] + 16'($urandom_range(16 * 12, 0));
          end
        end
        if ($urandom_range(3, 0) == 0) begin
          d.cut = 2'($urandom_range(2, 1));
          d.cut_a = 16'sh2000;
          d.cut_b = -16'sh1000;
          d.cut_c = 16'sh0800;
          d.cut_near = -32'sd20 <<< 18;
          d.cut_far = 32'sd30 <<< 18;
        end
        env.submit(d);
        if (i % 4 == 3) begin
          env.doorbell();
          env.wait_and_check();
        end
      end
      env.doorbell();
      env.wait_and_check();
    endtask

`include "mvr_top_tests_accuracy.svh"
`include "mvr_top_tests_integrity.svh"
`include "mvr_top_tests_ecc.svh"
`include "mvr_top_tests_errpath.svh"
`include "mvr_top_tests_perf.svh"
`include "mvr_top_tests_errcases.svh"
`include "mvr_top_tests_skip.svh"
`include "mvr_top_tests_skip2.svh"
`include "mvr_top_tests_super45.svh"
`include "mvr_top_tests_super.svh"
`include "mvr_top_tests_super_rand.svh"
`include "mvr_top_tests_plan.svh"
`include "mvr_top_tests_cover.svh"
`include "mvr_top_tests_regress.svh"
`include "mvr_top_tests_drop.svh"
`include "mvr_top_tests_review.svh"
`include "mvr_top_tests_spec_gaps.svh"
`include "mvr_top_tests_image.svh"
`include "mvr_top_tests_ports.svh"
`include "mvr_top_tests_status.svh"
`include "mvr_top_tests_records.svh"
`include "mvr_top_tests_poison.svh"
`include "mvr_top_tests_poison_sweep.svh"
`include "mvr_top_tests_poison_stop.svh"
`include "mvr_top_tests_waits.svh"
`include "mvr_top_tests_needmap.svh"
  endclass
endpackage
