// Record timing

    // Read a register in the cycle after the previous transfer and note the shared port's
    // count at the edge that ends the access phase
    task timed_read(string label, bit [APB_ADDR_W-1:0] addr, output bit [31:0] value,
                    output longint unsigned cycle);
      bit slverr;
      env.host.transfer(0, addr, '0, 4'h0, value, slverr, 1);
      cycle = env.shr.cycle;
      if (slverr) env.fail(label, $sformatf("read of %03h answered PSLVERR", addr));
    endtask

    // Run one job with its record's write response held back, read one register back to
    // back around the response and compare each read with the value due in its cycle.
    // The response is released so that it completes in the cycle of an access phase
    // (phase 0) or in the cycle before one (phase 1). Returns the offsets sampled.
    task record_window(int index, int phase, output bit sampled[int]);
      bit [APB_ADDR_W-1:0] registers[3] = '{REG_RING_TAIL, REG_JOBS_DONE, REG_IRQ_STATUS};
      string names[3] = '{"RING_TAIL", "JOBS_DONE", "IRQ_STATUS"};
      int lag[3] = '{1, 2, 2};
      int signed m[3][4];
      mvr_ref_desc d;
      int unsigned slot;
      bit [31:0] old_value;
      bit [31:0] new_value;
      bit [31:0] values[$];
      longint unsigned cycles[$];
      longint unsigned response = 0;
      int log_start;
      int saved_valid;
      string label = $sformatf("record_timing %s phase %0d", names[index], phase);

      // Start a small job with its record response held
      mvr_tb_views::axis((index + phase) % 3, phase ? -1 : 1, m);
      d = env.make_job("sphere", 6 + index, 5, 4, FMT_U8, MODE_COMPOSITE, 0, m);
      slot = env.head;
      env.shr.b_hold_id = 7;
      env.submit(d);
      env.doorbell();
      for (int waited = 0; waited < 200_000 && !env.shr.response_due(7); waited++) wait_cycles(1);
      if (!env.shr.response_due(7)) begin
        env.fail(label, "record write never completed its data");
        env.shr.b_hold_id = -1;
        return;
      end

      // Hold the response a while longer, then clear the interrupts
      wait_cycles(8 * index + 5 * phase);
      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
      case (index)
        0: begin
          old_value = slot;
          new_value = (slot + 1) % env.ring_size;
        end
        1: begin
          old_value = env.jobs_submitted - 1;
          new_value = env.jobs_submitted;
        end
        default: begin
          old_value = 0;
          new_value = 32'h1 << IRQ_JOB_DONE;
        end
      endcase

      // Read back to back, releasing the response between the third and fourth read. The
      // memory drives every response in the cycle after it becomes free while this runs,
      // so that the response completes two cycles after the release.
      saved_valid = env.shr.valid_pct;
      env.shr.valid_pct = 100;
      log_start = env.shr.b_log_id.size();
      for (int n = 0; n < 8; n++) begin
        bit [31:0] value;
        longint unsigned cycle;
        if (n == 3) begin
          env.shr.b_hold_id = -1;
          if (phase) wait_cycles(1);
        end
        timed_read(label, registers[index], value, cycle);
        values.push_back(value);
        cycles.push_back(cycle);
      end
      env.shr.valid_pct = saved_valid;

      // Find the record's write response
      for (int waited = 0; waited < 10_000 && response == 0; waited++) begin
        for (int i = log_start; i < env.shr.b_log_id.size(); i++)
          if (env.shr.b_log_id[i] == 7) response = env.shr.b_log_cycle[i];
        if (response == 0) wait_cycles(1);
      end
      if (response == 0) begin
        env.fail(label, "record write response never completed");
        return;
      end
      $display("[%s] %s: record response at cycle %0d, reads at %0d .. %0d", env.test_name, label,
               response, cycles[0], cycles[$]);

      // Compare every read with the value due in its cycle
      foreach (values[i]) begin
        int offset = int'(longint'(cycles[i]) - longint'(response));
        bit [31:0] expected = (offset >= lag[index]) ? new_value : old_value;
        sampled[offset] = 1;
        if (values[i] != expected) begin
          env.fail(label, $sformatf(
                   "%s read %0d cycles after the record response expected %08h, actual %08h",
                   names[index], offset, expected, values[i]));
          break;
        end
      end
      env.wait_and_check();
    endtask

    // RING_TAIL steps in the cycle of a record's write response, JOBS_DONE and IRQ_STATUS
    // in the cycle after it. Each register is read in the last cycle before its step and
    // in the first cycle after it.
    task record_timing();
      string names[3] = '{"RING_TAIL", "JOBS_DONE", "IRQ_STATUS"};
      int lag[3] = '{1, 2, 2};
      if (env.loopback) return;
      smoke();

      // Cover both sides of every step
      foreach (names[index]) begin
        bit seen_before = 0;
        bit seen_after = 0;
        for (int attempt = 0; attempt < 4 && !(seen_before && seen_after); attempt++) begin
          bit sampled[int];
          record_window(index, attempt % 2, sampled);
          seen_before |= sampled.exists(lag[index] - 1);
          seen_after  |= sampled.exists(lag[index]);
        end
        if (!seen_before || !seen_after)
          env.fail("record_timing", $sformatf(
                   "%s was not read in both cycles %0d and %0d after a record response",
                   names[index], lag[index] - 1, lag[index]));
      end
      smoke();
    endtask
