// Base-plane write errors

    // Empty the error log
    task drain_elog();
      bit [31:0] count;
      env.host.read_ok(REG_ELOG_COUNT, count);
      for (int i = 0; i < count; i++) env.host.write_ok(REG_ELOG_POP, 0);
    endtask

    // First address of the base-plane burst that wrote the beat at addr
    function longint unsigned bp_burst_of(mvr_ref_desc d, longint unsigned addr);
      longint unsigned first = 0;
      foreach (env.shr.aw_log_addr[i]) begin
        longint unsigned start = env.shr.aw_log_addr[i];
        if (start >= d.bp_base && start <= addr && start > first) first = start;
      end
      return first;
    endfunction

    // An error response to a base-plane write is counted, logged with the first address of
    // its burst and raises the interrupt, with the abort policy off and on, and the next
    // job is exact
    task bp_write_errors();
      mvr_ref_desc d;
      longint unsigned addr;
      longint unsigned first;
      string job;
      if (env.loopback) return;
      for (int policy = 0; policy < 2; policy++) begin
        job = $sformatf("base-plane write error, policy %0d", policy);
        env.host.write_ok(REG_ABORT_POLICY, policy ? 32'h1 << POLICY_ABORT_AXI : 32'h0);
        env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
        drain_elog();

        // Row 5, beat 3, which lies inside its row's burst
        d = error_job();
        addr = d.bp_base + 5 * d.bp_pitch + 16 * 3;
        env.mem.add_error(addr, 16, AXI_RESP_SLVERR);
        env.submit(d);
        expect_error(policy ? ST_ABORTED : ST_ERROR);
        env.expected[$].image_defined = 0;
        env.submit(error_job());
        run_jobs();
        env.mem.clear_errors();

        first = bp_burst_of(d, addr);
        $display("[%s] %s: erroring beat %010h in the burst at %010h", env.test_name, job, addr,
                 first);
        if (first == 0) env.fail(job, "no base-plane burst covers the erroring beat");
        check_irq(job, 9'h1 << IRQ_AXI_ERROR |
                  9'h1 << (policy ? IRQ_JOB_ABORT : IRQ_JOB_ERROR));
        check_elog(job, d.job_id, '{ARR_AXI_SHARED}, first);
      end
      env.host.write_ok(REG_ABORT_POLICY, 0);
    endtask
