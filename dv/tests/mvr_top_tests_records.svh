// Record status, flags, check order and abort timing

    // Cycle of the shared port, read between edges
    function longint unsigned shared_cycle();
      return env.shr.cycle;
    endfunction

    // Small plain job viewed along z
    function mvr_ref_desc cube_job(bit [7:0] lut_set);
      int signed m[3][4];
      mvr_tb_views::axis(2, 1, m);
      return env.make_job("sphere", 8, 8, 8, FMT_U8, MODE_COMPOSITE, 0, m, lut_set);
    endfunction

    // Give the job's expected outcome, and fail when the model predicts another
    function void expect_outcome(string job, status_e status);
      mvr_ref_result r = env.expected[$];
      if (r.status != status)
        env.fail(job, $sformatf("model predicts %s, the specification gives %s", r.allowed_text(),
                                status.name()));
      r.allowed.delete();
      r.allowed.push_back(status);
      r.status = status;
    endfunction

    // Check the record's counts and flags exactly
    function void check_counts(string job, bit [15:0] job_id, int unsigned uncorrected,
                               bit [7:0] flags);
      record_t rec = record_of(job_id);
      if (rec.corrected != 0)
        env.fail(job, $sformatf("record corrected expected 0, actual %0d", rec.corrected));
      if (rec.uncorrected != uncorrected)
        env.fail(job, $sformatf("record uncorrected expected %0d, actual %0d", uncorrected,
                                rec.uncorrected));
      if (rec.flags != flags)
        env.fail(job, $sformatf("record flags expected %02h, actual %02h", flags, rec.flags));
    endfunction

    // Read and clear the interrupt status, and check the job bits exactly
    task check_job_irq(string job, bit [8:0] must_set, bit [8:0] must_clear);
      bit [31:0] status;
      env.host.read_ok(REG_IRQ_STATUS, status);
      if ((status[8:0] & must_set) != must_set || (status[8:0] & must_clear) != 0)
        env.fail(job, $sformatf("IRQ_STATUS expected bits %03h set and %03h clear, actual %03h",
                                must_set, must_clear, status[8:0]));
      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
    endtask

    // CRC of a base plane with some pixels replaced
    function bit [31:0] crc_of(bit [63:0] pixel[]);
      byte unsigned bytes[$];
      foreach (pixel[i]) for (int b = 0; b < 8; b++) bytes.push_back(pixel[i][8*b+:8]);
      return mvr_ref_crc::update(0, bytes);
    endfunction

    // Make one burst on the shared port answer SLVERR. The window is placed between edges,
    // before the burst is accepted, and removed after, so that no other burst meets it.
    // kind 0 is the write burst number `index` into [base, base + bytes), kind 1 the write
    // burst that completes `index` beats there, kind 2 the first read burst with ID `index`
    // that touches the region. The first address of the burst goes to `hit`.
    task error_one_burst(int kind, longint unsigned base, longint unsigned bytes, int index,
                         output longint unsigned hit, input int unsigned limit = 200_000);
      int bursts = 0;
      longint unsigned beats = 0;
      hit = 0;
      for (int unsigned waited = 0; waited < limit; waited++) begin
        mvr_pkg::axi_req_t req;
        mvr_pkg::axi_rsp_t rsp;
        @(negedge env.host.vif.clk_i);
        req = env.shr.vif.req;
        rsp = env.shr.vif.rsp;
        if (kind < 2 && req.aw_valid && rsp.aw_ready && req.aw.addr >= base &&
            req.aw.addr < base + bytes) begin
          bursts++;
          beats += req.aw.len + 1;
          if ((kind == 0 && bursts == index) || (kind == 1 && beats == longint'(index)))
            hit = req.aw.addr;
        end
        if (kind == 2 && req.ar_valid && rsp.ar_ready && req.ar.id == index &&
            req.ar.addr < base + bytes && base < req.ar.addr + 16 * (req.ar.len + 1))
          hit = req.ar.addr;
        if (hit != 0) begin
          env.mem.add_error(hit, 16, AXI_RESP_SLVERR);
          @(negedge env.host.vif.clk_i);
          env.mem.clear_errors();
          $display("[%s] SLVERR on the burst at %010h", env.test_name, hit);
          return;
        end
      end
      env.fail("error injection", "the burst to answer with SLVERR never came");
    endtask

    // Check order: the inverse-warp part of check 8 against later checks and earlier ones
    task records_check_order();
      string names[$];
      status_e wanted[$];
      int signed scale[$];
      names  = '{"identity, base-plane size 16", "diagonal 2, base-plane size 16",
                 "diagonal 3, base-plane size 16", "identity, image width 0",
                 "identity, image pitch too small", "identity, image outside the window",
                 "identity, image over the base plane", "identity, volume outside the window",
                 "identity, base-plane pitch not aligned", "identity, ss_log2 3"};
      wanted = '{ST_REJ_VIEW, ST_REJ_VIEW, ST_REJ_FIT, ST_REJ_VIEW, ST_REJ_VIEW, ST_REJ_VIEW,
                 ST_REJ_VIEW, ST_REJ_RANGE, ST_REJ_ALIGN, ST_REJ_SS};
      scale  = '{1, 2, 3, 1, 1, 1, 1, 1, 1, 1};
      foreach (names[i]) begin
        mvr_ref_desc d = cube_job(8'h21);

        // Set the 3x3 part to a diagonal in raw units, which leaves I00 = 2^32 / scale
        foreach (d.m[r, c]) d.m[r][c] = (r == c) ? scale[i] : 0;
        case (i)
          0, 1, 2: d.bp_size = 16;
          3: d.img_width = 0;
          4: d.img_pitch = 16;
          5: d.img_base = env.win_limit;
          6: d.img_base = d.bp_base;
          7: d.vol_base = env.win_limit;
          8: d.bp_pitch = d.bp_pitch + 8;
          default: d.ss_log2 = 2'd3;
        endcase
        $display("[%s] descriptor %0d: %s, expect %s", env.test_name, i, names[i],
                 wanted[i].name());
        env.submit(d);
        expect_outcome(names[i], wanted[i]);
      end

      // Follow with a good job, whose LUT set none of the others names
      env.submit(cube_job(1));
      run_jobs();
      $display("[%s] %0d descriptors checked", env.test_name, names.size());
    endtask

    // One job whose base-plane write burst `index` (0 for the last) answers SLVERR, which
    // leaves the burst's data unwritten in the testbench memory
    task bp_write_error_job(string job, int index, bit policy);
      mvr_ref_desc d = error_job();
      mvr_ref_result r;
      longint unsigned hit;
      longint unsigned beats;
      bit [63:0] previous[];
      bit [63:0] pixel[];
      bit [7:0] flags;

      env.host.write_ok(REG_ABORT_POLICY, policy ? 32'h1 << POLICY_ABORT_AXI : 32'h0);
      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
      env.submit(d);
      r = env.expected[$];
      expect_outcome(job, ST_OK);
      expect_error(policy ? ST_ABORTED : ST_ERROR);

      // Note what the base plane holds before the job
      previous = new[r.bw * r.bh];
      for (int v = 0; v < r.bh; v++)
      for (int u = 0; u < r.bw; u++)
      previous[v*r.bw+u] = env.mem.rd(d.bp_base + v * d.bp_pitch + 8 * u, 8);
      beats = r.bh * ((r.bw + 1) / 2);

      // Run the job with the error, then a clean job
      env.submit(error_job());
      env.doorbell();
      error_one_burst(index == 0 ? 1 : 0, d.bp_base, d.bp_size, index == 0 ? int'(beats) : index,
                      hit);

      // The burst's pixels keep their old contents, and the read-back CRC covers them
      pixel = new[r.bw * r.bh];
      for (int v = 0; v < r.bh; v++)
      for (int u = 0; u < r.bw; u++) begin
        longint unsigned addr = d.bp_base + v * d.bp_pitch + 8 * u;
        bit written = 1;
        foreach (env.shr.aw_log_addr[k])
        if (env.shr.aw_log_addr[k] == hit && addr >= hit && addr < hit + env.shr.aw_log_bytes[k])
          written = 0;
        pixel[v*r.bw+u] = written ? r.pixel[v*r.bw+u] : previous[v*r.bw+u];
      end
      r.image_defined = 0;
      env.wait_and_check();

      // Check the record and the interrupts
      flags = {6'h0, 1'b0, r.lut_loaded};
      check_counts(job, d.job_id, 1, flags);
      if (!policy && record_of(d.job_id).crc != crc_of(pixel))
        env.fail(job, $sformatf("record crc expected %08h (the data read back), actual %08h",
                                crc_of(pixel), record_of(d.job_id).crc));
      if (policy) check_job_irq(job, 9'h1 << IRQ_AXI_ERROR | 9'h1 << IRQ_JOB_ABORT,
                                9'h1 << IRQ_JOB_ERROR);
      else check_job_irq(job, 9'h1 << IRQ_AXI_ERROR | 9'h1 << IRQ_JOB_ERROR, 9'h1 << IRQ_JOB_ABORT);
      $display("[%s] %s: record status %02h, uncorrected %0d, flags %02h, crc %08h", env.test_name,
               job, record_of(d.job_id).status, record_of(d.job_id).uncorrected,
               record_of(d.job_id).flags, record_of(d.job_id).crc);
    endtask

    // A failed base-plane write whose data was not stored ends ST_ERROR, or ST_ABORTED with
    // the policy on, on the second burst and on the last
    task records_bp_write();
      if (env.loopback) return;
      bp_write_error_job("second base-plane burst, policy 0", 2, 0);
      bp_write_error_job("second base-plane burst, policy 1", 2, 1);
      bp_write_error_job("last base-plane burst, policy 0", 0, 0);
      bp_write_error_job("last base-plane burst, policy 1", 0, 1);
      env.host.write_ok(REG_ABORT_POLICY, 0);
    endtask

    // Record flag bit 1 follows poisoned data that was used, and no other error
    task records_flag_poison();
      mvr_ref_desc d;
      mvr_ref_result r;
      longint unsigned hit;
      string job;
      if (env.loopback) return;

      // LUT beat at byte 32,000 (colour entries 4000 and 4001), which no sample reads
      job = "LUT beat of entries 4000 and 4001";
      d = cube_job(8'h31);
      d.win_lo = 0;
      d.win_scale = 1;
      d.win_shift = 8;
      env.mem.add_error(d.lut_base + 32_000, 16, AXI_RESP_SLVERR);
      env.submit(d);
      expect_outcome(job, ST_ERROR);
      env.expected[$].need_uncorrected = 1;
      if (env.expected[$].poison_used) env.fail(job, "model expects a sample to read entry 4000");
      run_jobs();
      env.mem.clear_errors();
      check_counts(job, d.job_id, 1, 8'h01);

      // LUT beat of colour entries 0 and 1, which the empty voxels read
      job = "LUT beat of entries 0 and 1";
      d = cube_job(8'h32);
      d.win_lo = 0;
      d.win_scale = 1;
      d.win_shift = 8;
      env.mem.add_error(d.lut_base, 16, AXI_RESP_SLVERR);
      env.submit(d);
      expect_outcome(job, ST_ERROR);
      env.expected[$].need_uncorrected = 1;
      if (!env.expected[$].poison_used) env.fail(job, "model expects no sample to read entry 0");
      run_jobs();
      env.mem.clear_errors();
      check_counts(job, d.job_id, 1, 8'h03);

      // Voxel burst error on a brick inside the sphere, which taken samples read
      job = "voxel brick (1, 1, 1)";
      d = cube_job(8'h32);
      env.mem.add_error(d.brick_addr(1, 1, 1), 16, AXI_RESP_SLVERR);
      env.submit(d);
      expect_outcome(job, ST_ERROR);
      env.expected[$].need_uncorrected = 1;
      if (!env.expected[$].poison_used) env.fail(job, "model expects no sample to read the brick");
      r = env.expected[$];
      run_jobs();
      env.mem.clear_errors();
      check_counts(job, d.job_id, 1, {6'h0, 1'b1, r.lut_loaded});

      // Warp tile read (ID 4) and CRC read-back (ID 5), first beat of the first burst
      for (int id = 4; id <= 5; id++) begin
        job = (id == 4) ? "warp tile read" : "CRC read-back";
        d = cube_job(8'h32);
        env.submit(d);
        expect_outcome(job, ST_OK);
        expect_error(ST_ERROR);
        r = env.expected[$];

        // The read-back starts at the first beat of row 0, which enters the CRC as zero
        if (id == 5) begin
          bit [63:0] pixel[] = r.pixel;
          pixel[0] = '0;
          if (r.bw > 1) pixel[1] = '0;
          r.crc = crc_of(pixel);
        end
        env.doorbell();
        error_one_burst(2, d.bp_base, d.bp_size, id, hit);
        if (id == 5 && hit != d.bp_base)
          env.fail(job, $sformatf("first read-back burst expected at %010h, actual %010h",
                                  d.bp_base, hit));
        env.wait_and_check();
        check_counts(job, d.job_id, 1, {6'h0, 1'b0, r.lut_loaded});
        if (record_of(d.job_id).crc != r.crc)
          env.fail(job, $sformatf("record crc expected %08h, actual %08h", r.crc,
                                  record_of(d.job_id).crc));
      end

      // Image write error on its first beat
      job = "image write";
      d = cube_job(8'h32);
      env.mem.add_error(d.img_base, 16, AXI_RESP_SLVERR);
      env.submit(d);
      expect_outcome(job, ST_ERROR);
      expect_error(ST_ERROR);
      r = env.expected[$];
      run_jobs();
      env.mem.clear_errors();
      check_counts(job, d.job_id, 1, {6'h0, 1'b0, r.lut_loaded});

      // Base-plane write error, policy off
      bp_write_error_job("base-plane write", 3, 0);
      $display("[%s] flag cases done", env.test_name);
    endtask

    // Abort with its access phase placed against the last base-plane write response
    task records_abort_last();
      int first = -3, last = 4;
      if (env.loopback) return;
      void'($value$plusargs("abort_first=%d", first));
      void'($value$plusargs("abort_last=%d", last));
      env.shr.set_throughput();
      for (int waiting = 1; waiting >= 0; waiting--)
      for (int offset = first; offset <= last; offset++) abort_at_last_response(offset, waiting);
    endtask

    // Hold the response of the job's last base-plane write burst, then release it so that
    // it completes in cycle c and place the CTRL.abort write's access phase in c + offset
    task abort_at_last_response(int offset, bit waiting);
      mvr_ref_desc d, next;
      mvr_ref_result r;
      string job = $sformatf("abort at c%s%0d, %s", offset < 0 ? "" : "+", offset,
                             waiting ? "next job waiting" : "no job waiting");
      longint unsigned beats, seen_beats = 0, last_addr = 0;
      longint unsigned release_cycle, response_cycle = 0, access_cycle = 0;
      int bursts = 0, lead;
      bit seen[longint unsigned];
      bit [31:0] status, done_before, done_after;
      mvr_tb_axi_burst held;

      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
      env.host.read_ok(REG_JOBS_DONE, done_before);
      d = cube_job(8'h40);
      env.submit(d);
      r = env.expected[$];
      r.allowed.delete();
      r.allowed.push_back(ST_ABORTED);
      if (offset >= 0) r.allowed.push_back(ST_OK);
      if (waiting) begin
        next = cube_job(8'h40);
        next.m[0][3] = 32'sd3 << 15;
        env.submit(next);
      end
      beats = r.bh * ((r.bw + 1) / 2);
      env.doorbell();

      // Hold the burst that completes the base plane, once its data is in
      for (int unsigned waited = 0; held == null; waited++) begin
        @(negedge env.host.vif.clk_i);
        foreach (env.shr.write_rsp[i]) begin
          mvr_tb_axi_burst burst = env.shr.write_rsp[i];
          if (burst.addr < d.bp_base || burst.addr >= d.bp_base + d.bp_size || seen.exists(burst.addr))
            continue;
          seen[burst.addr] = 1;
          bursts++;
          seen_beats += burst.len;
          if (seen_beats == beats) begin
            held = burst;
            held.ready_at = '1;
          end
        end
        if (waited == 200_000) begin
          env.fail(job, "the job's last base-plane burst never came");
          return;
        end
      end

      // Wait for every other base-plane response
      for (int unsigned waited = 0; 1; waited++) begin
        int answered = 0;
        @(negedge env.host.vif.clk_i);
        foreach (env.shr.b_log_addr[i])
        if (env.shr.b_log_addr[i] >= d.bp_base && env.shr.b_log_addr[i] < d.bp_base + d.bp_size)
          answered++;
        if (answered == bursts - 1 && env.shr.b_active == null) break;
        if (waited == 10_000) begin
          env.fail(job, "the other base-plane responses never came");
          break;
        end
      end

      // The job renders and the next one has been fetched
      env.host.read_ok(REG_STATUS, status);
      $display("[%s] %s: STATUS %08h before the abort", env.test_name, job, status);
      if (!status[3] || status[11:8] != (waiting ? 2 : 1))
        env.fail(job, $sformatf("STATUS expected render_busy 1 and recq_count %0d, actual %08h",
                                waiting ? 2 : 1, status));

      // Start the APB write `lead` edges from now and release the response so that it
      // completes offset cycles before the access phase
      @(negedge env.host.vif.clk_i);
      lead = (offset > 1) ? offset - 1 : 0;
      release_cycle = shared_cycle() + longint'(1 + lead - offset);
      fork
        begin
          bit [31:0] unused;
          bit slverr;
          repeat (lead + 1) @(posedge env.host.vif.clk_i);
          env.host.transfer(1, REG_CTRL, 32'h3, 4'hF, unused, slverr, 1);
          @(negedge env.host.vif.clk_i);
          access_cycle = shared_cycle();
        end
        begin
          while (shared_cycle() < release_cycle) @(negedge env.host.vif.clk_i);
          held.ready_at = release_cycle;
        end
      join

      // Find the cycle of the held response, which can come after the abort
      for (int waited = 0; response_cycle == 0 && waited < 100; waited++) begin
        foreach (env.shr.b_log_addr[i]) if (env.shr.b_log_addr[i] == held.addr)
          response_cycle = env.shr.b_log_cycle[i];
        if (response_cycle == 0) @(negedge env.host.vif.clk_i);
      end
      $display("[%s] %s: last response in cycle %0d, abort access phase in cycle %0d",
               env.test_name, job, response_cycle, access_cycle);
      if (response_cycle == 0 || longint'(access_cycle) - longint'(response_cycle) != offset)
        env.fail(job, $sformatf("abort access phase expected at c%s%0d, actual c%s%0d",
                                offset < 0 ? "" : "+", offset,
                                access_cycle < response_cycle ? "-" : "+",
                                access_cycle < response_cycle ? response_cycle - access_cycle :
                                access_cycle - response_cycle));

      // Every job has exactly one record, the next one bit-exact
      env.wait_and_check();
      env.host.read_ok(REG_JOBS_DONE, done_after);
      if (done_after - done_before != (waiting ? 2 : 1))
        env.fail(job, $sformatf("JOBS_DONE expected to advance by %0d, actual %0d", waiting ? 2 : 1,
                                done_after - done_before));
      if (record_of(d.job_id).status == ST_ABORTED)
        check_job_irq(job, 9'h1 << IRQ_JOB_DONE | 9'h1 << IRQ_JOB_ABORT, 9'h1 << IRQ_JOB_ERROR);
      else
        check_job_irq(job, 9'h1 << IRQ_JOB_DONE, 9'h1 << IRQ_JOB_ABORT | 9'h1 << IRQ_JOB_ERROR);
      env.host.read_ok(REG_STATUS, status);
      if (!status[0]) env.fail(job, $sformatf("STATUS expected idle, actual %08h", status));
      $display("[%s] %s: record status %02h", env.test_name, job, record_of(d.job_id).status);
    endtask
