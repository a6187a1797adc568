// Drain watchdog, record write errors and voxel read stalls

    // Count the address requests of every port
    function int requests_seen();
      int count = env.shr.ar_log_addr.size() + env.shr.aw_log_addr.size();
      foreach (env.vox[p]) count += env.vox[p].ar_log_addr.size();
      return count;
    endfunction

    // Compare a job's base plane in memory with the model, up to its first wrong pixel
    function void check_pixels(string job, mvr_ref_result r);
      for (int v = 0; v < r.bh; v++)
        for (int u = 0; u < r.bw; u++)
          if (env.mem.rd(r.desc.bp_base + v * r.desc.bp_pitch + 8 * u, 8) != r.pixel[v*r.bw+u]) begin
            env.fail(job, $sformatf("pixel (u %0d, v %0d) expected %016h, actual %016h", u, v,
                                    r.pixel[v*r.bw+u],
                                    env.mem.rd(r.desc.bp_base + v * r.desc.bp_pitch + 8 * u, 8)));
            return;
          end
    endfunction

    // An aborted job cannot finish its render drain while voxel port 0 withholds its read
    // data, so the drain watchdog expires after 16 * WDOG_LIMIT cycles of the drain. The engine
    // turns fatal, writes no record and requests nothing more, and it still takes the late
    // read data. A reset clears the fatal state, and a clean job follows.
    task drain_watchdog();
      localparam int unsigned LIMIT = 64;
      string job = "drain watchdog";
      mvr_ref_desc d;
      bit [31:0] status, value, tail, done;
      longint unsigned abort_at, fatal_at;
      int requests, pending;
      if (env.loopback) return;
      clean_job(8'h7D);
      env.host.write_ok(REG_RSP_TIMEOUT, 100_000);
      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
      drain_elog();
      env.host.read_ok(REG_RING_TAIL, tail);
      env.host.read_ok(REG_JOBS_DONE, done);

      // Start a job and wait until it renders alone with bursts open on port 0
      d = small_job_of("noise", 28, 24, 20, 8'h7D);
      env.submit(d);
      env.doorbell();
      status = 0;
      for (int poll = 0; poll < 100_000; poll++) begin
        env.host.read_ok(REG_STATUS, status);
        if ((status & 32'h1E) == 32'h8 && env.vox[0].reads.size() >= 2) break;
      end
      if ((status & 32'h1E) != 32'h8 || env.vox[0].reads.size() < 2) begin
        env.fail(job, $sformatf("STATUS %08h with %0d bursts open on voxel port 0", status,
                                env.vox[0].reads.size()));
        return;
      end

      // Stop port 0, abort the job and shorten the watchdog
      env.vox[0].stop = 1;
      wait_cycles(50);
      env.host.write_ok(REG_CTRL, 32'h3);
      abort_at = now();
      env.host.write_ok(REG_WDOG_LIMIT, LIMIT);

      // Wait for the interrupt, which only the fatal status can raise here
      for (int waited = 0; waited < 16 * LIMIT + 4000 && env.ctrl.irq !== 1'b1; waited++)
        wait_cycles(1);
      fatal_at = now();
      $display("[%s] %s: interrupt %0d cycles after the abort, limit 16 * %0d", env.test_name, job,
               fatal_at - abort_at, LIMIT);
      if (env.ctrl.irq !== 1'b1) env.fail(job, "no interrupt after the abort");
      else if (fatal_at - abort_at < 16 * LIMIT - 16 || fatal_at - abort_at > 16 * LIMIT + 256)
        env.fail(job, $sformatf("interrupt %0d cycles after the abort, expected about %0d",
                                fatal_at - abort_at, 16 * LIMIT));

      // Check the fatal source, status and interrupt bits
      env.host.read_ok(REG_STATUS, value);
      if (!value[5]) env.fail(job, $sformatf("STATUS.fatal not set, STATUS %08h", value));
      env.host.read_ok(REG_FATAL, value);
      $display("[%s] %s: FATAL %0d", env.test_name, job, value[3:0]);
      if (value[3:0] != FATAL_WDOG_DRAIN)
        env.fail(job, $sformatf("FATAL expected %0d, actual %0d", FATAL_WDOG_DRAIN, value[3:0]));
      env.host.read_ok(REG_IRQ_STATUS, value);
      if (value[8:0] != 9'h1 << IRQ_FATAL)
        env.fail(job, $sformatf("IRQ_STATUS expected %03h, actual %03h", 9'h1 << IRQ_FATAL,
                                value[8:0]));

      // Check that nothing is requested and no record is written after the fatal error
      requests = requests_seen();
      wait_cycles(2000);
      if (requests_seen() != requests)
        env.fail(job, $sformatf("%0d requests after the fatal error", requests_seen() - requests));

      // Restart the port and check that the late read data is taken. Only an address that
      // was presented before the fatal error may still be accepted.
      pending = env.vox[0].vif.req.ar_valid;
      requests = requests_seen();
      env.vox[0].stop = 0;
      wait_cycles(1000);
      if (env.vox[0].outstanding() != 0)
        env.fail(job, $sformatf("%0d bursts on voxel port 0 not taken after the fatal error",
                                env.vox[0].outstanding()));
      if (requests_seen() - requests > pending)
        env.fail(job, $sformatf("%0d requests accepted after the port restarted, %0d presented",
                                requests_seen() - requests, pending));
      env.host.read_ok(REG_RING_TAIL, value);
      if (value != tail) env.fail(job, $sformatf("RING_TAIL moved from %0d to %0d", tail, value));
      env.host.read_ok(REG_JOBS_DONE, value);
      if (value != done) env.fail(job, $sformatf("JOBS_DONE moved from %0d to %0d", done, value));
      env.host.read_ok(REG_FATAL, value);
      if (value[3:0] != FATAL_WDOG_DRAIN)
        env.fail(job, $sformatf("FATAL changed to %0d", value[3:0]));

      // Reset, then a clean job
      env.reset_dut();
      env.host.read_ok(REG_FATAL, value);
      if (value != 0) env.fail(job, $sformatf("FATAL %0d after reset", value));
      clean_job(8'h7D);
    endtask

    // An error response to a record write is logged for its job and raises IRQ_AXI_ERROR.
    // The tail still advances, JOBS_DONE counts the record, and no record counts the error.
    // Under either abort policy the job that renders meanwhile ends exact and unaborted.
    task record_errors();
      if (env.loopback) return;
      for (int policy = 0; policy < 2; policy++) begin
        string job = $sformatf("record write error, policy %0d", policy);
        mvr_ref_desc first, second;
        mvr_ref_result predicted;
        longint unsigned record_addr, error_at, render_end;
        bit [31:0] done, value;
        int writes = 0;

        // Clear the interrupts, the log and its lost count
        env.host.write_ok(REG_ABORT_POLICY, policy ? 32'h3 : 32'h0);
        env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
        env.host.write_ok(REG_ELOG_LOST, 0);
        drain_elog();
        env.host.read_ok(REG_JOBS_DONE, done);
        env.shr.clear_logs();

        // The first job's record slot answers an error; its record is checked here
        record_addr = env.rec_base + REC_BYTES * env.head;
        env.mem.add_error(record_addr, REC_BYTES, policy ? AXI_RESP_DECERR : AXI_RESP_SLVERR);
        first = small_job_of("sphere", 12, 10, 8, 8'h7E);
        env.submit(first);
        predicted = env.expected.pop_back();
        second = error_job(8'h7E);
        env.submit(second);
        run_jobs();
        env.mem.clear_errors();

        // Check the record's single 2-beat burst with ID 7 and its error response
        foreach (env.shr.aw_log_addr[i])
          if (env.shr.aw_log_addr[i] == record_addr) begin
            writes++;
            if (env.shr.aw_log_id[i] != 7 || env.shr.aw_log_bytes[i] != REC_BYTES)
              env.fail(job, $sformatf("record write with ID %0d and %0d bytes",
                                      env.shr.aw_log_id[i], env.shr.aw_log_bytes[i]));
          end
        if (writes != 1) env.fail(job, $sformatf("record written %0d times, expected once", writes));
        if (env.shr.b_error_cycle.size() != 1) begin
          env.fail(job, $sformatf("%0d write responses with an error, expected 1",
                                  env.shr.b_error_cycle.size()));
          error_at = 0;
        end else error_at = env.shr.b_error_cycle[0];

        // Check that the error met the second job's render stage
        render_end = env.shr.last_write_response(second.bp_base, second.bp_size);
        $display("[%s] %s: error response at cycle %0d, second job's last base-plane write at %0d",
                 env.test_name, job, error_at, render_end);
        if (error_at == 0 || render_end <= error_at)
          env.fail(job, "the record write error came after the second job's render stage");

        // Compare the first job's base plane with the model
        if (predicted.status != ST_OK)
          env.fail(job, $sformatf("model status %s, expected ST_OK", predicted.status.name()));
        check_pixels(job, predicted);
        env.jobs_checked++;

        // Check the record count and the interrupts
        env.host.read_ok(REG_JOBS_DONE, value);
        if (value != done + 2)
          env.fail(job, $sformatf("JOBS_DONE expected %0d, actual %0d", done + 2, value));
        env.host.read_ok(REG_IRQ_STATUS, value);
        if (value[8:0] != (9'h1 << IRQ_JOB_DONE | 9'h1 << IRQ_AXI_ERROR))
          env.fail(job, $sformatf("IRQ_STATUS expected %03h, actual %03h",
                                  9'h1 << IRQ_JOB_DONE | 9'h1 << IRQ_AXI_ERROR, value[8:0]));
        env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);

        // Check the single log entry and the lost count
        expect_one_axi_entry(job, first.job_id, ARR_AXI_SHARED, 32'(record_addr >> 4));
        env.host.read_ok(REG_ELOG_LOST, value);
        if (value != 0) env.fail(job, $sformatf("ELOG_LOST expected 0, actual %0d", value));
        $display("[%s] %s: tail advanced, JOBS_DONE %0d, logged at index %08h", env.test_name, job,
                 done + 2, 32'(record_addr >> 4));
      end
      env.host.write_ok(REG_ABORT_POLICY, 0);
      clean_job(8'h7E);
    endtask

    // A voxel beat that carries an error response and ends its burst early holds the port's
    // r_ready low in the next cycle, in which the memory presents the next burst's first
    // beat. The record counts both events, the log holds or counts both, and the next job is
    // exact. Each port runs with the abort policy off and on.
    task ready_stall();
      int signed m[3][4];
      mvr_tb_views::oblique(20.0, 15.0, m);
      if (env.loopback) return;
      env.host.write_ok(REG_RSP_TIMEOUT, 20_000);
      for (int port = 0; port < 2; port++)
        for (int policy = 0; policy < 2; policy++) begin
          string job = $sformatf("early RLAST with SLVERR on port %0d, policy %0d", port, policy);
          array_id_e array_id = port ? ARR_AXI_VOX1 : ARR_AXI_VOX0;
          mvr_tb_axi_sub sub = env.vox[port];
          mvr_ref_desc d;
          longint unsigned addr;
          bit [31:0] infos[$], indices[$], lost;
          int reads = 0;

          // Clear the interrupts, the log and its lost count
          env.host.write_ok(REG_ABORT_POLICY, policy ? 32'h1 << POLICY_ABORT_AXI : 32'h0);
          env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
          env.host.write_ok(REG_ELOG_LOST, 0);
          drain_elog();
          foreach (env.vox[p]) env.vox[p].clear_logs();

          // Brick (1, 2, 1) sits in slot 4 on port 0, brick (1, 2, 2) in slot 5 on port 1.
          // It returns 5 of its 8 beats, and the fifth carries RLAST and SLVERR.
          d = tight(env.make_job("noise", 16, 14, 12, FMT_U12, MODE_COMPOSITE, 0, m, 8'h7F));
          addr = d.brick_addr(1, 2, 1 + port);
          sub.rlast_addr = addr;
          sub.rlast_shift = -3;
          sub.rlast_armed = 1;
          sub.follow_broken = 1;
          env.mem.add_error(addr + 16 * 4, 16, AXI_RESP_SLVERR);
          env.submit(d);
          expect_status(policy ? ST_ABORTED : ST_ERROR, 1, 1);
          if (!policy && env.expected[$].poisoned_bricks != 1)
            env.fail(job, "model does not poison the broken brick");
          env.doorbell();
          wait_bounded(job, 300_000);
          env.mem.clear_errors();
          sub.follow_broken = 0;

          // Check the single read of the brick and r_ready in the next cycle
          foreach (sub.ar_log_addr[i]) if (sub.ar_log_addr[i] == addr) reads++;
          if (sub.rlast_armed || reads != 1) begin
            env.fail(job, $sformatf("the broken brick was read %0d times, expected once", reads));
            sub.rlast_armed = 0;
          end else begin
            $display("[%s] %s: last beat at cycle %0d, next cycle r_valid %0b r_ready %0b",
                     env.test_name, job, sub.rlast_cycle, sub.rlast_next_valid,
                     sub.rlast_next_ready);
            if (!sub.rlast_next_valid)
              env.fail(job, "the memory presented no beat in the cycle after the broken burst");
            if (sub.rlast_next_ready)
              env.fail(job, "r_ready was high in the cycle after the beat with both events");
          end

          // Count both events, the error response and the wrong length
          check_uncorrected(job, d.job_id, 2);
          check_irq(job, 9'h1 << IRQ_AXI_ERROR | 9'h1 << (policy ? IRQ_JOB_ABORT : IRQ_JOB_ERROR));
          read_elog(infos, indices);
          env.host.read_ok(REG_ELOG_LOST, lost);
          if (infos.size() + lost != 2)
            env.fail(job, $sformatf("%0d log entries and %0d lost, expected 2 events in all",
                                    infos.size(), lost));
          foreach (infos[i]) begin
            $display("[%s] %s: log entry %08h index %08h", env.test_name, job, infos[i],
                     indices[i]);
            if (infos[i][15:0] != d.job_id || infos[i][19:16] != array_id ||
                infos[i][21:20] != 2'd3 ||
                !(indices[i] == 32'(addr >> 4) || indices[i] == 32'((addr + 16 * 4) >> 4)))
              env.fail(job, $sformatf("log entry %08h index %08h, expected job %04h array %0d",
                                      infos[i], indices[i], d.job_id, array_id));
          end
          if (infos.size() == 2 && indices[0] == indices[1])
            env.fail(job, "both log entries have the same index");
          env.host.write_ok(REG_ABORT_POLICY, 0);
          clean_job(8'h7F);
        end
    endtask
