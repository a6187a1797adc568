// Record timing, ring index refusals and warp limits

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

    // Expect a refused APB write: PSLVERR and read data 0
    task expect_refused(string label, bit [APB_ADDR_W-1:0] addr, bit [31:0] wdata,
                        bit [3:0] strb = 4'hF);
      bit [31:0] rdata;
      bit slverr;
      env.host.transfer(1, addr, wdata, strb, rdata, slverr);
      $display("[%s] %s: pslverr %0b, prdata %08h", env.test_name, label, slverr, rdata);
      if (!slverr) env.fail("ring_refusals", $sformatf("%s: pslverr expected 1, actual 0", label));
      if (rdata != 0)
        env.fail("ring_refusals", $sformatf("%s: prdata expected 0, actual %08h", label, rdata));
    endtask

    // Read the ring registers and compare them with the values they must keep
    task expect_ring(string label, int unsigned size);
      bit [APB_ADDR_W-1:0] registers[3] = '{REG_RING_SIZE, REG_RING_HEAD, REG_RING_TAIL};
      string names[3] = '{"RING_SIZE", "RING_HEAD", "RING_TAIL"};
      bit [31:0] expected[3] = '{size, env.head, env.head};
      foreach (registers[i]) begin
        bit [31:0] value;
        env.host.read_ok(registers[i], value);
        if (value != expected[i])
          env.fail("ring_refusals", $sformatf("after %s: %s expected %08h, actual %08h", label,
                                              names[i], expected[i], value));
      end
    endtask

    // Writes of RING_HEAD and RING_SIZE that must be refused, each followed by a read of
    // the ring registers, then a job in the next slot
    task ring_refusals();
      bit [31:0] head_values[3];
      bit [31:0] size_values[4];
      int descriptor_reads;
      if (env.loopback) return;
      smoke();
      smoke();

      // Use a head that would fetch at once if it were taken
      head_values = '{32'h0001_0000 | (env.head + 3), 32'h8000_0000 | (env.head + 3),
                      32'hFFFF_0000 | (env.head + 3)};
      size_values = '{32'h0001_0000 | env.ring_size, 32'h8000_0010, 32'hFFFF_FFFF, 32'h0001_0000};
      descriptor_reads = 0;
      foreach (env.shr.ar_log_id[i]) descriptor_reads += (env.shr.ar_log_id[i] == 0);

      // Refuse head writes while enabled
      foreach (head_values[i]) begin
        string label = $sformatf("RING_HEAD %08h, enabled", head_values[i]);
        expect_refused(label, REG_RING_HEAD, head_values[i]);
        expect_ring(label, env.ring_size);
      end
      expect_refused("RING_HEAD at RING_SIZE", REG_RING_HEAD, env.ring_size);
      expect_ring("RING_HEAD at RING_SIZE", env.ring_size);
      expect_refused("RING_HEAD 0000ffff", REG_RING_HEAD, 32'h0000_FFFF);
      expect_ring("RING_HEAD 0000ffff", env.ring_size);
      expect_refused("RING_HEAD with pstrb 0011", REG_RING_HEAD, env.head + 3, 4'h3);
      expect_ring("RING_HEAD with pstrb 0011", env.ring_size);
      expect_refused("RING_SIZE 00010040, enabled", REG_RING_SIZE, size_values[0]);
      expect_ring("RING_SIZE 00010040, enabled", env.ring_size);

      // Refuse size and head writes while disabled and idle
      env.host.write_ok(REG_CTRL, 32'h0);
      wait_idle();
      foreach (size_values[i]) begin
        string label = $sformatf("RING_SIZE %08h, idle", size_values[i]);
        expect_refused(label, REG_RING_SIZE, size_values[i]);
        expect_ring(label, env.ring_size);
      end
      expect_refused("RING_SIZE 0, idle", REG_RING_SIZE, 32'h0);
      expect_ring("RING_SIZE 0, idle", env.ring_size);
      expect_refused("RING_HEAD with bit 16, idle", REG_RING_HEAD, head_values[0]);
      expect_ring("RING_HEAD with bit 16, idle", env.ring_size);

      // Check that no descriptor was read, then run a job in the next slot
      env.host.write_ok(REG_CTRL, 32'h1);
      wait_cycles(100);
      foreach (env.shr.ar_log_id[i]) descriptor_reads -= (env.shr.ar_log_id[i] == 0);
      if (descriptor_reads != 0)
        env.fail("ring_refusals", $sformatf(
                 "descriptor reads after the refused writes expected 0, actual %0d",
                 -descriptor_reads));
      smoke();
      expect_ring("the last job", env.ring_size);
    endtask

    // Submit a job on one matrix and check that the model's verdict is the intended one
    task warp_case(string label, int unsigned nz, int signed m[3][4], status_e intended);
      mvr_ref_desc d;
      mvr_ref_result r;
      int unsigned nx = (nz > 8) ? 1 : 6;
      int unsigned ny = (nz > 8) ? 1 : 5;
      bit [7:0] lut_set = 1;

      // Give a rejected job a LUT set of its own, so that a read of its LUT image shows
      if (intended != ST_OK) lut_set = 8'(60 + env.jobs_submitted);
      d = env.make_job("noise", nx, ny, nz, FMT_U8, MODE_COMPOSITE, 0, m, lut_set, 0, 0);
      d = on_view(d, m);
      env.submit(d);
      r = env.expected[$];
      $display("[%s] %s: I00 %0d, I01 %0d, I10 %0d, I11 %0d, Tx %0d, Ty %0d", env.test_name,
               label, r.view.inv[0][0], r.view.inv[0][1], r.view.inv[1][0], r.view.inv[1][1],
               r.view.tx, r.view.ty);
      if (r.status != intended)
        env.fail("warp_limits", $sformatf("%s: model predicts %s, intended %s", label,
                                          r.status.name(), intended.name()));
    endtask

    // Inverse warp entries and Tx just below and at their limits. The translation term
    // alone stays about 2^24 below the limit of Tx, so the Tx cases add a 45-degree shear
    // over 342 slices, which moves the base-plane origin the rest of the way. The shear
    // only adds to positive Tx, so the negative limit of Tx cannot be reached.
    task warp_limits();
      int signed near_high[3][4] = '{'{2, 1, 0, 0}, '{-1, 4194304, 0, 0}, '{0, 0, 65536, 0}};
      int signed at_high[3][4] = '{'{2, 0, 0, 0}, '{0, 4194304, 0, 0}, '{0, 0, 65536, 0}};
      int signed near_low[3][4] = '{'{-2, 1, 0, 0}, '{1, 4194304, 0, 0}, '{0, 0, 65536, 0}};
      int signed at_low[3][4] = '{'{-2, 0, 0, 0}, '{0, 4194304, 0, 0}, '{0, 0, 65536, 0}};
      int signed tx_near[3][4] = '{
          '{3, -8388606, -3, -2147483647}, '{-1, 8388607, 1, -2147483478}, '{0, 0, 65536, 0}};
      int signed tx_at[3][4] = '{
          '{3, -8388606, -3, -2147483647 - 1}, '{-1, 8388607, 1, -2147483477}, '{0, 0, 65536, 0}};

      // Check I00 on both sides of zero
      warp_case("I00 2^31 - 256", 4, near_high, ST_OK);
      warp_case("I00 2^31", 4, at_high, ST_REJ_VIEW);
      warp_case("I00 -(2^31 - 256)", 4, near_low, ST_OK);
      warp_case("I00 -2^31", 4, at_low, ST_REJ_VIEW);

      // Check Tx on a deep sheared volume
      warp_case("Tx 2^47 - 1", 342, tx_near, ST_OK);
      warp_case("Tx 2^47", 342, tx_at, ST_REJ_VIEW);
      run_jobs();
    endtask
