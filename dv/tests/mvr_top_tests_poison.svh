// Poisoned footprints and the stage bits of STATUS

    localparam int LATE_CYCLES = 400;
    localparam int STATUS_MARGIN = 4;

    // Render a job again with the footprint offsets lo .. hi on every axis, and give the
    // taken samples whose footprint meets a poisoned brick
    function longint unsigned poisoned_samples(mvr_ref_desc d, int lo, int hi);
      mvr_ref_view view = new();
      mvr_ref_render probe = new();
      view.compute(d);
      probe.footprint_lo = lo;
      probe.footprint_hi = hi;
      probe.run(env.mem, d, view, env.model.luts.current());
      return probe.samples_poisoned;
    endfunction

    // MIP and MinIP jobs whose poisoned samples leave their rays as the front sample set them.
    // Every voxel is 0x8000 (slice Z = 0 at 0 for MinIP) and brick (0, 0, 1) answers SLVERR
    // on its first beat. MinIP shares the set that MIP loaded.
    task flag_poison_mip();
      bit [1:0] modes[2] = '{MODE_MIP, MODE_MINIP};
      bit [7:0] wanted[2] = '{8'h03, 8'h02};
      int signed m[3][4];
      env.set_throughput();
      if (!env.loopback) env.host.write_ok(REG_ABORT_POLICY, 0);
      mvr_tb_views::axis(2, 1, m);
      foreach (modes[k]) begin
        string job = (modes[k] == MODE_MIP) ? "MIP" : "MinIP";
        mvr_ref_desc d = env.make_job("ramp", 8, 8, 8, FMT_U16, modes[k], 0, m, 8'h71);
        mvr_ref_result r;
        record_t rec;
        longint unsigned reached;

        // Fill the volume and poison the brick
        for (int z = 0; z < 8; z++)
          for (int y = 0; y < 8; y++)
            for (int x = 0; x < 8; x++)
              env.mem.wr(d.voxel_addr(x, y, z), (modes[k] == MODE_MINIP && z == 0) ? 0 : 16'h8000,
                         2);
        env.mem.add_error(d.brick_addr(0, 0, 1), 16, AXI_RESP_SLVERR);
        env.submit(d);
        r = env.expected[$];
        reached = poisoned_samples(d, -1, 2);
        $display("[%s] %s job %04h: %0d taken samples reach brick (0, 0, 1), model flags %02h",
                 env.test_name, job, d.job_id, reached, {6'h0, r.poison_used, r.lut_loaded});

        // Hold the model to the figures of the case
        if (r.status != ST_ERROR || {6'h0, r.poison_used, r.lut_loaded} != wanted[k])
          env.fail(job, $sformatf("model predicts %s with flags %02h, expected ST_ERROR with %02h",
                                  r.allowed_text(), {6'h0, r.poison_used, r.lut_loaded},
                                  wanted[k]));
        if (modes[k] == MODE_MIP && reached != 216)
          env.fail(job, $sformatf("model has %0d poisoned taken samples, expected 216", reached));

        run_jobs();
        env.mem.clear_errors();
        check_counts(job, d.job_id, 1, wanted[k]);
        rec = record_of(d.job_id);
        if (rec.status != ST_ERROR)
          env.fail(job, $sformatf("record status expected %02h, actual %02h", ST_ERROR, rec.status));
        $display("[%s] %s job %04h: record status %02h, uncorrected %0d, flags %02h",
                 env.test_name, job, d.job_id, rec.status, rec.uncorrected, rec.flags);
      end
    endtask

    // Ramp job of 8 x 12 x 12 u16 voxels in composite mode that no ray takes to the threshold,
    // cropped on object axis `axis` at `bound` (Q12.4). The crop keeps the low side, or the
    // high side on a reversed walk, and leaves the other axes open.
    function mvr_ref_desc gradient_job(int axis, int bound, bit reversed, int signed m[3][4],
                                       int ss_log2);
      mvr_ref_desc d = env.make_job("ramp", 8, 12, 12, FMT_U16, MODE_COMPOSITE, ss_log2, m, 8'h72);
      d.threshold = 12'hFFF;
      d.reload = 1;
      d.crop = CROP_INSIDE;
      d.crop_lo = '{-16'sd32, -16'sd32, -16'sd32};
      d.crop_hi = '{16'sd320, 16'sd320, 16'sd320};
      if (reversed) d.crop_lo[axis] = 16'(bound);
      else d.crop_hi[axis] = 16'(bound);
      return d;
    endfunction

    // Choose the brick of row or layer `index` along `axis` that the most taken samples reach
    // through their gradient neighbours and none through its own cell. Bricks at `last` on the
    // other axis are left out, because with `index` they are the walk's final bricks, whose
    // data no later burst can overtake. The brick's first coordinate is -1 when none qualifies.
    function void neighbour_brick(mvr_ref_desc d, int axis, int index, int last,
                                  output int brick[3]);
      longint unsigned best = 0;
      brick = '{-1, -1, -1};
      for (int bx = 0; bx < int'(d.bricks(0)); bx++)
        for (int other = 0; other < int'(d.bricks(3 - axis)); other++) begin
          int candidate[3];
          longint unsigned reached, inner;
          if (other == last) continue;
          candidate[0] = bx;
          candidate[axis] = index;
          candidate[3-axis] = other;
          env.mem.add_error(d.brick_addr(candidate[0], candidate[1], candidate[2]), 16,
                            AXI_RESP_SLVERR);
          reached = poisoned_samples(d, -1, 2);
          inner = poisoned_samples(d, 0, 1);
          env.mem.clear_errors();
          if (inner == 0 && reached > best) begin
            best  = reached;
            brick = candidate;
          end
        end
    endfunction

    // Check that a late burst returned its data at least LATE_CYCLES after its address, and
    // after a burst that was accepted later on the same port
    function void check_late(string label, longint unsigned addr);
      foreach (env.vox[p]) begin
        mvr_tb_axi_sub port = env.vox[p];
        longint unsigned accepted = 0, done = 0;
        bit later[longint unsigned];
        bit overtaken = 0;
        foreach (port.ar_log_addr[i]) if (port.ar_log_addr[i] == addr) accepted = port.ar_log_cycle[i];
        if (accepted == 0) continue;
        foreach (port.r_last_addr[i]) if (port.r_last_addr[i] == addr) done = port.r_last_cycle[i];
        foreach (port.ar_log_addr[i])
          if (port.ar_log_cycle[i] > accepted && port.ar_log_cycle[i] < done)
            later[port.ar_log_addr[i]] = 1;
        foreach (port.r_last_addr[i])
          if (port.r_last_cycle[i] > accepted && port.r_last_cycle[i] < done &&
              later.exists(port.r_last_addr[i]))
            overtaken = 1;
        $display("[%s] %s: late brick accepted in cycle %0d on %s, last beat in cycle %0d",
                 env.test_name, label, accepted, port.name, done);
        if (done < accepted + LATE_CYCLES || !overtaken)
          env.fail(label, $sformatf(
                   "late brick's data expected %0d cycles after its address and after a later burst, actual %0d cycles, overtaken %0b",
                   LATE_CYCLES, done - accepted, overtaken));
        return;
      end
      env.fail(label, $sformatf("late brick at %010h never read", addr));
    endfunction

    // Taken samples whose footprint reaches a poisoned brick only through their gradient
    // neighbours, on the next brick row (axis y) or layer (axis z), with the brick's data in
    // time or late, each with a control whose brick lies one voxel outside every footprint
    task flag_poison_gradient();
      string views[5] = '{"+Z view", "-Z view with sx and sy below 0", "+Z view at SS 2",
                          "+Z view at SS 4", "+Z view with a small shear"};
      smooth_lut(8'h72, 200);
      if (!env.loopback) env.host.write_ok(REG_ABORT_POLICY, 0);
      foreach (views[variant]) gradient_batch(variant, views[variant]);
    endtask

    // One view's eight jobs: both axes, in time and late, case and control
    task gradient_batch(int variant, string view_name);
      int signed m[3][4];
      int ss_log2 = 0;
      bit reversed = 0;
      int brick[3][3];
      mvr_ref_desc jobs[$];
      int axes[$];
      bit slow[$];
      bit control[$];
      string labels[$];
      bit [7:0] wanted[$];

      case (variant)
        1: begin
          mvr_tb_views::oblique(186.0, 10.0, m);
          reversed = 1;
        end
        4: mvr_tb_views::oblique(6.0, -5.0, m);
        default: begin
          mvr_tb_views::axis(2, 1, m);
          ss_log2 = (variant == 3) ? 2 : (variant == 2) ? 1 : 0;
        end
      endcase

      // Build the jobs. The cases end at 6.5 voxels (4.5 reversed, 6.0 on z in the +Z view),
      // and the controls end short of the brick's reach.
      for (int axis = 1; axis <= 2; axis++)
        for (int late = 0; late < 2; late++)
          for (int kind = 0; kind < 2; kind++) begin
            int bound;
            if (kind == 1) bound = reversed ? 81 : 95;
            else bound = reversed ? 72 : (variant == 0 && axis == 2) ? 96 : 104;
            jobs.push_back(gradient_job(axis, bound, reversed, m, ss_log2));
            axes.push_back(axis);
            slow.push_back(late);
            control.push_back(kind);
          end

      // Choose each axis's brick before any error window of the batch is set
      for (int axis = 1; axis <= 2; axis++) begin
        if (variant == 0 && axis == 1) brick[axis] = '{0, 2, 1};
        else if (variant == 0) brick[axis] = '{0, 1, 2};
        else
          neighbour_brick(jobs[4*(axis-1)], axis, reversed ? 0 : 2,
                          reversed ? 0 : jobs[0].bricks(3 - axis) - 1, brick[axis]);
        if (brick[axis][0] < 0) begin
          env.fail(view_name, $sformatf("no brick on axis %0d is reached through neighbours alone",
                                        axis));
          return;
        end
      end

      // Poison each job's brick and hold the model to the case
      foreach (jobs[i]) begin
        mvr_ref_desc d = jobs[i];
        int b[3] = brick[axes[i]];
        longint unsigned addr = d.brick_addr(b[0], b[1], b[2]);
        longint unsigned reached, inner;
        mvr_ref_result r;
        string label = $sformatf("%s, %s neighbour, brick (%0d, %0d, %0d)%s%s", view_name,
                                 axes[i] == 1 ? "y" : "z", b[0], b[1], b[2],
                                 slow[i] ? ", data late" : "", control[i] ? ", control" : "");
        env.mem.add_error(addr, 16, AXI_RESP_SLVERR);
        if (slow[i]) foreach (env.vox[p]) env.vox[p].add_late(addr, d.brick_bytes(), LATE_CYCLES);
        env.submit(d);
        r = env.expected[$];
        reached = poisoned_samples(d, -1, 2);
        inner = control[i] ? poisoned_samples(d, -2, 3) : poisoned_samples(d, 0, 1);
        labels.push_back(label);
        wanted.push_back(control[i] ? 8'h01 : 8'h03);
        $display("[%s] %s: job %04h, crop %0d .. %0d, %0d taken samples reach the brick, %0d with a %s footprint",
                 env.test_name, label, d.job_id, d.crop_lo[axes[i]], d.crop_hi[axes[i]], reached,
                 inner, control[i] ? "6x6x6" : "2x2x2");
        if (!control[i] && (reached == 0 || inner != 0))
          env.fail(label, "no taken sample reaches the brick through its neighbours alone");
        if (control[i] && (reached != 0 || inner == 0))
          env.fail(label, "the brick is not just outside every taken sample's footprint");
        if (r.status != ST_ERROR || {6'h0, r.poison_used, r.lut_loaded} != wanted[$])
          env.fail(label, $sformatf("model predicts %s with flags %02h, expected ST_ERROR with %02h",
                                    r.allowed_text(), {6'h0, r.poison_used, r.lut_loaded},
                                    wanted[$]));
        if (variant == 0 && axes[i] == 1 && !control[i] && reached != 42)
          env.fail(label, $sformatf("model has %0d poisoned taken samples, expected 42", reached));
        foreach (r.pixel[k])
          if (r.pixel[k][63:52] >= 12'hFFF) begin
            env.fail(label, $sformatf("ray (u %0d, v %0d) reaches the threshold", k % r.bw,
                                      k / r.bw));
            break;
          end
      end
      env.doorbell();
      env.wait_and_check();

      // Check each record's counts and flags, and that late data came late
      foreach (jobs[i]) begin
        int b[3] = brick[axes[i]];
        longint unsigned addr = jobs[i].brick_addr(b[0], b[1], b[2]);
        int beats = 1;
        record_t rec = record_of(jobs[i].job_id);
        if (!env.loopback) begin
          beats = env.vox[0].error_beats(addr, jobs[i].brick_bytes()) +
              env.vox[1].error_beats(addr, jobs[i].brick_bytes());
          if (beats != 1)
            env.fail(labels[i], $sformatf("the memory answered %0d erroring beats, expected 1",
                                          beats));
          if (slow[i]) check_late(labels[i], addr);
        end
        check_counts(labels[i], jobs[i].job_id, beats, wanted[i]);
        if (rec.status != ST_ERROR)
          env.fail(labels[i], $sformatf("record status expected %02h, actual %02h", ST_ERROR,
                                        rec.status));
        $display("[%s] %s: record status %02h, uncorrected %0d, flags %02h", env.test_name,
                 labels[i], rec.status, rec.uncorrected, rec.flags);
      end
      env.mem.clear_errors();
      foreach (env.vox[p]) env.vox[p].clear_late();
    endtask

    // Check the STATUS reads whose access phase lies in [from, to]. With `exact` the masked
    // bits must equal `wanted`, otherwise at least one of them must be set. Cycles are given
    // from `origin`, B's descriptor read.
    function void status_window(string label, string rule, bit [31:0] values[$],
                                longint unsigned cycles[$], longint unsigned from,
                                longint unsigned to, bit [31:0] mask, bit exact,
                                bit [31:0] wanted, longint unsigned origin);
      int reads = 0, wrong = 0, first = -1;
      foreach (values[i])
        if (cycles[i] >= from && cycles[i] <= to) begin
          reads++;
          if (exact ? (values[i] & mask) != wanted : (values[i] & mask) == 0) begin
            if (first < 0) first = i;
            wrong++;
          end
        end
      $display("[%s] %s: %s, cycles %0d .. %0d after B's descriptor read, %0d reads, %0d wrong",
               env.test_name, label, rule, from - origin, to - origin, reads, wrong);
      if (reads == 0)
        env.fail(label, $sformatf("%s: no STATUS read between cycles %0d and %0d", rule, from, to));
      else if (wrong != 0)
        env.fail(label, $sformatf(
                 "%s: STATUS read %0d cycles after B's descriptor read expected %s, actual %08h, %0d of %0d reads wrong",
                 rule, cycles[first] - origin,
                 exact ? $sformatf("bits %08h at %08h", mask, wanted) :
                         $sformatf("one of bits %08h set", mask),
                 values[first], wrong, reads));
    endfunction

    // Last beat of the read bursts of a port that start in [base, base + bytes) with an ID,
    // any ID when negative, or 0
    function longint unsigned last_read_beat(mvr_tb_axi_sub port, longint unsigned base,
                                             longint unsigned bytes, int id = -1);
      longint unsigned last = 0;
      foreach (port.r_last_addr[i])
        if (port.r_last_addr[i] >= base && port.r_last_addr[i] < base + bytes &&
            (id < 0 || port.r_last_id[i] == id) && port.r_last_cycle[i] > last)
          last = port.r_last_cycle[i];
      return last;
    endfunction

    // Handshake of the first address at `addr` with ID `id` from cycle `after` on, or 0
    function longint unsigned first_address(bit write, longint unsigned addr, int id,
                                            longint unsigned after);
      if (write) begin
        foreach (env.shr.aw_log_addr[i])
          if (env.shr.aw_log_addr[i] == addr && env.shr.aw_log_id[i] == id &&
              env.shr.aw_log_cycle[i] >= after)
            return env.shr.aw_log_cycle[i];
      end else begin
        foreach (env.shr.ar_log_addr[i])
          if (env.shr.ar_log_addr[i] == addr && env.shr.ar_log_id[i] == id &&
              env.shr.ar_log_cycle[i] >= after)
            return env.shr.ar_log_cycle[i];
      end
      return 0;
    endfunction

    // Job A of 30 x 28 x 24 voxels renders while job B of 5 x 4 x 3 voxels is fetched behind
    // it, first naming the set of the active bank and then a set that it loads. A renders at
    // SS 4 in the second pair, so that B's load ends well before A's render.
    task status_load_busy();
      status_pair("B uses the active bank", 8'h73, 8'h73, 0);
      status_pair("B loads its set", 8'h73, 8'h74, 2);
    endtask

    // Read STATUS through the pair's run and check B's stage in the windows that the port
    // events bound
    task status_pair(string label, bit [7:0] lut_a, bit [7:0] lut_b, int a_ss_log2);
      int signed m[3][4];
      mvr_ref_desc a, b;
      int unsigned slot_a, slot_b;
      bit [31:0] values[$];
      longint unsigned cycles[$];
      longint unsigned start, desc_at, a_first, a_last, a_bp, a_rec, b_first, b_warp, b_rec = 0;
      int scanned;

      mvr_tb_views::oblique(35.0, -25.0, m);
      a = env.make_job("sphere", 30, 28, 24, FMT_U12, MODE_COMPOSITE, a_ss_log2, m, lut_a);
      b = env.make_job("sphere", 5, 4, 3, FMT_U12, MODE_COMPOSITE, 0, m, lut_b);
      env.submit(a);
      slot_a = env.expected[$].slot;
      env.submit(b);
      slot_b = env.expected[$].slot;
      if (lut_b == lut_a && env.expected[$].lut_loaded)
        env.fail(label, "model loads B's set, which the active bank holds");
      if (lut_b != lut_a && !env.expected[$].lut_loaded) env.fail(label, "model does not load B's set");
      if (env.loopback) begin
        env.wait_and_check();
        return;
      end

      // Read STATUS until B's record address is on the shared port
      scanned = env.shr.aw_log_addr.size();
      start = env.shr.cycle;
      env.doorbell();
      for (int poll = 0; b_rec == 0; poll++) begin
        bit [31:0] value;
        env.host.read_ok(REG_STATUS, value);
        @(negedge env.host.vif.clk_i);
        values.push_back(value);
        cycles.push_back(env.shr.cycle);
        for (; scanned < env.shr.aw_log_addr.size(); scanned++)
          if (env.shr.aw_log_addr[scanned] == env.rec_base + REC_BYTES * slot_b)
            b_rec = env.shr.aw_log_cycle[scanned];
        if (poll == 200_000) begin
          env.fail(label, "B's record never came");
          break;
        end
      end
      env.wait_and_check();

      // Find the port events
      desc_at = first_address(0, env.ring_base + DESC_BYTES * slot_b, 0, start);
      a_first = first_voxel_read(a, start);
      a_last = last_read_beat(env.vox[0], a.vol_base, a.volume_bytes());
      if (last_read_beat(env.vox[1], a.vol_base, a.volume_bytes()) > a_last)
        a_last = last_read_beat(env.vox[1], a.vol_base, a.volume_bytes());
      a_bp = env.shr.last_write_response(a.bp_base, a.bp_size);
      a_rec = first_address(1, env.rec_base + REC_BYTES * slot_a, 7, start);
      b_first = first_voxel_read(b, start);
      b_warp = last_read_beat(env.shr, b.bp_base, b.bp_size, 5);
      foreach (env.shr.aw_log_addr[i])
        if (env.shr.aw_log_addr[i] >= b.img_base &&
            env.shr.aw_log_addr[i] < b.img_base + b.img_pitch * b.img_height &&
            env.shr.aw_log_cycle[i] > b_warp)
          b_warp = env.shr.aw_log_cycle[i];
      $display("[%s] %s: from B's descriptor read in cycle %0d, A's first voxel read %0d, A's last voxel beat %0d, A's last base-plane response %0d, B's first voxel read %0d, B's last warp transfer %0d, A's record %0d, B's record %0d",
               env.test_name, label, desc_at, a_first - desc_at, a_last - desc_at,
               a_bp - desc_at, b_first - desc_at, b_warp - desc_at, a_rec - desc_at,
               b_rec - desc_at);
      if (desc_at == 0 || a_first == 0 || a_bp == 0 || a_rec == 0 || b_first == 0 || b_warp == 0) begin
        env.fail(label, "a port event of the pair is missing");
        return;
      end
      if (desc_at >= a_last) env.fail(label, "B's descriptor was read after A's last voxel beat");
      if (lut_b != lut_a) begin
        longint unsigned b_lut = last_read_beat(env.shr, b.lut_base, LUT_IMAGE_BYTES, 1);
        $display("[%s] %s: B's last LUT beat %0d cycles after its descriptor read", env.test_name,
                 label, b_lut - desc_at);
        if (b_lut == 0 || b_lut + 100 > a_bp)
          env.fail(label, "B's load does not end well before A's render, so B never waits");
      end
      if (b_first < a_bp + 3)
        env.fail(label, $sformatf("B's first voxel read came %0d cycles after A's last base-plane response, expected 3 or more",
                                  longint'(b_first) - longint'(a_bp)));

      // Check that B waits in the check or load stage while A renders, then renders and
      // warps. A leaves the render stage no earlier than the third cycle after its last
      // base-plane response, and the windows change over at that response to keep clear of
      // the exact cycle.
      status_window(label, "A in the render stage", values, cycles, a_first, a_bp, 32'h08, 0, 0,
                    desc_at);
      status_window(label, "B in the check or load stage", values, cycles,
                    desc_at + STATUS_MARGIN, a_bp, 32'h06, 0, 0, desc_at);
      status_window(label, "B in the load or render stage", values, cycles, a_bp + 1, b_first,
                    32'h0C, 0, 0, desc_at);
      status_window(label, "B in the render or warp stage", values, cycles, b_first, b_warp,
                    32'h18, 0, 0, desc_at);
      status_window(label, "recq_count 2", values, cycles, desc_at + STATUS_MARGIN, a_rec,
                    32'hF00, 1, 32'h200, desc_at);
    endtask
