// Stage watchdogs over waiting jobs, and the descriptor read order

    localparam int WAIT_POLL = 25;
    localparam int STATUS_SLACK = 8;
    localparam int EXCESS_CYCLES = 64;
    localparam int ABORT_DELAY = 200;

    // Figures of a job run alone with the watchdogs off, in cycles
    typedef struct {
      longint unsigned record_cycles;
      longint unsigned check_span;
      longint unsigned render_span;
      longint unsigned warp_span;
      longint unsigned longest_strip;
      int longest_index;
      int strips;
    } alone_figures_t;

    // Rotations about object x, y and z in radians, applied in that order
    function void rotated(real rx, real ry, real rz, output int signed m[3][4]);
      real cx = $cos(rx), sx = $sin(rx);
      real cy = $cos(ry), sy = $sin(ry);
      real cz = $cos(rz), sz = $sin(rz);
      real r[3][3];
      r[0] = '{cz * cy, cz * sy * sx - sz * cx, cz * sy * cx + sz * sx};
      r[1] = '{sz * cy, sz * sy * sx + cz * cx, sz * sy * cx - cz * sx};
      r[2] = '{-sy, cy * sx, cy * cx};
      for (int i = 0; i < 3; i++) begin
        for (int j = 0; j < 3; j++) m[i][j] = mvr_tb_views::fixed(r[i][j]);
        m[i][3] = mvr_tb_views::fixed(10.5 * (i + 1));
      end
    endfunction

    // Give a job a base plane and an image of its own, both the size of its base plane
    function mvr_ref_desc refit(mvr_ref_desc d);
      mvr_ref_view view = new();
      view.compute(d);
      d.bp_pitch = 16 * ((view.bw + 1) / 2);
      d.bp_size = d.bp_pitch * view.bh;
      d.bp_base = env.mem.alloc(d.bp_size, 16);
      d.img_width = view.bw;
      d.img_height = view.bh;
      d.img_pitch = (4 * view.bw + 15) / 16 * 16;
      d.img_base = env.mem.alloc(d.img_pitch * d.img_height, 16);
      env.mem.fill_junk(d.bp_base, d.bp_size, env.seed + 5);
      env.mem.fill_junk(d.img_base, d.img_pitch * d.img_height, env.seed + 6);
      return d;
    endfunction

    // Job around a phantom with its buffers sized to the view. Unlike make_job it fills no
    // oversized buffer, which would take minutes for a volume 2,048 voxels wide.
    function mvr_ref_desc fitted_job(string phantom, int unsigned nx, int unsigned ny,
                                     int unsigned nz, bit [1:0] format, int ss_log2,
                                     int signed m[3][4], bit [7:0] lut_set);
      mvr_ref_desc d = new();
      mvr_tb_volume vol = new(nx, ny, nz, format);
      case (phantom)
        "sphere": vol.sphere();
        "ramp": vol.ramp();
        default: vol.noise(env.seed ^ (nx * 131 + ny * 17 + nz));
      endcase
      d.format = format;
      d.mode = MODE_COMPOSITE;
      d.ss_log2 = ss_log2;
      d.lut_set = lut_set;
      d.threshold = 12'd3900;
      d.gm_shift = 4'd9;
      d.n = '{nx, ny, nz};
      d.win_lo = 16'h0800;
      d.win_scale = 16'd17;
      d.win_shift = 5'd8;
      d.m = m;
      d.ke = 600;
      d.kd = 2800;
      d.ks = 1800;
      d.spec = '{250, 230, 210};
      d.vol_base = env.mem.alloc(vol.footprint_bytes(), 128);
      d.map_base = env.mem.alloc((vol.bricks(0) * vol.bricks(1) * vol.bricks(2) + 7) / 8, 16);
      d.lut_base = env.lut_image(lut_set);
      vol.write(env.mem, d.vol_base, env.seed + nx);
      vol.write_bitmap(env.mem, d.map_base, 16'h2000);
      return refit(d);
    endfunction

    // Supervolume of 2,048 x 1 x 64 u8 voxels seen along +Z: 64 strips of one beam each
    function mvr_ref_desc long_render_job();
      int signed m[3][4];
      mvr_ref_desc d;
      mvr_tb_views::axis(2, 1, m);
      d = fitted_job("ramp", 2048, 1, 64, FMT_U8, 0, m, 8'h01);
      d.supervolume = 1;
      return d;
    endfunction

    function mvr_ref_desc waiting_job(bit [7:0] lut_set);
      int signed m[3][4];
      mvr_tb_views::oblique(35.0, -25.0, m);
      return fitted_job("sphere", 5, 4, 3, FMT_U12, 0, m, lut_set);
    endfunction

    // Port events of one job
    function longint unsigned descriptor_read(int unsigned slot, longint unsigned after);
      return first_address(0, env.ring_base + DESC_BYTES * slot, 0, after);
    endfunction

    // Descriptor reads of a slot from a cycle on, and the bytes of the first one
    function int descriptor_reads(int unsigned slot, longint unsigned after,
                                  output longint unsigned bytes);
      int count = 0;
      bytes = 0;
      foreach (env.shr.ar_log_addr[i])
        if (env.shr.ar_log_addr[i] == env.ring_base + DESC_BYTES * slot &&
            env.shr.ar_log_cycle[i] >= after) begin
          if (count == 0) bytes = env.shr.ar_log_bytes[i];
          count++;
        end
      return count;
    endfunction

    function longint unsigned descriptor_last_beat(int unsigned slot, longint unsigned after);
      foreach (env.shr.r_last_addr[i])
        if (env.shr.r_last_addr[i] == env.ring_base + DESC_BYTES * slot &&
            env.shr.r_last_id[i] == 0 && env.shr.r_last_cycle[i] >= after)
          return env.shr.r_last_cycle[i];
      return 0;
    endfunction

    function longint unsigned record_response(int unsigned slot, longint unsigned after);
      foreach (env.shr.b_log_addr[i])
        if (env.shr.b_log_addr[i] == env.rec_base + REC_BYTES * slot && env.shr.b_log_id[i] == 7 &&
            env.shr.b_log_cycle[i] >= after)
          return env.shr.b_log_cycle[i];
      return 0;
    endfunction

    function longint unsigned last_voxel_beat(mvr_ref_desc d);
      longint unsigned last = 0;
      foreach (env.vox[p])
        if (last_read_beat(env.vox[p], d.vol_base, d.volume_bytes()) > last)
          last = last_read_beat(env.vox[p], d.vol_base, d.volume_bytes());
      return last;
    endfunction

    // Last image write address and last CRC read-back address of a job
    function longint unsigned last_warp_request(mvr_ref_desc d);
      longint unsigned last = 0;
      longint unsigned image_bytes = d.img_pitch * d.img_height;
      foreach (env.shr.aw_log_addr[i])
        if (env.shr.aw_log_id[i] == 6 && env.shr.aw_log_addr[i] >= d.img_base &&
            env.shr.aw_log_addr[i] < d.img_base + image_bytes && env.shr.aw_log_cycle[i] > last)
          last = env.shr.aw_log_cycle[i];
      foreach (env.shr.ar_log_addr[i])
        if (env.shr.ar_log_id[i] == 5 && env.shr.ar_log_addr[i] >= d.bp_base &&
            env.shr.ar_log_addr[i] < d.bp_base + d.bp_size && env.shr.ar_log_cycle[i] > last)
          last = env.shr.ar_log_cycle[i];
      return last;
    endfunction

    // Last image write response and last CRC read-back beat of a job
    function longint unsigned warp_end(mvr_ref_desc d);
      longint unsigned last = last_read_beat(env.shr, d.bp_base, d.bp_size, 5);
      longint unsigned image = env.shr.last_write_response(d.img_base, d.img_pitch * d.img_height);
      return (image > last) ? image : last;
    endfunction

    // First LUT read address and last LUT beat of a job's set from a cycle on
    function void lut_span(mvr_ref_desc d, longint unsigned after, output longint unsigned first,
                           output longint unsigned last);
      first = 0;
      last = 0;
      foreach (env.shr.ar_log_addr[i])
        if (env.shr.ar_log_id[i] == 1 && env.shr.ar_log_cycle[i] >= after &&
            env.shr.ar_log_addr[i] >= d.lut_base &&
            env.shr.ar_log_addr[i] < d.lut_base + LUT_IMAGE_BYTES && first == 0)
          first = env.shr.ar_log_cycle[i];
      foreach (env.shr.r_last_addr[i])
        if (env.shr.r_last_id[i] == 1 && env.shr.r_last_cycle[i] >= after &&
            env.shr.r_last_addr[i] >= d.lut_base &&
            env.shr.r_last_addr[i] < d.lut_base + LUT_IMAGE_BYTES && env.shr.r_last_cycle[i] > last)
          last = env.shr.r_last_cycle[i];
    endfunction

    // Strips of the long job, each from its first read of a brick that no other strip reads
    // to the last write response of its base-plane columns. The strip watchdog's count lies
    // inside this span.
    function void strip_spans(mvr_ref_desc d, longint unsigned after,
                              output longint unsigned longest, output int longest_index,
                              output int strips);
      mvr_ref_view view = new();
      longint unsigned first_read[longint unsigned];
      int bricks_per_strip = env.cfg.strip_w / 4;
      int layers = (d.n[2] + 3) / 4;
      view.compute(d);
      strips = (view.bw + env.cfg.strip_w - 1) / env.cfg.strip_w;
      longest = 0;
      longest_index = -1;

      // Note the first read of every brick
      foreach (env.vox[p])
        foreach (env.vox[p].ar_log_addr[i]) begin
          longint unsigned addr = env.vox[p].ar_log_addr[i];
          if (env.vox[p].ar_log_cycle[i] < after || addr < d.vol_base ||
              addr >= d.vol_base + d.volume_bytes())
            continue;
          if (!first_read.exists(addr) || env.vox[p].ar_log_cycle[i] < first_read[addr])
            first_read[addr] = env.vox[p].ar_log_cycle[i];
        end

      // Span each strip
      for (int s = 0; s < strips; s++) begin
        longint unsigned start = 0;
        longint unsigned finish = env.shr.last_write_response(
            d.bp_base + 8 * env.cfg.strip_w * s, 8 * env.cfg.strip_w);
        for (int bx = bricks_per_strip * s + 1; bx < bricks_per_strip * (s + 1) - 1; bx++)
          for (int bz = 0; bz < layers; bz++) begin
            longint unsigned addr = d.brick_addr(bx, 0, bz);
            if (first_read.exists(addr) && (start == 0 || first_read[addr] < start))
              start = first_read[addr];
          end
        if (start == 0 || finish <= start) begin
          env.fail("strip spans", $sformatf("strip %0d: first read in cycle %0d, last write response in cycle %0d",
                                            s, start, finish));
          continue;
        end
        if (finish - start > longest) begin
          longest = finish - start;
          longest_index = s;
        end
      end
    endfunction

    // Wait for every record while polling FATAL. Returns the fatal source, 0 when every
    // record came, and fails the run when neither happens within the limit.
    task wait_records_or_fatal(string label, int unsigned limit, output bit [3:0] source,
                               output longint unsigned fatal_at);
      bit [31:0] value;
      source = 0;
      fatal_at = 0;
      for (int unsigned waited = 0; waited < limit; waited += WAIT_POLL) begin
        wait_cycles(WAIT_POLL);
        env.host.read_ok(REG_FATAL, value);
        if (value[3:0] != 0) begin
          source = value[3:0];
          fatal_at = env.shr.cycle;
          return;
        end
        env.host.read_ok(REG_RING_TAIL, value);
        if (value == env.head) return;
      end
      env.host.read_ok(REG_RING_TAIL, value);
      env.fail(label, $sformatf("no record after %0d cycles, RING_TAIL %0d, head %0d", limit,
                                value, env.head));
      env.report_progress();
      $fatal(1, "%s: %s, records stopped", env.test_name, label);
    endtask

    // Show where a waiting job that ended ST_WATCHDOG spent its time
    function void explain_watchdog(string label, string name, mvr_ref_desc d, string previous_name,
                                   mvr_ref_desc previous, longint unsigned start,
                                   longint unsigned limit);
      record_t rec = record_of(d.job_id);
      longint unsigned first = first_voxel_read(d, start);
      longint unsigned bp = env.shr.last_write_response(d.bp_base, d.bp_size);
      longint unsigned warp = warp_end(previous);
      if (rec.status != ST_WATCHDOG) return;
      $display("[%s] %s: %s ended ST_WATCHDOG under WDOG_LIMIT %0d after %0d record cycles; from its first voxel read in cycle %0d to its last base-plane response in cycle %0d, then %0d cycles to the end of %s's warp in cycle %0d",
               env.test_name, label, name, limit, rec.cycles, first, bp,
               longint'(warp) - longint'(bp), previous_name, warp);
    endfunction

    // Report a fatal error that ended a run, and reset
    task report_fatal(string label, bit [3:0] source, longint unsigned fatal_at,
                      string since_name, longint unsigned since, string renderer_name,
                      mvr_ref_desc renderer);
      fatal_e code = fatal_e'(source);
      longint unsigned voxel_last = last_voxel_beat(renderer);
      env.fail(label, $sformatf(
               "FATAL expected 0, actual %0d (%s) by cycle %0d, %0d cycles after %s; %s's last voxel beat so far in cycle %0d, %0d voxel beats read",
               source, code.name(), fatal_at, fatal_at - since, since_name, renderer_name, voxel_last,
               env.vox[0].beats_read + env.vox[1].beats_read));
      env.reset_dut();
    endtask

    // Run a job alone with the watchdogs off, and take its figures from the ports
    task render_alone(mvr_ref_desc d, string label, output alone_figures_t f);
      longint unsigned start, desc_at, first, bp_last, record_at;
      int unsigned slot;
      record_t rec;
      env.host.write_ok(REG_WDOG_LIMIT, 0);
      start = env.shr.cycle;
      env.submit(d);
      slot = env.expected[$].slot;
      run_jobs();
      rec = record_of(d.job_id);
      desc_at = descriptor_read(slot, start);
      first = first_voxel_read(d, start);
      bp_last = env.shr.last_write_response(d.bp_base, d.bp_size);
      record_at = first_address(1, env.rec_base + REC_BYTES * slot, 7, start);
      f.record_cycles = rec.cycles;
      f.check_span = first - desc_at;
      f.render_span = bp_last - first;
      f.warp_span = record_at - bp_last;
      f.longest_strip = 0;
      f.longest_index = -1;
      f.strips = 0;
      if (d.supervolume) strip_spans(d, start, f.longest_strip, f.longest_index, f.strips);
      $display("[%s] %s alone, watchdogs off: record %0d cycles; descriptor read to first voxel read %0d, render %0d (first voxel read to last base-plane response), last base-plane response to record %0d",
               env.test_name, label, f.record_cycles, f.check_span, f.render_span, f.warp_span);
      if (d.supervolume)
        $display("[%s] %s: %0d strips of %0d cycles on average, the longest at most %0d (strip %0d)",
                 env.test_name, label, f.strips, f.render_span / f.strips, f.longest_strip,
                 f.longest_index);
    endtask

    // The watchdog limit for a wait behind the long job: 16 * WDOG_LIMIT at three quarters
    // of its render, or higher where the longest strip needs it. The first strip also waits
    // for the supervolume's base-plane clear, so it is about three times the average.
    function int unsigned wait_limit(alone_figures_t f);
      int unsigned limit = 32'(f.render_span * 3 / 64);
      longint unsigned work = (f.check_span > f.warp_span) ? f.check_span : f.warp_span;
      if (limit < f.longest_strip * 9 / 8) limit = 32'(f.longest_strip * 9 / 8);
      $display("[%s] WDOG_LIMIT %0d, stage limit %0d (%0d%% of A's render); longest strip at most %0d (%0d%% of the limit), longest stage work %0d",
               env.test_name, limit, 16 * limit, 100 * 16 * limit / f.render_span,
               f.longest_strip, 100 * f.longest_strip / limit, work);
      if (16 * limit > f.render_span * 15 / 16)
        env.fail("limit", $sformatf("the stage limit %0d leaves no wait behind a render of %0d cycles",
                                    16 * limit, f.render_span));
      if (work * 2 > 16 * limit)
        env.fail("limit", $sformatf("%0d cycles of stage work leave no margin under %0d", work,
                                    16 * limit));
      return limit;
    endfunction

    // Load set 1, render A alone with the watchdogs off, and choose the limit
    task calibrate_long(output mvr_ref_desc a, output alone_figures_t f,
                        output int unsigned limit);
      env.submit(waiting_job(8'h01));
      run_jobs();
      a = long_render_job();
      render_alone(a, "A", f);
      limit = wait_limit(f);
    endtask

    // Seed 1 queues two jobs behind a long render, other seeds wait in the load stage and in
    // the render drain
    task wdog_wait();
      mvr_ref_desc a;
      alone_figures_t f;
      int unsigned limit;
      if (env.loopback) return;
      env.set_throughput();
      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
      calibrate_long(a, f, limit);
      if (env.seed == 1) check_stage_wait(a, f, limit);
      else begin
        load_stage_wait(a, f, limit, 0);
        load_stage_wait(a, f, limit, 1);
        drain_wait();
      end
      env.host.write_ok(REG_WDOG_LIMIT, 32'h0100_0000);
    endtask

    // Job A renders for longer than 16 * WDOG_LIMIT while B waits in the load stage and C,
    // checked, waits in the check stage. Neither wait is counted, so no watchdog expires.
    task check_stage_wait(mvr_ref_desc a, alone_figures_t f, int unsigned limit);
      string label = "check stage wait";
      mvr_ref_desc b, c;
      int unsigned slots[3];
      longint unsigned start, fatal_at, exit_a, c_read, c_data, b_data;
      bit [3:0] source;
      bit [31:0] value;

      // Submit A, B and C with one doorbell
      a = refit(a.copy());
      b = waiting_job(8'h01);
      c = waiting_job(8'h01);
      env.host.write_ok(REG_WDOG_LIMIT, limit);
      start = env.shr.cycle;
      env.submit(a);
      slots[0] = env.expected[$].slot;
      env.submit(b);
      slots[1] = env.expected[$].slot;
      env.submit(c);
      slots[2] = env.expected[$].slot;
      env.doorbell();
      wait_records_or_fatal(label, 8 * f.record_cycles + 20_000, source, fatal_at);
      c_read = descriptor_read(slots[2], start);
      if (source != 0) begin
        report_fatal(label, source, fatal_at, "C's descriptor read", c_read, "A", a);
        return;
      end
      env.wait_and_check(1);
      explain_watchdog(label, "B", b, "A", a, start, limit);
      explain_watchdog(label, "C", c, "B", b, start, limit);

      // Show that both waits passed the stage limit
      exit_a = env.shr.last_write_response(a.bp_base, a.bp_size) + 3;
      b_data = descriptor_last_beat(slots[1], start);
      c_data = descriptor_last_beat(slots[2], start);
      $display("[%s] %s: B waited about %0d cycles and C about %0d cycles for A, whose render ended %0d cycles after C's descriptor read; stage limit %0d",
               env.test_name, label, exit_a - b_data, exit_a - c_data, exit_a - c_read, 16 * limit);
      if (exit_a - c_data <= 16 * limit)
        env.fail(label, $sformatf("C's wait of %0d cycles does not pass the stage limit %0d",
                                  exit_a - c_data, 16 * limit));
      env.host.read_ok(REG_FATAL, value);
      if (value != 0) env.fail(label, $sformatf("FATAL expected 0, actual %0d", value));
    endtask

    // Job A renders for longer than 16 * WDOG_LIMIT while B waits for the render stage in
    // the load stage, with the check stage empty. B either uses set 1, which a bank holds,
    // or first loads a set of its own, and its load and wait together pass the stage limit.
    task load_stage_wait(mvr_ref_desc a, alone_figures_t f, int unsigned limit, bit loads);
      string label = loads ? "load stage wait after a load" : "load stage wait";
      mvr_ref_desc b;
      int unsigned slot_b;
      longint unsigned start, fatal_at, exit_a, b_data, lut_first, lut_last;
      bit [3:0] source;
      bit [31:0] value;

      // Submit A and B
      a = refit(a.copy());
      b = waiting_job(loads ? 8'h42 : 8'h01);
      env.host.write_ok(REG_WDOG_LIMIT, limit);
      start = env.shr.cycle;
      env.submit(a);
      env.submit(b);
      slot_b = env.expected[$].slot;
      if (env.expected[$].lut_loaded != loads)
        env.fail(label, $sformatf("model gives B flag bit 0 %0d", env.expected[$].lut_loaded));
      env.doorbell();
      wait_records_or_fatal(label, 8 * f.record_cycles + 20_000, source, fatal_at);
      if (source != 0) begin
        report_fatal(label, source, fatal_at, "B's descriptor read", descriptor_read(slot_b, start),
                     "A", a);
        return;
      end
      env.wait_and_check(1);
      explain_watchdog(label, "B", b, "A", a, start, limit);

      // Show that B's stay in the load stage passed the stage limit, and its load did not
      exit_a = env.shr.last_write_response(a.bp_base, a.bp_size) + 3;
      b_data = descriptor_last_beat(slot_b, start);
      lut_span(b, start, lut_first, lut_last);
      if (loads)
        $display("[%s] %s: B loaded its set in %0d cycles, then waited about %0d cycles for A; stage limit %0d",
                 env.test_name, label, lut_last - lut_first, exit_a - lut_last, 16 * limit);
      else
        $display("[%s] %s: B waited about %0d cycles for A; stage limit %0d", env.test_name,
                 label, exit_a - b_data, 16 * limit);
      if (loads && (lut_first == 0 || lut_last == 0)) env.fail(label, "B read no LUT beat");
      else if (loads && 2 * (lut_last - lut_first) > 16 * limit)
        env.fail(label, $sformatf("B's load of %0d cycles leaves no margin under the stage limit %0d",
                                  lut_last - lut_first, 16 * limit));
      if (exit_a - b_data <= 16 * limit)
        env.fail(label, $sformatf("B's %0d cycles in the load stage do not pass the stage limit %0d",
                                  exit_a - b_data, 16 * limit));
      env.host.read_ok(REG_FATAL, value);
      if (value != 0) env.fail(label, $sformatf("FATAL expected 0, actual %0d", value));
    endtask

    // Job Q's render ends while job P's long warp still runs, so Q waits in the render stage
    // after its drain. That wait is at most P's warp, which the warp watchdog counts as work,
    // so no limit lets the wait pass 16 * WDOG_LIMIT while P's warp stays inside it. The
    // limit is set just above P's warp, and no watchdog may expire.
    task drain_wait();
      string label = "render drain wait";
      int signed m[3][4];
      mvr_ref_desc p, q;
      int unsigned slots[2];
      longint unsigned start, fatal_at, p_first, p_bp, p_warp, q_first, q_last, q_bp, q_wait;
      longint unsigned render_most, limit;
      bit [3:0] source;
      bit [31:0] value;

      // Run P and Q with the watchdogs off
      env.host.write_ok(REG_WDOG_LIMIT, 0);
      mvr_tb_views::oblique(40.0, 20.0, m);
      p = warp_heavy_job(m);
      q = waiting_job(8'h01);
      start = env.shr.cycle;
      env.submit(p);
      env.submit(q);
      run_jobs();
      p_first = first_voxel_read(p, start);
      p_bp = env.shr.last_write_response(p.bp_base, p.bp_size);
      p_warp = warp_end(p);
      q_first = first_voxel_read(q, start);
      q_last = last_voxel_beat(q);
      q_bp = env.shr.last_write_response(q.bp_base, q.bp_size);
      q_wait = (p_warp > q_bp + 3) ? p_warp - q_bp - 3 : 0;
      $display("[%s] %s, watchdogs off: P renders %0d cycles and warps %0d, Q renders %0d cycles with a drain of %0d after its last voxel beat, then waits %0d cycles for P's warp",
               env.test_name, label, p_bp - p_first, p_warp - p_bp - 3, q_bp - q_first,
               q_bp - q_last, q_wait);
      if (q_wait == 0) begin
        env.fail(label, "Q never waited for P's warp");
        return;
      end

      // Put the stage limit an eighth above P's warp, and the strip limit above both renders
      render_most = (p_bp - p_first > q_bp - q_first) ? p_bp - p_first : q_bp - q_first;
      limit = ((p_warp - p_bp) * 9 / 8 + 15) / 16;
      if (limit < 2 * render_most) limit = 2 * render_most;
      $display("[%s] %s: WDOG_LIMIT %0d, stage limit %0d, Q's wait %0d%% of it",
               env.test_name, label, limit, 16 * limit, 100 * q_wait / (16 * limit));

      // Run them again under the limit
      p = warp_heavy_job(m);
      q = waiting_job(8'h01);
      env.host.write_ok(REG_WDOG_LIMIT, 32'(limit));
      start = env.shr.cycle;
      env.submit(p);
      slots[0] = env.expected[$].slot;
      env.submit(q);
      slots[1] = env.expected[$].slot;
      env.doorbell();
      wait_records_or_fatal(label, 8 * (p_warp - p_first) + 20_000, source, fatal_at);
      if (source != 0) begin
        report_fatal(label, source, fatal_at, "P's descriptor read", descriptor_read(slots[0], start),
                     "P", p);
        return;
      end
      env.wait_and_check(1);
      explain_watchdog(label, "Q", q, "P", p, start, limit);
      q_bp = env.shr.last_write_response(q.bp_base, q.bp_size);
      p_warp = warp_end(p);
      $display("[%s] %s: Q waited %0d cycles after its render under a stage limit of %0d",
               env.test_name, label, (p_warp > q_bp + 3) ? p_warp - q_bp - 3 : 0, 16 * limit);
      env.host.read_ok(REG_FATAL, value);
      if (value != 0) env.fail(label, $sformatf("FATAL expected 0, actual %0d", value));
    endtask

    // Set the ring size, which needs the engine disabled and idle
    task use_ring_size(int unsigned size);
      bit [31:0] status;
      env.host.write_ok(REG_CTRL, 32'h0);
      status = 0;
      for (int poll = 0; poll < 10_000 && !status[0]; poll++) begin
        env.host.read_ok(REG_STATUS, status);
        if (!status[0]) wait_cycles(50);
      end
      if (!status[0]) env.fail("ring size", $sformatf("STATUS %08h, never idle", status));
      env.host.write_ok(REG_RING_SIZE, size);
      env.ring_size = size;
      env.model.ring_size = size;
      env.head = 0;
      env.host.write_ok(REG_CTRL, 32'h1);
      $display("[%s] RING_SIZE %0d", env.test_name, size);
    endtask

    // Submit jobs with one doorbell, poll STATUS until their records are written, abort the
    // job `victim` (when not negative) in its render, and check every descriptor read
    // against the fetch rule. The jobs must start from an idle engine.
    task fetch_round(string label, mvr_ref_desc jobs[$], string names[$], int victim,
                     output mvr_ref_fetch_order order);
      bit [31:0] values[$];
      longint unsigned cycles[$];
      int unsigned slots[$];
      longint unsigned start, doorbell_at, first = 0, abort_at = 0;
      bit done = 0;
      order = new(env.cfg.rec_depth);

      foreach (jobs[i]) begin
        env.submit(jobs[i]);
        slots.push_back(env.expected[$].slot);
        if (i == victim) expect_status(ST_ABORTED, 0, 0);
      end
      start = env.shr.cycle;
      env.doorbell();
      doorbell_at = env.shr.cycle;

      // Poll STATUS, and abort the victim once it has rendered a while
      for (int poll = 0; !done; poll++) begin
        bit [31:0] value;
        env.host.read_ok(REG_STATUS, value);
        @(negedge env.host.vif.clk_i);
        values.push_back(value);
        cycles.push_back(env.shr.cycle);
        if (value[5]) begin
          env.host.read_ok(REG_FATAL, value);
          env.fail(label, $sformatf("FATAL %0d in cycle %0d", value[3:0], env.shr.cycle));
          env.reset_dut();
          order = null;
          return;
        end
        if (victim >= 0 && abort_at == 0 && poll % 8 == 0) begin
          if (first == 0) first = first_voxel_read(jobs[victim], start);
          if (first != 0 && env.shr.cycle >= first + ABORT_DELAY) begin
            env.host.write_ok(REG_CTRL, 32'h3);
            abort_at = env.shr.cycle;
            $display("[%s] %s: CTRL.abort written in cycle %0d, %0d cycles after %s's first voxel read",
                     env.test_name, label, abort_at, abort_at - first, names[victim]);
          end
        end
        if (poll % 32 == 31) begin
          env.host.read_ok(REG_RING_TAIL, value);
          done = (value == env.head);
        end
        if (poll == 200_000) begin
          env.fail(label, "records never completed");
          env.report_progress();
          $fatal(1, "%s: %s, records stopped", env.test_name, label);
        end
      end
      env.wait_and_check(1);

      // Gather the port events of each job
      foreach (jobs[i]) begin
        mvr_ref_ring_job job = new();
        record_t rec = record_of(jobs[i].job_id);
        longint unsigned bytes;
        int reads = descriptor_reads(slots[i], start, bytes);
        job.label = names[i];
        job.slot = slots[i];
        job.rejected = mvr_tb_env::is_rejection(rec.status);
        job.aborted = rec.status == ST_ABORTED;
        job.desc_read = descriptor_read(slots[i], start);
        job.desc_last = descriptor_last_beat(slots[i], start);
        job.last_voxel = last_voxel_beat(jobs[i]);
        job.last_bp_response = env.shr.last_write_response(jobs[i].bp_base, jobs[i].bp_size);
        job.last_warp_request = last_warp_request(jobs[i]);
        job.record_response = record_response(slots[i], start);
        order.jobs.push_back(job);
        if (job.desc_read == 0)
          env.fail(label, $sformatf("%s: no descriptor read of slot %0d with ID 0", names[i],
                                    slots[i]));
        if (reads != 1 || bytes != DESC_BYTES)
          env.fail(label, $sformatf("%s: %0d reads of slot %0d, the first of %0d bytes; expected one of %0d",
                                    names[i], reads, slots[i], bytes, DESC_BYTES));
        $display("[%s] %s: %s in slot %0d, descriptor read in cycle %0d (%0d after the doorbell), data to %0d, last voxel beat %0d, last base-plane response %0d, record response %0d, %s",
                 env.test_name, label, names[i], slots[i], job.desc_read,
                 job.desc_read - doorbell_at, job.desc_last, job.last_voxel,
                 job.last_bp_response, job.record_response, rec.status.name());
      end

      // Check each read against ring order and the earliest cycle the rule allows
      foreach (order.jobs[i]) begin
        string reason;
        longint unsigned earliest = order.earliest(i, reason);
        if (order.jobs[i].desc_read == 0) continue;
        if (i > 0 && order.jobs[i].desc_read <= order.jobs[i-1].desc_read)
          env.fail(label, $sformatf("%s's descriptor read in cycle %0d, not after %s's in cycle %0d",
                                    names[i], order.jobs[i].desc_read, names[i-1],
                                    order.jobs[i-1].desc_read));
        if (order.jobs[i].desc_read < earliest)
          env.fail(label, $sformatf(
                   "%s's descriptor read in cycle %0d, expected not before cycle %0d (%0d cycles later): %s",
                   names[i], order.jobs[i].desc_read, earliest, earliest - order.jobs[i].desc_read,
                   reason));
      end
      check_fetch_status(label, order, values, cycles);
    endtask

    // Every job fetched and not yet recorded is in a stage or has left them all, and each
    // stage holds one job. A descriptor read that starts while the check stage holds another
    // job therefore shows in STATUS as recq_count above the busy stage bits and the jobs that
    // may wait only for their records. A run of such reads longer than EXCESS_CYCLES fails,
    // which keeps clear of the cycles in which the count and the bits change over.
    function void check_fetch_status(string label, mvr_ref_fetch_order order, bit [31:0] values[$],
                                     longint unsigned cycles[$]);
      int first = -1;
      int runs = 0;
      for (int i = 0; i <= values.size(); i++) begin
        bit excess = 0;
        if (i < values.size()) begin
          int busy = values[i][1] + values[i][2] + values[i][3] + values[i][4];
          excess = values[i][11:8] > busy + order.waiting_for_record(cycles[i], STATUS_SLACK);
        end
        if (excess && first < 0) first = i;
        if (!excess && first >= 0) begin
          if (cycles[i-1] - cycles[first] >= EXCESS_CYCLES) begin
            runs++;
            if (runs == 1)
              env.fail(label, $sformatf(
                       "STATUS %08h from cycle %0d to %0d: recq_count %0d with stage bits %04b and at most %0d jobs waiting only for their records",
                       values[first], cycles[first], cycles[i-1], values[first][11:8],
                       values[first][4:1], order.waiting_for_record(cycles[first], STATUS_SLACK)));
          end
          first = -1;
        end
      end
      $display("[%s] %s: %0d STATUS reads, %0d runs with a fetched job outside the stages",
               env.test_name, label, values.size(), runs);
    endfunction

    // Seed 1 runs the directed case, other seeds a random mix
    task desc_order();
      if (env.loopback) return;
      env.set_throughput();
      if (env.seed == 1) desc_order_directed();
      else desc_order_random();
    endtask

    // A renders an oblique view while B, C and D, small jobs of the loaded set, follow it
    // in one doorbell. D's descriptor may be read only once C has left the check stage,
    // which needs B to leave the load stage, so A's render must have ended.
    task desc_order_directed();
      string label = "A to D";
      int signed m[3][4];
      mvr_ref_desc jobs[$];
      mvr_ref_fetch_order order;
      use_ring_size(8);
      env.submit(waiting_job(8'h01));
      run_jobs();
      rotated(0.3, 0.4, 0.2, m);
      jobs.push_back(fitted_job("sphere", 30, 28, 24, FMT_U12, 0, m, 8'h01));
      repeat (3) jobs.push_back(fitted_job("sphere", 5, 4, 3, FMT_U12, 0, m, 8'h01));
      fetch_round(label, jobs, '{"A", "B", "C", "D"}, -1, order);
      if (order == null) return;
      $display("[%s] %s: D's descriptor read %0d cycles after A's last voxel beat and %0d after A's last base-plane response",
               env.test_name, label,
               longint'(order.jobs[3].desc_read) - longint'(order.jobs[0].last_voxel),
               longint'(order.jobs[3].desc_read) - longint'(order.jobs[0].last_bp_response));
    endtask

    // Rounds of random ring sizes and jobs: small and large renders, rejected descriptors,
    // sets to load and a host abort in every other round
    task desc_order_random();
      mvr_tb_rng rng = new(env.seed * 7919 + 3);
      int unsigned sizes[6] = '{3, 4, 5, 6, 8, 11};
      int unsigned next_set = 8'h50;
      for (int round = 0; round < 6; round++) begin
        int unsigned size = sizes[rng.below(6)];
        int unsigned most = (size - 1 < 6) ? size - 1 : 6;
        int unsigned count = 2 + rng.below(most - 1);
        mvr_ref_desc jobs[$];
        string names[$];
        int victim = -1;
        mvr_ref_fetch_order order;
        string label = $sformatf("round %0d", round);
        use_ring_size(size);
        for (int i = 0; i < count; i++) begin
          int signed m[3][4];
          int kind = rng.below(10);
          bit [7:0] lut_set = 8'h01;
          mvr_ref_desc d;
          string name;
          mvr_tb_views::oblique(real'(rng.below(360)) - 180.0, real'(rng.below(120)) - 60.0, m);
          if (rng.below(5) == 0) begin
            lut_set = 8'(next_set);
            next_set++;
          end
          if (kind < 2) begin
            lut_set = 8'(next_set);
            next_set++;
            d = fitted_job("noise", 3 + rng.below(10), 3 + rng.below(10), 3 + rng.below(10),
                           FMT_U12, 0, m, lut_set);
            case (rng.below(3))
              0: d.ss_log2 = 2'd3;
              1: d.format = 2'd3;
              default: d.img_width = 0;
            endcase
            name = "rejected";
          end else if (kind < 5) begin
            d = fitted_job("sphere", 20 + rng.below(11), 20 + rng.below(11), 18 + rng.below(9),
                           FMT_U12, 0, m, lut_set);
            name = "large";
            if (round % 2 == 1 && victim < 0) victim = i;
          end else begin
            d = fitted_job(rng.below(2) ? "noise" : "ramp", 3 + rng.below(10), 3 + rng.below(10),
                           3 + rng.below(10), rng.below(2) ? FMT_U8 : FMT_U16, rng.below(2), m,
                           lut_set);
            name = "small";
          end
          jobs.push_back(d);
          names.push_back($sformatf("job %0d (%s, %0dx%0dx%0d, set %02h%s)", i, name, d.n[0], d.n[1],
                                    d.n[2], lut_set, (i == victim) ? ", aborted" : ""));
        end
        $display("[%s] %s: %0d jobs in a ring of %0d", env.test_name, label, count, size);
        fetch_round(label, jobs, names, victim, order);
        if (order == null) return;
      end
    endtask
