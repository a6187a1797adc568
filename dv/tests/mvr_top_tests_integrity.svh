// Error count, frame integrity and last-beat error tests

    // Find the record of a checked job
    function record_t record_of(bit [15:0] job_id);
      for (int i = env.records.size() - 1; i >= 0; i--)
        if (env.records[i].job_id == job_id) return env.records[i];
      return '0;
    endfunction

    // Check that a job's record counts exactly the erroring beats
    function void check_uncorrected(string job, bit [15:0] job_id, int beats);
      record_t rec = record_of(job_id);
      if (beats == 0) env.fail(job, "the memory returned no erroring beat");
      if (rec.uncorrected != beats)
        env.fail(job, $sformatf(
                 "record uncorrected expected %0d (one per erroring beat), actual %0d",
                 beats, rec.uncorrected));
    endfunction

    // Wait until every submitted job has its record, without checking them
    task wait_tail(int unsigned limit = 2_000_000);
      bit [31:0] tail;
      for (int unsigned waited = 0; waited < limit; waited += 100) begin
        wait_cycles(100);
        env.host.read_ok(REG_RING_TAIL, tail);
        if (tail == env.head) return;
      end
      env.fail("records", $sformatf("RING_TAIL did not reach %0d in %0d cycles", env.head, limit));
    endtask

    // A LUT read error on every beat of a burst poisons all of its entries. The DMA chooses
    // its bursts, so the job is predicted again from the beats that erred at the port.
    task lut_burst_error();
      string job = "LUT SLVERR on every beat";
      mvr_ref_desc d = error_job(8'h59);
      mvr_ref_result r;
      longint unsigned addr = d.lut_base + LUT_GM_OFFSET + 16 * 40;
      longint unsigned first = 0;
      int beats = 0;

      env.shr.clear_logs();
      env.mem.add_error(addr, 16, AXI_RESP_SLVERR, 1);
      env.submit(d);
      r = env.expected[$];
      env.doorbell();
      wait_tail();

      // Replace the window by the beats that erred, and predict again
      env.mem.clear_errors();
      foreach (env.shr.r_error_addr[i]) begin
        longint unsigned beat = env.shr.r_error_addr[i];
        if (beat < d.lut_base || beat >= d.lut_base + LUT_IMAGE_BYTES) continue;
        if (beats == 0) first = beat;
        env.mem.add_error(beat, 16, AXI_RESP_SLVERR);
        beats++;
      end
      $display("[%s] %s: %0d beats erred from %010h", env.test_name, job, beats, first);
      if (beats < 2 || addr < first || addr >= first + 16 * beats)
        env.fail(job, $sformatf(
                 "expected a whole burst around %010h to err, actual %0d beats from %010h",
                 addr, beats, first));
      env.model.redo_load(env.mem, r);
      expect_error(ST_ERROR);
      env.wait_and_check();
      check_uncorrected(job, d.job_id, beats);
      check_elog(job, d.job_id, '{ARR_AXI_SHARED}, first);
      env.mem.clear_errors();

      // Load the invalid set again with the next job of the set
      env.submit(error_job(8'h59));
      if (!env.expected[$].lut_loaded) env.fail(job, "model does not reload the set");
      run_jobs();
    endtask

    // A byte of the base plane flipped in memory after the render stage has written it and
    // before the CRC read-back gives ST_INTEGRITY when the read-back covers it. The record
    // then holds the CRC of what was read back. A clean frame and a flip in the pitch gap,
    // which is never read back, give ST_OK.
    task integrity();
      string places[4] = '{"clean", "pixel", "row padding", "pitch gap"};
      int signed m[3][4];
      mvr_tb_views::oblique(25.0, -20.0, m);
      if (env.loopback) return;
      foreach (places[place]) begin
        string job = $sformatf("integrity, %s", places[place]);
        mvr_ref_desc d;
        mvr_ref_result r;
        mvr_ref_view view = new();
        longint unsigned addr, written;
        byte unsigned mask = 8'(1 << $urandom_range(7, 0));
        int unsigned nx = 13;

        // Pick an odd base-plane width, so every row ends in a padding pixel
        do begin
          d = env.make_job("sphere", nx, 11, 9, FMT_U12, MODE_COMPOSITE, 0, m);
          view.compute(d);
          nx++;
        end while (view.bw % 2 == 0 && nx < 20);
        if (view.bw % 2 == 0) env.fail(job, "no odd base-plane width found");
        env.submit(d);
        r = env.expected[$];
        addr = d.bp_base + $urandom_range(r.bh - 1, 0) * d.bp_pitch;
        case (place)
          1: addr += $urandom_range(8 * r.bw - 1, 0);
          2: addr += 8 * r.bw + $urandom_range(7, 0);
          default: addr += $urandom_range(d.bp_pitch - 1, 16 * ((r.bw + 1) / 2));
        endcase
        if (place != 0) begin
          env.shr.flip_armed = 1;
          env.shr.flip_id = 5;
          env.shr.flip_addr = addr;
          env.shr.flip_mask = mask;
          env.model.flip_base_plane(r, addr, mask);
          $display("[%s] %s: flip mask %02h at %010h, expect %s, crc %08h", env.test_name, job,
                   mask, addr, r.allowed_text(), r.crc);
        end
        env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
        env.shr.clear_logs();
        run_jobs();

        // Check that the clean frame wrote each row's padding as zero over the junk fill
        if (place == 0) begin
          for (int v = 0; v < r.bh; v++)
            if (env.mem.rd(d.bp_base + v * d.bp_pitch + 8 * r.bw, 8) != 0) begin
              env.fail(job, $sformatf(
                       "padding of row %0d expected 0, actual %016h", v,
                       env.mem.rd(d.bp_base + v * d.bp_pitch + 8 * r.bw, 8)));
              break;
            end
          continue;
        end

        // Check that the flip fell after the last base-plane write response
        written = env.shr.last_write_response(d.bp_base, d.bp_size);
        if (env.shr.flip_armed) env.fail(job, "the CRC read-back never started");
        else if (written == 0 || env.shr.flip_cycle < written)
          env.fail(job, $sformatf(
                   "flip at cycle %0d, last base-plane write response at %0d",
                   env.shr.flip_cycle, written));
        else
          $display("[%s] %s: flipped at cycle %0d, %0d cycles after the last write response",
                   env.test_name, job, env.shr.flip_cycle, env.shr.flip_cycle - written);
        if (place != 3) check_irq(job, 9'h1 << IRQ_JOB_ERROR | 9'h1 << IRQ_JOB_DONE);
        else begin
          bit [31:0] status;
          env.host.read_ok(REG_IRQ_STATUS, status);
          if (status[IRQ_JOB_ERROR]) env.fail(job, "IRQ_JOB_ERROR set for a clean read-back");
        end
        if (record_of(d.job_id).uncorrected != 0)
          env.fail(job, $sformatf(
                   "record uncorrected expected 0, actual %0d", record_of(d.job_id).uncorrected));
        env.shr.flip_armed = 0;
      end
    endtask

    // An error response on the last voxel beat of a job while the next descriptor is being
    // read. The erroring job ends with its error status and one record, the next job is
    // bit-exact, and with the abort policy on the recovery is measured against 1,500 cycles.
    task last_beat_error();
      int signed m[3][4];
      mvr_ref_desc first, again, second;
      longint unsigned last_burst = 0, last_cycle = 0;
      int port = 0, beats, reads = 0;
      mvr_tb_views::oblique(20.0, 15.0, m);
      if (env.loopback) return;
      env.set_throughput();

      // Load the set, then find the last voxel burst of a job that loads nothing. The base
      // plane fits one strip, so no brick is read twice.
      first = env.make_job("noise", 16, 14, 12, FMT_U12, MODE_COMPOSITE, 0, m);
      env.submit(first);
      run_jobs();
      foreach (env.vox[p]) env.vox[p].clear_logs();
      env.submit(on_view(first, m));
      run_jobs();
      foreach (env.vox[p])
        foreach (env.vox[p].r_last_addr[i])
          if (env.vox[p].r_last_cycle[i] > last_cycle &&
              env.vox[p].r_last_addr[i] >= first.vol_base &&
              env.vox[p].r_last_addr[i] < first.vol_base + first.volume_bytes()) begin
            last_cycle = env.vox[p].r_last_cycle[i];
            last_burst = env.vox[p].r_last_addr[i];
            port = p;
          end
      if (last_burst == 0) begin
        env.fail("last beat", "no voxel burst found in the clean run");
        return;
      end

      // Make sure the error window meets one read only
      foreach (env.vox[port].ar_log_addr[i])
        if (env.vox[port].ar_log_addr[i] == last_burst) reads++;
      beats = first.brick_bytes() / 16;
      $display("[%s] last voxel burst of the job at %010h on %s, %0d beats, read %0d times",
               env.test_name, last_burst, env.vox[port].name, beats, reads);
      if (reads != 1) begin
        env.fail("last beat", "the job's last brick is read more than once, choose another view");
        return;
      end

      for (int policy = 0; policy < 2; policy++) begin
        string job = $sformatf("last-beat error, policy %0d", policy);
        longint unsigned error_beat = last_burst + 16 * (beats - 1);
        longint unsigned slot_addr, error_at = 0, desc_at = 0, desc_done = 0;
        longint unsigned busy_clear = 0, next_request = 0, last_voxel = 0;
        int unsigned first_slot;
        int records = 0;
        bit [31:0] status, done_before, done_after;

        env.host.write_ok(REG_ABORT_POLICY, policy ? 32'h1 << POLICY_ABORT_AXI : 32'h0);
        env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
        env.host.read_ok(REG_JOBS_DONE, done_before);
        foreach (env.vox[p]) env.vox[p].clear_logs();
        env.shr.clear_logs();

        // Hold the last burst back and put an error on its last beat
        env.mem.add_error(error_beat, 16, AXI_RESP_SLVERR);
        env.vox[port].hold_addr = last_burst;
        env.vox[port].hold = 1;
        again = on_view(first, m);
        first_slot = env.head;
        env.submit(again);
        if (policy) expect_error(ST_ABORTED);
        else if (env.expected[$].status != ST_ERROR)
          env.fail(job, "model does not predict ST_ERROR for the poisoned brick");
        env.doorbell();

        // Ring for the next job once the held burst is due, and release the burst as soon
        // as the descriptor read is accepted
        second = env.make_job("sphere", 20, 18, 16, FMT_U12, MODE_COMPOSITE, 0, m);
        slot_addr = env.ring_base + DESC_BYTES * env.head;
        env.submit(second);
        for (int waited = 0; waited < 1_000_000 && !env.vox[port].holding(); waited += 10)
          wait_cycles(10);
        if (!env.vox[port].holding()) begin
          env.fail(job, "the held burst was never requested");
          env.vox[port].hold = 0;
          env.wait_and_check();
          env.mem.clear_errors();
          return;
        end
        env.doorbell();
        for (int waited = 0; waited < 10_000 && desc_at == 0; waited++) begin
          wait_cycles(1);
          foreach (env.shr.ar_log_addr[i])
            if (env.shr.ar_log_id[i] == 0 && env.shr.ar_log_addr[i] == slot_addr)
              desc_at = env.shr.ar_log_cycle[i];
        end
        env.vox[port].hold = 0;
        $display("[%s] %s: descriptor read accepted at cycle %0d, burst released at %0d",
                 env.test_name, job, desc_at, now());

        // Poll render_busy from the erroring beat on
        for (int poll = 0; poll < 20_000 && busy_clear == 0; poll++) begin
          env.host.read_ok(REG_STATUS, status);
          if (error_at == 0 && env.vox[port].r_error_cycle.size() != 0)
            error_at = env.vox[port].r_error_cycle[0];
          if (error_at != 0 && !status[3]) busy_clear = now();
          foreach (env.vox[p])
            if (env.vox[p].first_read(second.vol_base, second.volume_bytes()) != 0) poll = 20_000;
        end
        env.wait_and_check();
        env.mem.clear_errors();

        // Check that the error hit the job's last voxel beat inside the descriptor read
        foreach (env.shr.r_last_addr[i])
          if (env.shr.r_last_id[i] == 0 && env.shr.r_last_addr[i] == slot_addr)
            desc_done = env.shr.r_last_cycle[i];
        foreach (env.vox[p])
          foreach (env.vox[p].r_last_addr[i])
            if (env.vox[p].r_last_addr[i] >= again.vol_base &&
                env.vox[p].r_last_addr[i] < again.vol_base + again.volume_bytes() &&
                env.vox[p].r_last_cycle[i] > last_voxel)
              last_voxel = env.vox[p].r_last_cycle[i];
        if (error_at == 0) env.fail(job, "the erroring beat was never returned");
        else if (error_at != last_voxel)
          env.fail(job, $sformatf(
                   "error beat at cycle %0d, the job's last voxel beat at %0d",
                   error_at, last_voxel));
        if (desc_at == 0 || desc_done == 0 || error_at <= desc_at || error_at >= desc_done)
          env.fail(job, $sformatf(
                   "error beat at cycle %0d outside the descriptor read, %0d to %0d",
                   error_at, desc_at, desc_done));
        else
          $display("[%s] %s: error beat at cycle %0d, descriptor read from %0d to %0d",
                   env.test_name, job, error_at, desc_at, desc_done);

        // Check one record per job, and one erroring beat counted and logged
        foreach (env.shr.aw_log_addr[i])
          if (env.shr.aw_log_addr[i] == env.rec_base + REC_BYTES * first_slot) records++;
        env.host.read_ok(REG_JOBS_DONE, done_after);
        if (records != 1 || done_after - done_before != 2)
          env.fail(job, $sformatf(
                   "record writes expected 1 and 2 in all, actual %0d and %0d",
                   records, done_after - done_before));
        check_uncorrected(job, again.job_id, 1);
        check_irq(job, 9'h1 << IRQ_AXI_ERROR | 9'h1 << (policy ? IRQ_JOB_ABORT : IRQ_JOB_ERROR));
        check_elog(job, again.job_id, '{ARR_AXI_VOX0, ARR_AXI_VOX1}, error_beat);

        // Measure the recovery to render_busy at 0. When the next job entered the render
        // stage first, its first voxel request bounds the recovery from above.
        if (policy && error_at != 0) begin
          longint unsigned recovered = busy_clear;
          foreach (env.vox[p]) begin
            longint unsigned t = env.vox[p].first_read(second.vol_base, second.volume_bytes());
            if (t != 0 && (next_request == 0 || t < next_request)) next_request = t;
          end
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
    endtask

    // Run the test named by the plusarg
    task integrity_tests(string name);
      if (name == "integrity") integrity();
      else last_beat_error();
    endtask
