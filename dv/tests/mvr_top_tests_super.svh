// Supervolume tests

    // Jobs whose partial-result traffic is checked after they complete
    mvr_ref_desc super_checked[$];

    task super_tests(string name);
      if (env.loopback) begin
        env.fail(name, "supervolume tests need the design, not the loopback");
        return;
      end

      // Hold every partial-result read until the base-plane writes before it are answered
      env.shr.order_read_id = 3;
      env.shr.order_write_id = 2;
      smooth_lut(8'h31, 320);
      case (name)
        "super_axes": super_axes(1);
        "super_axes_back": super_axes(-1);
        "super_diagonal": super_diagonal();
        "super_oblique": super_oblique();
        "super_modes": super_modes(0);
        "super_ss4": super_modes(1);
        "super_crop_cut": super_crop_cut();
        "super_bdelay": super_bdelay();
        "super_empty": super_empty();
        "super_empty_strict": super_empty_strict();
        "super_rand": super_rand();
        "super_short_strict": super_short_strict();
        "super_integrity": super_integrity();
        "super_abort": super_abort(0);
        "super_errors": super_abort(4);
        "super_long": super_long();
        "super_cycles": super_cycles(1);
        "super_cycles_plain": super_cycles(0);
        "super_wide": super_wide();
        "super_stop": super_stop();
        default: env.fail("setup", $sformatf("unknown test %s", name));
      endcase
      if (env.shr.order_violations != 0)
        env.fail(name, $sformatf("%0d partial-result reads overtook a base-plane write response",
                                 env.shr.order_violations));
    endtask

    // Supervolume descriptor around a phantom, base plane and image trimmed to size
    function mvr_ref_desc super_job(string phantom, int unsigned nx, int unsigned ny,
                                    int unsigned nz, bit [1:0] format, bit [1:0] mode,
                                    int ss_log2, int signed m[3][4], bit [7:0] lut_set = 8'h31);
      mvr_ref_desc d = tight(env.make_job(phantom, nx, ny, nz, format, mode, ss_log2, m, lut_set));
      d.supervolume = 1;
      return d;
    endfunction

    function void super_submit(mvr_ref_desc d);
      int tiles[3];
      env.submit(d);
      foreach (tiles[k]) tiles[k] = (d.n[k] + env.cfg.max_dim - 1) / env.cfg.max_dim;
      $display("[%s] job %04h: %0dx%0dx%0d voxels, %0dx%0dx%0d tiles of MAX_DIM %0d",
               env.test_name, d.job_id, d.n[0], d.n[1], d.n[2], tiles[0], tiles[1], tiles[2],
               env.cfg.max_dim);
      if (d.supervolume && env.expected[$].status == ST_OK) super_checked.push_back(d);
    endfunction

    // True once the record of the job in a ring slot is in memory
    function bit recorded(int unsigned slot, bit [15:0] job_id);
      record_t rec = record_t'(env.read_record(slot));
      return rec.job_id == job_id;
    endfunction

    // Run the submitted jobs, then check the base-plane traffic of those that completed
    task super_run();
      run_jobs();
      foreach (super_checked[i]) super_traffic(super_checked[i]);
      super_checked.delete();
    endtask

    // Every beat of the base plane is written once by the clear and once more after each of
    // its partial-result reads, the clear comes before the first read, and nothing outside
    // the base plane is touched
    function void super_traffic(mvr_ref_desc d);
      string job = $sformatf("job %04h", d.job_id);
      mvr_ref_view view = new();
      int unsigned beats, rows;
      int writes[], reads[];
      longint unsigned first_write[], first_read = 0;
      int outside = 0;
      int bad = 0;
      record_t rec;

      // Skip jobs that did not complete
      foreach (env.records[i]) if (env.records[i].job_id == d.job_id) rec = env.records[i];
      if (rec.job_id != d.job_id || rec.status != ST_OK) return;
      view.compute(d);
      beats = (view.bw + 1) / 2;
      rows = view.bh;
      writes = new[beats * rows];
      reads = new[beats * rows];
      first_write = new[beats * rows];

      // Count base-plane writes per beat
      foreach (env.shr.aw_log_addr[i]) begin
        longint unsigned addr = env.shr.aw_log_addr[i];
        if (env.shr.aw_log_id[i] != 2 || addr < d.bp_base || addr >= d.bp_base + d.bp_size)
          continue;
        for (longint unsigned a = addr; a < addr + env.shr.aw_log_bytes[i]; a += 16) begin
          longint unsigned row = (a - d.bp_base) / d.bp_pitch;
          longint unsigned beat = ((a - d.bp_base) % d.bp_pitch) / 16;
          if (row >= rows || beat >= beats) outside++;
          else begin
            if (writes[row*beats+beat] == 0) first_write[row*beats+beat] = env.shr.aw_log_cycle[i];
            writes[row*beats+beat]++;
          end
        end
      end

      // Count partial-result reads per beat
      foreach (env.shr.ar_log_addr[i]) begin
        longint unsigned addr = env.shr.ar_log_addr[i];
        if (env.shr.ar_log_id[i] != 3) continue;
        if (addr + env.shr.ar_log_bytes[i] <= d.bp_base || addr >= d.bp_base + d.bp_size) continue;
        if (first_read == 0) first_read = env.shr.ar_log_cycle[i];
        for (longint unsigned a = addr; a < addr + env.shr.ar_log_bytes[i]; a += 16) begin
          longint unsigned row = (a - d.bp_base) / d.bp_pitch;
          longint unsigned beat = ((a - d.bp_base) % d.bp_pitch) / 16;
          if (a < d.bp_base || row >= rows || beat >= beats) outside++;
          else reads[row*beats+beat]++;
        end
      end

      // Compare beat by beat
      if (outside != 0)
        env.fail(job, $sformatf("%0d base-plane beats outside BW %0d x BH %0d were read or written",
                                outside, view.bw, view.bh));
      if (first_read == 0) env.fail(job, "no partial-result read was issued");
      foreach (writes[b]) begin
        if (writes[b] != reads[b] + 1 || (first_read != 0 && first_write[b] >= first_read)) begin
          if (bad == 0)
            env.fail(job, $sformatf(
                     "beat %0d of row %0d: %0d writes and %0d partial-result reads, first write at cycle %0d, first read at %0d",
                     b % beats, b / beats, writes[b], reads[b], first_write[b], first_read));
          bad++;
        end
      end
      $display("[%s] job %04h base-plane traffic: %0d beats, %0d partial-result beats read, %0d beats in error",
               env.test_name, d.job_id, writes.size(), reads.sum(), bad);
    endfunction

    // Views along every axis from one side, three tiles along one axis and two along the
    // others, with sizes off the brick, strip and tile grid and thin last tiles. The long
    // axis runs along the rows from the front and across the strips from the back.
    task super_axes(int sign);
      int signed m[3][4];
      int unsigned sizes[3][3] = '{'{66, 35, 34}, '{35, 66, 34}, '{34, 35, 66}};
      for (int view_axis = 0; view_axis < 3; view_axis++) begin
        int pick = (view_axis + ((sign < 0) ? 1 : 2)) % 3;
        mvr_tb_views::axis(view_axis, sign, m);
        super_submit(super_job((sign > 0) ? "sphere" : "noise", sizes[pick][0], sizes[pick][1],
                               sizes[pick][2], FMT_U12, MODE_COMPOSITE, 0, m,
                               (view_axis == 1) ? 8'h01 : 8'h31));
      end
      super_run();
    endtask

    // Exactly 45 degrees on every axis
    task super_diagonal();
      int signed m[3][4];
      for (int view_axis = 0; view_axis < 3; view_axis++) begin
        mvr_tb_views::diagonal(view_axis, (view_axis == 1) ? -1 : 1, m);
        super_submit(super_job("sphere", 40, 35, 37, FMT_U16, MODE_COMPOSITE, 0, m));
      end
      super_run();
    endtask

    // Oblique views with both shear signs
    task super_oblique();
      int signed m[3][4];
      real angles[3][2] = '{'{25.0, -30.0}, '{-35.0, 20.0}, '{-150.0, -25.0}};
      foreach (angles[i]) begin
        mvr_tb_views::oblique(angles[i][0], angles[i][1], m);
        super_submit(super_job((i % 2) ? "ramp" : "sphere", 35, 66, 34, (i % 2) ? FMT_U8 : FMT_U12,
                               MODE_COMPOSITE, 0, m));
      end
      super_run();
    endtask

    // Early strip stops in tiled dense jobs at two oblique views, each after the same job
    // without term_skip: one CRC, and STOP_COUNT counts at least one stopped strip in each
    // view. A small job loads the LUT set first, so no measured job pays for the load.
    task super_stop();
      int signed m[3][4];
      real angles[2][2] = '{'{25.0, -30.0}, '{-35.0, 20.0}};
      mvr_ref_desc on, off;
      bit [31:0] count_before, count_after;
      record_t rec_on, rec_off;
      smooth_lut(8'h71, 4095);
      mvr_tb_views::oblique(angles[0][0], angles[0][1], m);
      super_submit(super_job("noise", 8, 8, 8, FMT_U12, MODE_COMPOSITE, 0, m, 8'h71));
      super_run();
      foreach (angles[i]) begin
        mvr_tb_views::oblique(angles[i][0], angles[i][1], m);
        off = super_job("noise", 40, 38, 36, FMT_U12, MODE_COMPOSITE, 0, m, 8'h71);
        off.threshold = 12'd1500;
        off.term_skip = 0;
        on = with_term_skip(off, 1);
        super_submit(off);
        super_run();
        env.host.read_ok(REG_STOP_COUNT, count_before);
        super_submit(on);
        super_run();
        env.host.read_ok(REG_STOP_COUNT, count_after);
        rec_on = record_of(on.job_id);
        rec_off = record_of(off.job_id);
        $display("[%s] view %0d: %0d strips stopped early, %0d cycles with term_skip, %0d without",
                 env.test_name, i, count_after - count_before, rec_on.cycles, rec_off.cycles);
        if (rec_on.crc != rec_off.crc)
          env.fail("super_stop", $sformatf("crc with term_skip %08h, without %08h", rec_on.crc,
                                           rec_off.crc));
        if (count_after == count_before)
          env.fail("super_stop", $sformatf("view %0d: no strip stopped early", i));
      end
    endtask

    // Composite, MIP and MinIP at SS 1 and 2, or at SS 4
    task super_modes(bit ss4);
      int signed m[3][4];
      bit [1:0] modes[4] = '{MODE_COMPOSITE, MODE_COMPOSITE, MODE_MIP, MODE_MINIP};
      int ss[4] = '{0, 1, 1, 0};
      for (int i = 0; i < (ss4 ? 2 : 4); i++) begin
        mvr_tb_views::oblique(30.0 + 50.0 * i, (i % 2) ? 22.0 : -28.0, m);
        if (ss4)
          super_submit(super_job(i ? "noise" : "sphere", 33, 34, 33, FMT_U12,
                                 i ? MODE_MINIP : MODE_COMPOSITE, 2, m, i ? 8'h01 : 8'h31));
        else
          super_submit(super_job((i == 2) ? "noise" : "sphere", 38, 35, 33, FMT_U12, modes[i],
                                 ss[i], m, (i % 2) ? 8'h01 : 8'h31));
      end
      if (ss4) begin
        super_run();
        return;
      end

      // At 45 degrees in y a strip of full tiles needs 65 ring rows at SS 4, one too many,
      // and exactly 64 at SS 2. The SS 4 job is cut into short tiles and the SS 2 job is not.
      // The first job has a LUT set of its own.
      mvr_tb_views::diagonal(1, 1, m);
      super_submit(super_job("sphere", 34, 40, 34, FMT_U12, MODE_COMPOSITE, 2, m, 8'h3F));
      if (env.expected[$].status != ST_OK)
        env.fail("short tiles", $sformatf("model predicts %s for a job in short tiles",
                                          env.expected[$].allowed_text()));
      super_submit(super_job("sphere", 34, 40, 34, FMT_U12, MODE_COMPOSITE, 1, m));
      super_run();
    endtask

    // A crop slab and a cut plane whose faces cross the tile seams at 32
    task super_crop_cut();
      int signed m[3][4];
      mvr_ref_desc d;
      mvr_tb_views::oblique(35.0, -20.0, m);

      // Crop slab inside, then outside
      d = super_job("sphere", 40, 38, 36, FMT_U12, MODE_COMPOSITE, 0, m);
      d.crop = CROP_INSIDE;
      d.crop_lo = '{16'sh0180, 16'sh0080, -16'sh0010};
      d.crop_hi = '{16'sh0250, 16'sh0230, 16'sh0220};
      super_submit(d);
      mvr_tb_views::axis(2, -1, m);
      d = super_job("noise", 40, 38, 36, FMT_U12, MODE_MIP, 1, m);
      d.crop = CROP_OUTSIDE;
      d.crop_lo = '{16'sh0100, 16'sh01A0, 16'sh0120};
      d.crop_hi = '{16'sh0240, 16'sh0230, 16'sh0220};
      super_submit(d);

      // Cut plane X + Y/2 between 25 and 45 voxels, then a plane across the y-z diagonal
      mvr_tb_views::oblique(-40.0, 25.0, m);
      d = super_job("sphere", 40, 38, 36, FMT_U12, MODE_COMPOSITE, 0, m);
      d.cut = CUT_BETWEEN;
      d.cut_a = 16'sh4000;
      d.cut_b = 16'sh2000;
      d.cut_c = 16'sh0000;
      d.cut_near = 25 <<< 18;
      d.cut_far = 45 <<< 18;
      super_submit(d);
      mvr_tb_views::diagonal(0, 1, m);
      d = super_job("sphere", 40, 38, 36, FMT_U12, MODE_COMPOSITE, 0, m);
      d.cut = CUT_OUTSIDE;
      d.cut_a = 16'sh0000;
      d.cut_b = -16'sh2D41;
      d.cut_c = 16'sh2D41;
      d.cut_near = -(4 <<< 18);
      d.cut_far = 6 <<< 18;
      super_submit(d);
      super_run();
    endtask

    // Base-plane write responses held back at random, set by +bresp_delay
    task super_bdelay();
      int signed m[3][4];
      if (env.shr.b_delay_max == 0) env.fail("bdelay", "+bresp_delay is not set");
      $display("[%s] write responses on the shared port wait up to %0d extra cycles",
               env.test_name, env.shr.b_delay_max);
      mvr_tb_views::oblique(15.0, 30.0, m);
      super_submit(super_job("sphere", 40, 36, 66, FMT_U12, MODE_COMPOSITE, 0, m));
      mvr_tb_views::axis(1, -1, m);
      super_submit(super_job("noise", 34, 66, 34, FMT_U8, MODE_MINIP, 0, m, 8'h01));
      mvr_tb_views::oblique(-100.0, -10.0, m);
      super_submit(super_job("sphere", 34, 33, 36, FMT_U16, MODE_COMPOSITE, 1, m));
      super_run();
      $display("[%s] %0d reads checked against the open base-plane writes", env.test_name,
               env.shr.ar_log_addr.size());
    endtask

    // Volume with the tile x 32..63, y 0..31 empty through every z, together with its apron
    // bricks (x 28..31, y 32..35), and those bricks cleared in the bitmap. The bitmap is not
    // dilated into them, so that the tile's strips have no block left to render.
    function mvr_ref_desc empty_tile_job(int signed m[3][4], string phantom);
      mvr_ref_desc  d = super_job(phantom, 64, 40, 34, FMT_U12, MODE_COMPOSITE, 0, m);
      mvr_tb_volume vol = new(64, 40, 34, FMT_U12);
      if (phantom == "sphere") vol.sphere(0.0);
      else vol.noise(env.seed * 31 + 7);
      for (int z = 0; z < 34; z++)
        for (int y = 0; y < 36; y++)
          for (int x = 28; x < 64; x++) vol.value[vol.index(x, y, z)] = 0;
      vol.write(env.mem, d.vol_base, env.seed + 64);
      vol.write_bitmap(env.mem, d.map_base, 16'h0100);
      for (int bz = 0; bz < vol.bricks(2); bz++)
        for (int by = 0; by < 9; by++)
          for (int bx = 7; bx < 16; bx++) begin
            int b = bx + vol.bricks(0) * (by + vol.bricks(1) * bz);
            env.mem.wr8(d.map_base + b / 8, env.mem.rd8(d.map_base + b / 8) & ~(8'h1 << (b % 8)));
          end
      d.skip_en = 1;
      return d;
    endfunction

    // An empty subvolume at a seam with skip_en, bit-exact. In the view along z, strip 1
    // rows 0 to 32 are carried by the subvolumes of x tile 0 and of the empty x tile 1, once
    // per z tile each. The empty subvolumes have only empty bricks, apron included, so they
    // must not load, and the rays they own are loaded at most twice.
    task super_empty();
      int signed m[3][4];
      mvr_ref_desc straight;
      int loads[int];
      int most = 0;
      mvr_tb_views::axis(2, 1, m);
      straight = empty_tile_job(m, "noise");
      super_submit(straight);
      mvr_tb_views::oblique(20.0, -15.0, m);
      super_submit(empty_tile_job(m, "sphere"));
      super_run();

      // Count loads per beat of rays u 40..61, v 2..24, inside the empty tile
      foreach (env.shr.ar_log_addr[i]) begin
        longint unsigned addr = env.shr.ar_log_addr[i];
        if (env.shr.ar_log_id[i] != 3 || addr < straight.bp_base ||
            addr >= straight.bp_base + straight.bp_size)
          continue;
        for (longint unsigned a = addr; a < addr + env.shr.ar_log_bytes[i]; a += 16) begin
          int row = int'((a - straight.bp_base) / straight.bp_pitch);
          int beat = int'(((a - straight.bp_base) % straight.bp_pitch) / 16);
          if (row >= 2 && row <= 24 && beat >= 20 && beat <= 30) begin
            if (!loads.exists(row * 64 + beat)) loads[row*64+beat] = 0;
            loads[row*64+beat]++;
          end
        end
      end
      foreach (loads[b]) if (loads[b] > most) most = loads[b];
      $display("[%s] job %04h: rays of the empty tile loaded at most %0d times, %0d beats loaded",
               env.test_name, straight.job_id, most, loads.num());
      if (most > 2)
        env.fail("empty tile", $sformatf(
                 "job %04h: a beat of rays u 40..61, v 2..24 was loaded %0d times, expected at most 2 with the empty subvolumes skipped",
                 straight.job_id, most));
    endtask

    // Flip one bit of a stored partial result after its write response and before it is
    // read again, which the write signature must catch
    task super_integrity();
      int signed m[3][4];
      mvr_ref_desc d;
      longint unsigned first_load = 0, flip_addr = 0;
      int seen_b = 0;
      int unsigned slot;
      mvr_tb_views::axis(2, 1, m);
      d = super_job("sphere", 36, 34, 66, FMT_U12, MODE_COMPOSITE, 0, m);
      slot = env.head;
      super_submit(d);
      expect_status(ST_INTEGRITY, 0, 0);
      mvr_tb_views::oblique(30.0, 20.0, m);
      super_submit(super_job("sphere", 34, 34, 40, FMT_U12, MODE_COMPOSITE, 0, m));
      env.doorbell();

      // Wait for the first load, then for the next store's response
      for (int poll = 0; poll < 2_000_000 && flip_addr == 0; poll++) begin
        @(posedge env.host.vif.clk_i);
        #2;
        if (poll % 1000 == 999 && recorded(slot, d.job_id)) break;
        if (first_load == 0)
          foreach (env.shr.ar_log_addr[i])
            if (env.shr.ar_log_id[i] == 3 && env.shr.ar_log_addr[i] >= d.bp_base &&
                env.shr.ar_log_addr[i] < d.bp_base + d.bp_size) begin
              first_load = env.shr.ar_log_cycle[i];
              break;
            end
        if (first_load == 0) continue;
        for (int i = seen_b; i < env.shr.b_log_addr.size(); i++)
          if (env.shr.b_log_id[i] == 2 && env.shr.b_log_cycle[i] > first_load &&
              env.shr.b_log_addr[i] >= d.bp_base && env.shr.b_log_addr[i] < d.bp_base + d.bp_size) begin
            flip_addr = env.shr.b_log_addr[i];
            break;
          end
        seen_b = env.shr.b_log_addr.size();
      end
      if (flip_addr == 0) env.fail("integrity", "no partial result was stored after a load");
      else begin
        env.mem.wr8(flip_addr, env.mem.rd8(flip_addr) ^ 8'h01);
        $display("[%s] job %04h: flipped bit 0 at row %0d, byte %0d of the base plane, cycle %0d",
                 env.test_name, d.job_id, (flip_addr - d.bp_base) / d.bp_pitch,
                 (flip_addr - d.bp_base) % d.bp_pitch, now());
      end
      env.wait_and_check();
      foreach (super_checked[i]) super_traffic(super_checked[i]);
      super_checked.delete();
    endtask

    // First address of the partial-result read that covered a beat, or 0
    function longint unsigned load_burst(longint unsigned addr);
      foreach (env.shr.ar_log_addr[i])
        if (env.shr.ar_log_id[i] == 3 && env.shr.ar_log_addr[i] <= addr &&
            addr < env.shr.ar_log_addr[i] + env.shr.ar_log_bytes[i])
          return env.shr.ar_log_addr[i];
      return 0;
    endfunction

    // Aborts and errors aimed at the clear and at a partial load, each followed by a clean job
    task super_abort(int first_kind);
      env.set_throughput();
      env.shr.b_delay_max = 0;
      for (int kind = first_kind; kind < first_kind + 4 && kind < 6; kind++) super_abort_case(kind);
    endtask

    // Cases: 0 policy abort on a clear write error, 1 policy abort on a partial-load read
    // error, 2 CTRL.abort in the clear, 3 CTRL.abort in a partial load, 4 a clear write
    // error and 5 a partial-load read error with the policy off
    task super_abort_case(int kind);
      string labels[6] = '{"clear write error, policy abort", "partial load error, policy abort",
                           "CTRL.abort in the clear", "CTRL.abort in a partial load",
                           "clear write error", "partial load error"};
      string label = labels[kind];
      int signed m[3][4];
      mvr_ref_desc d;
      longint unsigned target, start = 0, busy_clear = 0, first_load = 0;
      int writes_before, errors_before;
      int unsigned slot = env.head;
      bit [31:0] status;
      bit aborts = kind < 4;

      mvr_tb_views::oblique(25.0 + 20.0 * kind, -20.0, m);
      d = super_job("sphere", 40, 36, 34, FMT_U12, MODE_COMPOSITE, 0, m);
      target = d.bp_base + (d.bp_size / d.bp_pitch / 2) * d.bp_pitch + 16 * (d.bp_pitch / 32);
      env.host.write_ok(REG_ABORT_POLICY, (kind < 2) ? 32'h1 << POLICY_ABORT_AXI : 32'h0);
      if (kind == 0 || kind == 4) env.mem.add_error(target, 16, AXI_RESP_SLVERR);
      if (kind == 1 || kind == 5) env.mem.add_error(target, 16, AXI_RESP_SLVERR, 0, 1);
      writes_before = env.shr.aw_log_addr.size();
      errors_before = (kind == 0) ? env.shr.b_error_cycle.size() : env.shr.r_error_cycle.size();
      drain_elog();
      env.host.write_ok(REG_IRQ_STATUS, 32'h1FF);
      super_submit(d);
      expect_status(aborts ? ST_ABORTED : ST_ERROR, kind != 2 && kind != 3, 0);
      // The model does not follow poisoned partial results, so bit 1 is checked below
      if (kind == 4 || kind == 5) env.expected[$].loose_poison_flag = 1;
      super_checked.delete();
      env.doorbell();

      // Find the cycle the abort starts from: the erroring response or the CTRL.abort write
      for (int poll = 0; poll < 1_000_000 && start == 0; poll++) begin
        @(posedge env.host.vif.clk_i);
        #2;
        if (poll % 1000 == 999 && recorded(slot, d.job_id)) break;
        if (first_load == 0)
          foreach (env.shr.ar_log_addr[i])
            if (env.shr.ar_log_id[i] == 3 && env.shr.ar_log_addr[i] >= d.bp_base &&
                env.shr.ar_log_addr[i] < d.bp_base + d.bp_size) begin
              first_load = env.shr.ar_log_cycle[i];
              break;
            end
        case (kind)
          0: if (env.shr.b_error_cycle.size() > errors_before)
              start = env.shr.b_error_cycle[errors_before];
          1: if (env.shr.r_error_cycle.size() > errors_before)
              start = env.shr.r_error_cycle[errors_before];
          2:
          for (int i = writes_before; i < env.shr.aw_log_addr.size(); i++)
            if (env.shr.aw_log_id[i] == 2 && env.shr.aw_log_addr[i] >= d.bp_base &&
                env.shr.aw_log_addr[i] < d.bp_base + d.bp_size && start == 0) begin
              env.host.write_ok(REG_CTRL, 32'h3);
              start = now();
            end
          3:
          if (first_load != 0) begin
            env.host.write_ok(REG_CTRL, 32'h3);
            start = now();
          end
          default: if (first_load != 0) start = first_load;
        endcase
      end
      if (start == 0) begin
        env.fail(label, "the error or abort point was never reached");
        wait_bounded(label, 2_000_000);
        env.mem.clear_errors();
        return;
      end
      if (kind == 2 && first_load != 0 && first_load < start)
        env.fail(label, "the abort came after the first partial load, not in the clear");

      // Recovery to render_busy at 0, with no job waiting
      if (aborts) begin
        for (int poll = 0; poll < 200_000 && busy_clear == 0; poll++) begin
          env.host.read_ok(REG_STATUS, status);
          if (!status[3]) busy_clear = now();
        end
        if (busy_clear == 0) env.fail(label, "render_busy never returned to 0");
        else begin
          $display("[%s] %s: recovery %0d cycles", env.test_name, label, busy_clear - start);
          if (busy_clear - start > 1500)
            env.fail(label, $sformatf("recovery %0d cycles, limit 1500", busy_clear - start));
        end
      end
      wait_bounded(label, 2_000_000);
      env.mem.clear_errors();
      env.host.write_ok(REG_ABORT_POLICY, 0);
      if (kind == 5 && !env.last_record.flags[1])
        env.fail(label, $sformatf("record flags expected bit 1 for the poisoned rays, actual %02h",
                                  env.last_record.flags));

      // Check the interrupts, and that a partial-load error is logged at its burst
      check_irq(label, ((kind != 2 && kind != 3) ? 9'h1 << IRQ_AXI_ERROR : 9'h0) |
                (aborts ? 9'h1 << IRQ_JOB_ABORT : 9'h1 << IRQ_JOB_ERROR));
      if (kind == 1 || kind == 5) check_elog(label, d.job_id, '{ARR_AXI_SHARED}, load_burst(target));
      drain_elog();

      // The next job is exact
      mvr_tb_views::oblique(-30.0, 15.0, m);
      super_submit(super_job("sphere", 34, 34, 34, FMT_U12, MODE_COMPOSITE, 0, m));
      super_run();
    endtask

    // Default build: one axis longer than MAX_DIM, along the slices and across the strips
    task super_long();
      int signed m[3][4];
      mvr_tb_views::axis(0, 1, m);
      super_submit(super_job("sphere", 600, 14, 11, FMT_U8, MODE_COMPOSITE, 0, m));
      mvr_tb_views::axis(2, -1, m);
      super_submit(super_job("ramp", 560, 12, 9, FMT_U16, MODE_COMPOSITE, 0, m, 8'h01));
      mvr_tb_views::oblique(80.0, 12.0, m);
      super_submit(super_job("noise", 530, 10, 9, FMT_U12, MODE_MIP, 0, m, 8'h01));
      super_run();
    endtask

    // Cycle count of a 48-cubed job on the 40-cycle memory. A CFG_SMALL build renders it in
    // 2x2x2 tiles; a default build renders it plain and as a supervolume of one tile.
    task super_cycles(bit tiled);
      int signed m[3][4];
      mvr_ref_desc d;
      env.set_throughput();
      env.shr.b_delay_max = 0;
      mvr_tb_views::oblique(30.0, -20.0, m);
      d = tight(env.make_job("sphere", 48, 48, 48, FMT_U12, MODE_COMPOSITE, 0, m, 8'h31));
      if (!tiled) begin
        super_submit(d);
        super_run();
        d = super_job("sphere", 48, 48, 48, FMT_U12, MODE_COMPOSITE, 0, m);
      end
      d.supervolume = 1;
      super_submit(d);
      super_run();
      foreach (env.records[i])
        $display("[%s] job %04h, MAX_DIM %0d, %s: %0d cycles", env.test_name,
                 env.records[i].job_id, env.cfg.max_dim,
                 (tiled || i > 0) ? "supervolume" : "plain", env.records[i].cycles);
    endtask

    // Cycles per sample of a default-build job two x tiles wide, at an oblique view on the
    // 40-cycle memory
    task super_wide();
      int signed m[3][4];
      mvr_ref_desc d;
      longint unsigned samples;
      env.set_throughput();
      env.shr.b_delay_max = 0;
      mvr_tb_views::oblique(30.0, -20.0, m);
      d = super_job("sphere", 600, 24, 20, FMT_U12, MODE_COMPOSITE, 0, m);
      samples = longint'(1 << d.ss_log2) * d.n[0] * d.n[1] * d.n[2];
      super_submit(d);
      super_run();
      foreach (env.records[i])
        $display("[%s] job %04h, MAX_DIM %0d: %0d samples in %0d cycles, %0.3f cycles per sample (%0.2f%% of 8 samples per cycle)",
                 env.test_name, env.records[i].job_id, env.cfg.max_dim, samples,
                 env.records[i].cycles, real'(env.records[i].cycles) / real'(samples),
                 100.0 * real'(samples) / (8.0 * real'(env.records[i].cycles)));
    endtask

