// Port timing of the AXI managers

    task port_tests(string name);
      case (name)
        "timeout_slow": timeout_slow();
        "timeout_stall": timeout_stall();
        "record_cycles_wait": record_cycles_wait();
        "record_cycles_busy": record_cycles_busy();
        "shared_read_ids": shared_read_ids();
        default: env.fail("setup", $sformatf("unknown test %s", name));
      endcase
    endtask

    // Cycle of the first rising edge with irq_o high, numbered as the memory models number
    // their handshakes, or 0 when it stays low for limit cycles
    task wait_irq(int unsigned limit, output longint unsigned irq_at);
      irq_at = 0;
      for (int unsigned waited = 0; waited < limit; waited++) begin
        @(negedge env.host.vif.clk_i);
        if (env.ctrl.irq === 1'b1) begin
          irq_at = env.shr.cycle + 1;
          return;
        end
      end
    endtask

    // Interrupt on FATAL only, with no status bit left over
    task arm_fatal_irq(int unsigned timeout);
      env.host.write_ok(REG_RSP_TIMEOUT, timeout);
      env.host.write_ok(REG_IRQ_ENABLE, 32'h1 << IRQ_FATAL);
      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
    endtask

    // Both voxel memories take every address at once and return one beat every 60 cycles,
    // which keeps every gap between handshakes below RSP_TIMEOUT
    task timeout_slow();
      int signed m[3][4];
      bit [31:0] tail, fatal;
      longint unsigned irq_at;
      longint unsigned last_handshake[2];
      int outstanding[2];
      longint unsigned timeout = 150;
      if (env.loopback) return;
      arm_fatal_irq(timeout);
      foreach (env.vox[p]) begin
        env.vox[p].ready_pct = 100;
        env.vox[p].valid_pct = 100;
        env.vox[p].fixed_latency = 1;
        env.vox[p].bank_busy = 0;
        env.vox[p].reorder = 0;
        env.vox[p].r_beat_gap = 60;
      end
      mvr_tb_views::axis(2, 1, m);
      env.submit(env.make_job("sphere", 12, 10, 8, FMT_U8, MODE_COMPOSITE, 0, m));
      env.doorbell();

      // Wait for the record, or stop at a fatal error. The watcher notes the ports as the
      // interrupt rises, and is left running after the record.
      irq_at = 0;
      fork
        begin
          wait_irq(1_000_000, irq_at);
          foreach (env.vox[p]) begin
            last_handshake[p] = env.vox[p].last_handshake;
            outstanding[p] = env.vox[p].outstanding();
          end
        end
      join_none
      for (int poll = 1; 1; poll++) begin
        wait_cycles(500);
        if (irq_at != 0) break;
        env.host.read_ok(REG_RING_TAIL, tail);
        if (tail == env.head) break;
        if (poll % 8 == 0)
          $display("[%s] waiting for the record: %0d and %0d voxel beats read", env.test_name,
                   env.vox[0].beats_read, env.vox[1].beats_read);
      end
      if (irq_at != 0) begin
        env.host.read_ok(REG_FATAL, fatal);
        foreach (env.vox[p])
          $display("[%s] %s at the interrupt: last handshake in cycle %0d, %0d bursts outstanding",
                   env.test_name, env.vox[p].name, last_handshake[p], outstanding[p]);
        env.fail("slow voxel memory", $sformatf(
                 "FATAL expected 0, actual %0d (irq_o in cycle %0d, %0d cycles after the last handshake on vox0, %0d on vox1)",
                 fatal[3:0], irq_at, irq_at - last_handshake[0], irq_at - last_handshake[1]));
        env.reset_dut();
        return;
      end
      env.wait_and_check(1);
      env.host.read_ok(REG_FATAL, fatal);
      if (fatal != 0) env.fail("slow voxel memory", $sformatf("FATAL expected 0, actual %0d", fatal));
      $display("[%s] %0d and %0d voxel beats read 60 cycles apart, no timeout", env.test_name,
               env.vox[0].beats_read, env.vox[1].beats_read);
    endtask

    // Hold a port's read data from its first outstanding burst while it keeps taking
    // addresses, and give the cycles from its last handshake to the first cycle of irq_o
    task stall_to_fatal(mvr_tb_axi_sub sub, fatal_e code, longint unsigned timeout,
                        output longint unsigned delay);
      string job = $sformatf("read data held on %s", sub.name);
      int signed m[3][4];
      bit [31:0] value;
      longint unsigned irq_at;
      delay = 0;
      arm_fatal_irq(timeout);
      mvr_tb_views::oblique(30.0, -20.0, m);
      env.submit(env.make_job("noise", 16, 14, 12, FMT_U12, MODE_COMPOSITE, 0, m));
      env.doorbell();

      // Hold from the first cycle with a burst outstanding
      for (int waited = 0; sub.outstanding() == 0; waited++) begin
        if (waited == 200_000) begin
          env.fail(job, "no burst outstanding after 200000 cycles");
          return;
        end
        @(negedge env.host.vif.clk_i);
      end
      sub.r_hold = 1;
      $display("[%s] %s: read data held from cycle %0d, %0d bursts outstanding", env.test_name,
               job, sub.cycle, sub.outstanding());

      // Wait for the timeout
      wait_irq(20 * timeout, irq_at);
      if (irq_at == 0) begin
        env.fail(job, $sformatf("irq_o still low %0d cycles after the hold", 20 * timeout));
        sub.r_hold = 0;
        env.reset_dut();
        return;
      end
      delay = irq_at - sub.last_handshake;
      env.host.read_ok(REG_FATAL, value);
      $display("[%s] %s: last handshake in cycle %0d, irq_o in cycle %0d, %0d cycles later, FATAL %0d, %0d bursts outstanding",
               env.test_name, job, sub.last_handshake, irq_at, delay, value[3:0],
               sub.outstanding());
      if (value[3:0] != code)
        env.fail(job, $sformatf("FATAL expected %0d, actual %0d", code, value[3:0]));

      // The timeout is reached RSP_TIMEOUT cycles after the handshake, and irq_o follows
      // at least one cycle later. The register and interrupt stages after that are not
      // pinned to a cycle, so the ports are only required to agree on them.
      if (delay < timeout + 1)
        env.fail(job, $sformatf(
                 "irq_o expected %0d or more cycles after the last handshake (cycle %0d), actual %0d (cycle %0d)",
                 timeout + 1, sub.last_handshake, delay, irq_at));
      sub.r_hold = 0;
      env.reset_dut();
    endtask

    // Equal stalls on voxel port 0 and on the shared port expire equally late
    task timeout_stall();
      longint unsigned timeout = 120;
      longint unsigned voxel_delay, shared_delay;
      if (env.loopback) return;
      stall_to_fatal(env.vox[0], FATAL_TMO_VOX0, timeout, voxel_delay);
      stall_to_fatal(env.shr, FATAL_TMO_SHARED, timeout, shared_delay);
      if (voxel_delay != shared_delay)
        env.fail("equal stalls", $sformatf(
                 "irq_o %0d cycles after the last handshake on vox0, %0d on the shared port",
                 voxel_delay, shared_delay));
    endtask

    // Every descriptor read address waits 6 cycles for its ready, and at random after that
    task record_cycles_wait();
      int signed m[3][4];
      mvr_ref_desc d;
      if (env.loopback) return;
      env.shr.ar_delay = 6;
      env.shr.ar_delay_id = 0;
      mvr_tb_views::oblique(25.0, 35.0, m);
      env.submit(env.make_job("sphere", 12, 10, 8, FMT_U12, MODE_COMPOSITE, 0, m));
      d = env.make_job("noise", 10, 9, 8, FMT_U12, MODE_COMPOSITE, 0, m, 8'h40);
      d.ss_log2 = 2'd3;
      env.submit(d);
      env.submit(env.make_job("ramp", 9, 8, 7, FMT_U16, MODE_COMPOSITE, 0, m, 8'h2));
      run_jobs();
      env.shr.ar_delay = 0;
    endtask

    // Heavy shared traffic with slow write addresses, so records queue behind the image
    // and base-plane writes of the jobs around them
    task record_cycles_busy();
      int signed m[3][4];
      mvr_ref_desc d;
      if (env.loopback) return;
      env.shr.ready_pct = 40;
      env.shr.aw_ready_pct = 15;
      env.shr.valid_pct = 50;
      env.shr.b_delay_max = 40;
      env.shr.interleave_pct = 30;
      env.shr.early_w_beats = 4;
      mvr_tb_views::oblique(-30.0, 25.0, m);
      for (int i = 0; i < 4; i++) begin
        env.submit(env.make_job(i % 2 ? "noise" : "sphere", 11, 10, 8, FMT_U12, MODE_COMPOSITE,
                                0, m, 8'(i + 1)));
        if (i == 1) begin
          d = env.make_job("noise", 10, 9, 8, FMT_U12, MODE_COMPOSITE, 0, m, 8'h41);
          d.format = 2'd3;
          env.submit(d);
        end
      end
      run_jobs();
      $display("[%s] shared port: %0d beats read, %0d interleaved, %0d write bursts",
               env.test_name, env.shr.beats_read, env.shr.beats_interleaved,
               env.shr.aw_log_addr.size());
    endtask

    // Read data of mixed IDs on the shared port under random valid and ready, so that
    // r_ready and b_ready are watched while the ID changes from beat to beat
    task shared_read_ids();
      int signed m[3][4];
      bit seen[16];
      bit seen_b[16];
      int ids = 0;
      int b_ids = 0;
      if (env.loopback) return;
      env.shr.ready_pct = 50;
      env.shr.valid_pct = 60;
      env.shr.interleave_pct = 60;
      env.shr.b_delay_max = 10;
      mvr_tb_views::oblique(40.0, -15.0, m);
      for (int i = 0; i < 4; i++)
        env.submit(env.make_job(i % 2 ? "ramp" : "noise", 10, 9, 8, FMT_U12, MODE_COMPOSITE, 0, m,
                                8'(16 + i)));
      run_jobs();

      // Read IDs and interleaving seen
      foreach (seen[i]) begin
        seen[i] = 0;
        seen_b[i] = 0;
      end
      foreach (env.shr.r_last_id[i]) seen[env.shr.r_last_id[i]] = 1;
      foreach (env.shr.b_log_id[i]) seen_b[env.shr.b_log_id[i]] = 1;
      foreach (seen[i]) begin
        ids += seen[i];
        b_ids += seen_b[i];
      end
      $display("[%s] shared port: read bursts of %0d IDs, %0d beats interleaved, %0d write responses of %0d IDs",
               env.test_name, ids, env.shr.beats_interleaved, env.shr.b_log_id.size(), b_ids);
      if (ids < 3 || env.shr.beats_interleaved == 0)
        env.fail("mixed read IDs", $sformatf(
                 "expected read data of 3 or more IDs interleaved, actual %0d IDs, %0d beats interleaved",
                 ids, env.shr.beats_interleaved));
      if (b_ids < 3)
        env.fail("mixed write IDs", $sformatf("expected write responses of 3 IDs, actual %0d", b_ids));
    endtask
