// Register rules, watchdogs, image write errors and the overlap wait

    // Check one APB transfer's error response and read data
    task expect_transfer(string label, bit write, bit [APB_ADDR_W-1:0] addr, bit [31:0] wdata,
                         bit [3:0] strb, bit slverr_expected, bit [31:0] rdata_expected = 0);
      bit [31:0] rdata;
      bit slverr;
      env.host.transfer(write, addr, wdata, strb, rdata, slverr);
      $display("[%s] %s: pslverr %0b, prdata %08h", env.test_name, label, slverr, rdata);
      if (slverr != slverr_expected)
        env.fail("register_rules", $sformatf("%s: pslverr expected %0b, actual %0b", label,
                                             slverr_expected, slverr));
      if (!write && rdata != rdata_expected)
        env.fail("register_rules", $sformatf("%s: prdata expected %08h, actual %08h", label,
                                             rdata_expected, rdata));
    endtask

    // Read a register and compare it with its expected value
    task expect_register(string label, bit [APB_ADDR_W-1:0] addr, bit [31:0] value);
      expect_transfer(label, 0, addr, 0, 4'h0, 0, value);
    endtask

    // Wait until STATUS.idle reads 1
    task wait_idle();
      bit [31:0] status;
      for (int poll = 0; poll < 10_000; poll++) begin
        env.host.read_ok(REG_STATUS, status);
        if (status[0]) return;
        wait_cycles(50);
      end
      env.fail("register_rules", "STATUS.idle never read 1");
    endtask

    // Transfers that answer PSLVERR and change nothing, the write-only and clear-on-write
    // registers, and CTRL.abort with no job rendering, each followed by a clean job
    task register_rules();
      bit [31:0] value;
      if (env.loopback) return;
      smoke();

      // Refused transfers while enabled
      expect_transfer("locked RING_BASE_LO", 1, REG_RING_BASE_LO, 32'h0000_1000, 4'hF, 1);
      expect_register("RING_BASE_LO kept", REG_RING_BASE_LO, 32'(env.ring_base) & 32'hFFFF_FF00);
      expect_transfer("locked WIN_LIMIT_LO", 1, REG_WIN_LIMIT_LO, 32'h0, 4'hF, 1);
      expect_register("WIN_LIMIT_LO kept", REG_WIN_LIMIT_LO, 32'(env.win_limit) & 32'hFFFF_FFF0);
      expect_transfer("write to ID", 1, REG_ID, 32'h0, 4'hF, 1);
      expect_register("ID kept", REG_ID, MVR_ID_VALUE);
      expect_transfer("write to RING_TAIL", 1, REG_RING_TAIL, 32'h1, 4'hF, 1);
      expect_transfer("IRQ_ENABLE with pstrb 0011", 1, REG_IRQ_ENABLE, 32'h0, 4'h3, 1);
      expect_register("IRQ_ENABLE kept", REG_IRQ_ENABLE, 32'h1FF);
      expect_transfer("read at ID + 2", 0, REG_ID + 2, 0, 4'h0, 1, 0);
      expect_transfer("write at SCRUB_IVAL + 1", 1, REG_SCRUB_IVAL + 1, 32'h0, 4'hF, 1);
      expect_register("SCRUB_IVAL kept", REG_SCRUB_IVAL, 32'h0400);
      expect_transfer("RING_HEAD at RING_SIZE", 1, REG_RING_HEAD, env.ring_size, 4'hF, 1);
      expect_register("RING_HEAD kept", REG_RING_HEAD, env.head);

      // Write-only and clear-on-write registers
      expect_transfer("read of ELOG_POP", 0, REG_ELOG_POP, 0, 4'h0, 0, 0);
      expect_transfer("pop of an empty log", 1, REG_ELOG_POP, 32'h0, 4'hF, 0);
      expect_register("ELOG_COUNT empty", REG_ELOG_COUNT, 0);
      expect_transfer("clear of ELOG_LOST", 1, REG_ELOG_LOST, 32'hFFFF_FFFF, 4'hF, 0);
      expect_register("ELOG_LOST cleared", REG_ELOG_LOST, 0);
      env.host.read_ok(REG_IRQ_STATUS, value);
      if (!value[IRQ_JOB_DONE])
        env.fail("register_rules", $sformatf("IRQ_STATUS %03h after a job", value[8:0]));
      env.host.write_ok(REG_IRQ_STATUS, 32'h1 << IRQ_JOB_DONE);
      expect_register("IRQ_STATUS after W1C", REG_IRQ_STATUS, value & ~(32'h1 << IRQ_JOB_DONE));
      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);

      // CTRL.abort with no job rendering has no effect, and abort reads 0
      wait_idle();
      env.host.write_ok(REG_CTRL, 32'h3);
      expect_register("CTRL after abort write", REG_CTRL, 32'h1);
      smoke();

      // A second abort write meets the first abort's drain and changes nothing
      begin
        int signed m[3][4];
        mvr_ref_desc d;
        mvr_tb_views::oblique(40.0, 20.0, m);
        d = env.make_job("noise", 28, 28, 24, FMT_U12, MODE_COMPOSITE, 0, m);
        env.submit(d);
        expect_status(ST_ABORTED, 0, 0);
        env.doorbell();
        for (int waited = 0; waited < 400_000 && first_voxel_read(d) == 0; waited += 20)
          wait_cycles(20);
        wait_cycles(200);
        env.host.write_ok(REG_CTRL, 32'h3);
        env.host.write_ok(REG_CTRL, 32'h3);
        env.wait_and_check();
        smoke();
      end

      // With enable clear and idle, RING_SIZE 0 is still refused
      env.host.write_ok(REG_CTRL, 32'h0);
      wait_idle();
      expect_transfer("RING_SIZE 0", 1, REG_RING_SIZE, 32'h0, 4'hF, 1);
      expect_register("RING_SIZE kept", REG_RING_SIZE, env.ring_size);
      env.host.write_ok(REG_CTRL, 32'h1);

      // Scrubbing off, watchdogs and timeouts off, then their reset values again
      env.host.write_ok(REG_SCRUB_IVAL, 0);
      env.host.write_ok(REG_WDOG_LIMIT, 0);
      env.host.write_ok(REG_RSP_TIMEOUT, 0);
      expect_register("SCRUB_IVAL off", REG_SCRUB_IVAL, 0);
      expect_register("WDOG_LIMIT off", REG_WDOG_LIMIT, 0);
      expect_register("RSP_TIMEOUT off", REG_RSP_TIMEOUT, 0);
      smoke();
      env.host.write_ok(REG_SCRUB_IVAL, 32'h0400);
      env.host.write_ok(REG_WDOG_LIMIT, 32'h0100_0000);
      env.host.write_ok(REG_RSP_TIMEOUT, 32'h0010_0000);
      expect_register("JOBS_DONE", REG_JOBS_DONE, env.jobs_submitted);

      // A doorbell while the previous slot's descriptor read is in flight leaves that read
      // alone
      begin
        int signed m[3][4];
        int unsigned reads;
        mvr_tb_views::oblique(50.0, -10.0, m);
        env.submit(env.make_job("ramp", 11, 9, 8, FMT_U12, MODE_COMPOSITE, 1, m));
        reads = env.shr.ar_log_id.size();
        env.host.write_ok(REG_RING_HEAD, env.head);
        for (int waited = 0; waited < 2000 && env.shr.ar_log_id.size() == reads; waited++)
          wait_cycles(1);
        env.submit(env.make_job("sphere", 10, 9, 7, FMT_U8, MODE_COMPOSITE, 0, m));
        env.host.write_ok(REG_RING_HEAD, env.head);
        env.wait_and_check();
      end

      // Six jobs in one doorbell fill the record queue, which never holds more than four
      begin
        int signed m[3][4];
        bit [31:0] status;
        bit [31:0] tail;
        int unsigned most = 0;
        mvr_tb_views::oblique(25.0, 30.0, m);
        repeat (6) env.submit(env.make_job("sphere", 12, 10, 8, FMT_U12, MODE_COMPOSITE, 0, m));
        env.doorbell();
        for (int poll = 0; poll < 200_000; poll++) begin
          env.host.read_ok(REG_STATUS, status);
          if (status[11:8] > most) most = status[11:8];
          env.host.read_ok(REG_RING_TAIL, tail);
          if (tail == env.head) break;
        end
        $display("[%s] STATUS.recq_count reached %0d", env.test_name, most);
        if (most > env.cfg.rec_depth)
          env.fail("register_rules", $sformatf("STATUS.recq_count %0d above %0d", most,
                                               env.cfg.rec_depth));
        env.wait_and_check();
      end
    endtask

    // A strip longer than WDOG_LIMIT aborts its job with ST_WATCHDOG. The stage watchdogs
    // expire only at 16 times the limit, which the short check, load and warp stages of
    // these jobs stay well inside.
    task strip_watchdog();
      int signed m[3][4];
      bit [31:0] status;
      if (env.loopback) return;
      smoke();
      wait_idle();
      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
      env.host.write_ok(REG_WDOG_LIMIT, 1500);
      mvr_tb_views::oblique(30.0, 20.0, m);
      env.submit(env.make_job("noise", 40, 40, 40, FMT_U12, MODE_COMPOSITE, 0, m));
      expect_status(ST_WATCHDOG, 0, 0);
      run_jobs();
      env.host.read_ok(REG_FATAL, status);
      if (status != 0) env.fail("strip_watchdog", $sformatf("FATAL %0d after a strip watchdog", status));
      check_irq("strip watchdog", 9'h1 << IRQ_JOB_ABORT | 9'h1 << IRQ_JOB_DONE);

      // The next job renders as it would have without the abort
      env.host.write_ok(REG_WDOG_LIMIT, 32'h0100_0000);
      env.submit(env.make_job("sphere", 24, 20, 18, FMT_U12, MODE_COMPOSITE, 0, m));
      run_jobs();
    endtask

    // An error response to an image write ends the job in ST_ERROR under either abort
    // policy, because errors of the warp stage never abort. The next job is exact.
    task image_write_errors();
      mvr_ref_desc d;
      longint unsigned addr;
      string job;
      if (env.loopback) return;
      for (int policy = 0; policy < 2; policy++) begin
        job = $sformatf("image write error, policy %0d", policy);
        env.host.write_ok(REG_ABORT_POLICY, policy ? 32'h1 << POLICY_ABORT_AXI : 32'h0);
        env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
        drain_elog();
        d = error_job();
        addr = d.img_base + 2 * d.img_pitch + 16;
        env.mem.add_error(addr, 16, AXI_RESP_SLVERR);
        env.submit(d);
        expect_error(ST_ERROR);
        env.expected[$].image_defined = 0;
        env.submit(error_job());
        run_jobs();
        env.mem.clear_errors();
        check_irq(job, 9'h1 << IRQ_AXI_ERROR | 9'h1 << IRQ_JOB_ERROR);
        check_elog(job, d.job_id, '{ARR_AXI_SHARED}, 0);
      end
      env.host.write_ok(REG_ABORT_POLICY, 0);
    endtask

    // A job whose base plane is the previous job's base plane waits in the load stage until
    // that job's warp and CRC read-back are finished. The first job's base plane and image
    // are overwritten later, so its CRC is checked against the model here.
    task overlap_wait();
      int signed m[3][4];
      mvr_ref_desc first, second;
      mvr_ref_result expected_first;
      record_t rec;
      longint unsigned blocked;
      if (env.loopback) return;
      mvr_tb_views::oblique(40.0, 20.0, m);
      first = warp_heavy_job(m);
      second = first.copy();
      second.kd = (first.kd + 12'h300) % 4096;
      second.img_base = env.mem.alloc(second.img_pitch * second.img_height, 16);
      blocked = mvr_tb_pkg::mvr_tb_stage_count::render_blocked;
      env.submit(first);
      expected_first = env.expected[$];
      expected_first.image_defined = 0;
      env.submit(second);
      run_jobs();
      rec = record_of(first.job_id);
      $display("[%s] first job crc %08h, model %08h, render stage blocked for %0d cycles",
               env.test_name, rec.crc, expected_first.crc,
               mvr_tb_pkg::mvr_tb_stage_count::render_blocked - blocked);
      if (rec.status != ST_OK || rec.crc != expected_first.crc)
        env.fail("overlap_wait", $sformatf("first job %s, crc %08h, model crc %08h",
                                           rec.status.name(), rec.crc, expected_first.crc));
      if (mvr_tb_pkg::mvr_tb_stage_count::render_blocked == blocked)
        env.fail("overlap_wait", "the second job never waited for the first job's warp");
      clean_job();
    endtask

    // Stage watchdogs: a limit of 1 expires each stage's watchdog after 16 cycles of work.
    // The check case sets it before the job; the load and warp cases set it once STATUS
    // shows that stage alone at work. A load stage that only waits for the render stage
    // counts nothing, hence the new LUT set. Each fatal error is cleared by a reset, and a
    // clean job follows.
    task stage_watchdogs();
      fatal_e codes[3] = '{FATAL_WDOG_CHECK, FATAL_WDOG_LOAD, FATAL_WDOG_WARP};
      bit [31:0] masks[3] = '{32'h0, 32'h4, 32'h10};
      int signed m[3][4];
      if (env.loopback) return;
      mvr_tb_views::oblique(40.0, 20.0, m);
      foreach (codes[stage]) begin
        string job = $sformatf("stage watchdog %s", codes[stage].name());
        bit [31:0] status;
        bit [31:0] value;
        env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
        if (stage == 0) env.host.write_ok(REG_WDOG_LIMIT, 1);

        // The load case names a set that no job has loaded, so that its DMA runs long
        if (stage == 1) env.submit(env.make_job("sphere", 16, 14, 12, FMT_U12, MODE_COMPOSITE, 0, m,
                                                8'h6A));
        else env.submit(warp_heavy_job(m));
        env.doorbell();

        // Wait until the stage works alone
        if (stage != 0) begin
          status = 0;
          for (int poll = 0; poll < 100_000 && (status & 32'h1E) != masks[stage]; poll++)
            env.host.read_ok(REG_STATUS, status);
          if ((status & 32'h1E) != masks[stage])
            env.fail(job, $sformatf("STATUS %08h, the stage never worked alone", status));
          env.host.write_ok(REG_WDOG_LIMIT, 1);
        end

        // Wait for the fatal status and its source
        value = 0;
        for (int poll = 0; poll < 200 && !value[5]; poll++) begin
          wait_cycles(20);
          env.host.read_ok(REG_STATUS, value);
        end
        if (!value[5]) env.fail(job, "STATUS.fatal not set");
        env.host.read_ok(REG_FATAL, value);
        $display("[%s] %s: FATAL %0d", env.test_name, job, value[3:0]);
        if (value[3:0] != codes[stage])
          env.fail(job, $sformatf("FATAL expected %0d, actual %0d", codes[stage], value[3:0]));
        env.host.read_ok(REG_IRQ_STATUS, value);
        if (!value[IRQ_FATAL]) env.fail(job, "IRQ_FATAL not set");

        // Reset, then a clean job
        env.reset_dut();
        env.submit(error_job());
        run_jobs();
      end
    endtask
