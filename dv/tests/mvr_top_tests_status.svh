// Record status of jobs with an uncorrectable record queue entry

    // Find the probe of the record queue's result RAM
    function mvr_tb_ram recq_result_probe();
      mvr_tb_ram_registry::link();
      foreach (mvr_tb_ram_registry::rams[i])
        if (mvr_tb_ram_registry::rams[i].array_id == ARR_RECQ &&
            mvr_tb_ram::find(mvr_tb_ram_registry::rams[i].path, "u_result") >= 0)
          return mvr_tb_ram_registry::rams[i];
      env.fail("setup", "no record queue result RAM found in the design");
      return null;
    endfunction

    // Wait until no stage holds a job, with at least one record still waiting
    task wait_stages_empty(string label);
      bit [31:0] status;
      for (int poll = 0; poll < 20_000; poll++) begin
        env.host.read_ok(REG_STATUS, status);
        if (status[4:1] == 0 && status[11:8] != 0) return;
        wait_cycles(20);
      end
      env.fail(label, $sformatf("stages still busy, STATUS %08h", status));
    endtask

    // The first job's record response is held, so the second job's entry waits in the queue
    // after its result is written. Two check bits of that entry are flipped, which makes it
    // uncorrectable without changing its data. An aborted or watchdog job keeps its status,
    // a job that would end ST_OK ends ST_ERROR, and the read counts in the record.
    task status_queue_entry();
      string labels[3] = '{"host abort", "strip watchdog", "completed job"};
      status_e statuses[3] = '{ST_ABORTED, ST_WATCHDOG, ST_ERROR};
      mvr_tb_ram ram;
      if (env.loopback) return;
      ram = recq_result_probe();
      if (ram == null) return;
      foreach (labels[k]) begin
        int signed m[3][4];
        mvr_ref_desc first, second;
        bit [31:0] status;
        int held = 0;
        string label = {"status_queue_entry, ", labels[k]};

        // Start from reset, so that the second job takes entry 1
        env.reset_dut();
        env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
        drain_elog();
        if (k == 1) env.host.write_ok(REG_WDOG_LIMIT, 1500);
        mvr_tb_views::oblique(30.0, 20.0, m);
        first = env.make_job("sphere", 6, 5, 4, FMT_U8, MODE_COMPOSITE, 0, m);
        second = env.make_job(k == 1 ? "noise" : "sphere", 40, 40, 40, FMT_U12, MODE_COMPOSITE,
                              0, m);
        env.shr.b_hold_id = 7;
        env.submit(first);
        env.submit(second);
        expect_status(statuses[k], 1, k == 2);
        ram.count_only();
        env.doorbell();

        // Wait for the first record's data, which leaves only the second job in the stages
        while (held < 200_000 && !env.shr.response_due(7)) begin
          wait_cycles(1);
          held++;
        end
        if (!env.shr.response_due(7)) env.fail(label, "first record never completed its data");

        // Abort the second job while it renders
        if (k == 0) begin
          for (int poll = 0; poll < 20_000 && !status[3]; poll++) begin
            env.host.read_ok(REG_STATUS, status);
            if (!status[3]) wait_cycles(10);
          end
          if (!status[3]) env.fail(label, "second job never rendered");
          wait_cycles(200);
          env.host.write_ok(REG_CTRL, 32'h3);
          $display("[%s] %s: CTRL.abort written", env.test_name, label);
        end

        // Flip the second job's entry once its result waits behind the held record
        wait_stages_empty(label);
        wait_cycles(20);
        ram.backdoor(1, ram.width - 1);
        ram.backdoor(1, ram.width - 2);
        ram.flipped[1] = 2;
        ram.flipped_ever[1] = 2;
        $display("[%s] %s: flipped bits %0d and %0d of %s word 1", env.test_name, label,
                 ram.width - 1, ram.width - 2, ram.path);
        env.shr.b_hold_id = -1;
        env.wait_and_check();
        ram.disarm();

        // Exactly one uncorrectable read of the entry, counted in the second job's record
        if (ram.uncorrected != 1)
          env.fail(label, $sformatf("record queue uncorrectable events expected 1, actual %0d",
                                    ram.uncorrected));
        if (env.last_record.status != statuses[k])
          env.fail(label, $sformatf("record status expected %s, actual %02h",
                                    statuses[k].name(), env.last_record.status));
        foreach (ram.faults[f]) env.fail(label, ram.faults[f]);
        ram.faults.delete();
        ram.flipped.delete();
        $display("[%s] %s: record status %s, uncorrected %0d", env.test_name, label,
                 env.last_record.status.name(), env.last_record.uncorrected);
      end
      env.host.write_ok(REG_WDOG_LIMIT, 32'h0100_0000);
    endtask
