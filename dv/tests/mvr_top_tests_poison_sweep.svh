// Random jobs with one poisoned brick each

    localparam bit [7:0] SWEEP_OPAQUE = 8'hE1;
    localparam bit [7:0] SWEEP_CLEAR = 8'hE2;

    // LUT sets as the model holds them, and the tallies by footprint class
    mvr_ref_lut_set sweep_lut[bit [7:0]];
    int sweep_passed[string];
    int sweep_failed[string];
    string sweep_cases[$];
    string sweep_reduced[$];
    string sweep_other[$];
    int sweep_mix[string];

    // Base plane and image that every job reuses, because jobs run one at a time. Each job
    // has a volume of its own, so that the fetch scoreboard can tell the jobs' reads apart.
    longint unsigned sweep_bp_base;
    longint unsigned sweep_img_base;

    // Bus timing of the random memory, restored after each job
    int sweep_latency[3];
    int sweep_ready[3];
    int sweep_valid[3];
    bit sweep_reorder[3];
    int sweep_banks[3];

    // Poison of one job: the brick, an error response on one beat or a burst of the wrong
    // length, and whether its data comes late
    typedef struct {
      int brick[3];
      bit broken;
      int shift;
      int beat;
      bit [1:0] resp;
      bit late;
      int delay;
      bit throughput;
    } sweep_poison_t;

    function mvr_tb_axi_sub sweep_port(int index);
      return (index < 2) ? env.vox[index] : env.shr;
    endfunction

    function void sweep_keep_timing();
      for (int p = 0; p < 3; p++) begin
        mvr_tb_axi_sub sub = sweep_port(p);
        sweep_latency[p] = sub.fixed_latency;
        sweep_ready[p] = sub.ready_pct;
        sweep_valid[p] = sub.valid_pct;
        sweep_reorder[p] = sub.reorder;
        sweep_banks[p] = sub.bank_busy;
      end
    endfunction

    function void sweep_restore_timing();
      for (int p = 0; p < 3; p++) begin
        mvr_tb_axi_sub sub = sweep_port(p);
        sub.fixed_latency = sweep_latency[p];
        sub.ready_pct = sweep_ready[p];
        sub.valid_pct = sweep_valid[p];
        sub.reorder = sweep_reorder[p];
        sub.bank_busy = sweep_banks[p];
      end
    endfunction

    // Axis-aligned view, or an oblique one whose shear in x and y has the signs drawn here
    function void sweep_view(mvr_tb_rng rng, output int signed m[3][4], output string kind);
      int plane_axes[3][2] = '{'{1, 2}, '{2, 0}, '{0, 1}};
      int major = rng.below(3);
      int sign = rng.below(2) ? 1 : -1;
      real d[3];
      if (rng.below(3) == 0) begin
        mvr_tb_views::axis(major, sign, m);
        kind = "axis";
        return;
      end
      d[major] = sign;
      for (int k = 0; k < 2; k++)
        d[plane_axes[major][k]] = (rng.below(6) == 0) ? 0.0 :
            (rng.below(2) ? 1.0 : -1.0) * (0.1 + 0.85 * unit(rng));
      view_along(d, 6.2831853 * unit(rng), m);
      kind = "oblique";
    endfunction

    // Size the base plane and image to the view, and fill both with junk
    function void sweep_fit(mvr_ref_desc d);
      mvr_ref_view view = new();
      view.compute(d);
      d.bp_base = sweep_bp_base;
      d.bp_pitch = 16 * ((view.bw + 1) / 2);
      d.bp_size = d.bp_pitch * view.bh;
      d.img_base = sweep_img_base;
      d.img_width = view.bw;
      d.img_height = view.bh;
      d.img_pitch = (4 * view.bw + 15) / 16 * 16;
      env.mem.fill_junk(d.bp_base, d.bp_size, env.seed + 5);
      env.mem.fill_junk(d.img_base, d.img_pitch * d.img_height, env.seed + 6);
    endfunction

    // Descriptor of a job with its own volume and a dilated bitmap
    function mvr_ref_desc sweep_desc(string phantom, int unsigned n[3], bit [1:0] format,
                                     bit [1:0] mode, int ss_log2, int signed m[3][4],
                                     bit [7:0] lut_set, bit skip);
      mvr_ref_desc d = new();
      mvr_tb_volume vol = new(n[0], n[1], n[2], format);
      case (phantom)
        "sphere": vol.sphere();
        "ramp": vol.ramp();
        "flat": vol.constant(16'h8000);
        default: vol.noise(env.seed ^ (n[0] * 131 + n[1] * 17 + n[2]));
      endcase
      d.format = format;
      d.mode = mode;
      d.ss_log2 = ss_log2;
      d.skip_en = skip;
      d.lut_set = lut_set;
      d.threshold = 12'hFFF;
      d.gm_shift = 4'd9;
      d.n = n;
      d.win_lo = 16'h0800;
      d.win_scale = 16'd17;
      d.win_shift = 5'd8;
      d.m = m;
      d.ke = 600;
      d.kd = 2800;
      d.ks = 1800;
      d.spec = '{250, 230, 210};
      d.vol_base = env.mem.alloc(vol.footprint_bytes(), 128);
      d.map_base = env.mem.alloc(16, 16);
      d.lut_base = env.lut_image(lut_set);
      vol.write(env.mem, d.vol_base, env.seed + n[0]);
      vol.write_bitmap(env.mem, d.map_base, 16'h2000);
      sweep_fit(d);
      return d;
    endfunction

    // Copy of a job with a volume and bitmap of its own
    function mvr_ref_desc sweep_clone(mvr_ref_desc d);
      mvr_ref_desc copy = d.copy();
      copy.vol_base = env.mem.alloc(d.volume_bytes(), 128);
      copy.map_base = env.mem.alloc(16, 16);
      for (longint unsigned a = 0; a < d.volume_bytes(); a += 16)
        env.mem.put_beat(copy.vol_base + a, env.mem.rd_beat(d.vol_base + a));
      env.mem.put_beat(copy.map_base, env.mem.rd_beat(d.map_base));
      return copy;
    endfunction

    // Empty about a quarter of the bricks in the bitmap, at least one where there are several
    function void sweep_bitmap(mvr_tb_rng rng, mvr_ref_desc d);
      int total = d.bricks(0) * d.bricks(1) * d.bricks(2);
      bit occupied[] = new[total];
      bit [127:0] line = '0;
      int count = 0;
      foreach (occupied[b]) begin
        occupied[b] = rng.below(4) != 0;
        count += occupied[b];
      end
      if (count == 0) occupied[rng.below(total)] = 1;
      if (count == total && total > 1) occupied[rng.below(total)] = 0;
      foreach (occupied[b]) line[b] = occupied[b];
      env.mem.put_beat(d.map_base, line);
    endfunction

    function string shear_text(longint signed shear);
      return $sformatf("%0.3f", shear / 16777216.0);
    endfunction

    // One line that gives the job's parameters
    function string sweep_text(mvr_ref_desc d, string phantom, string kind);
      string formats[3] = '{"u8", "u12", "u16"};
      string modes[3] = '{"composite", "MIP", "MinIP"};
      string crops[3] = '{"off", "inside", "outside"};
      string cuts[3] = '{"off", "between", "outside"};
      string axes = "XYZ";
      string options = "";
      mvr_ref_view view = new();
      int empty = 0;
      view.compute(d);
      if (d.mode == MODE_COMPOSITE) options = $sformatf(" threshold %03h", d.threshold);
      if (d.crop != CROP_OFF)
        options = {options, $sformatf(", crop %s x %0.2f..%0.2f y %0.2f..%0.2f z %0.2f..%0.2f",
                   crops[d.crop], d.crop_lo[0] / 16.0, d.crop_hi[0] / 16.0, d.crop_lo[1] / 16.0,
                   d.crop_hi[1] / 16.0, d.crop_lo[2] / 16.0, d.crop_hi[2] / 16.0)};
      if (d.cut != CUT_OFF)
        options = {options, $sformatf(", cut %s (%0.3f, %0.3f, %0.3f) %0.3f..%0.3f", cuts[d.cut],
                   d.cut_a / 16384.0, d.cut_b / 16384.0, d.cut_c / 16384.0,
                   d.cut_near / 262144.0, d.cut_far / 262144.0)};
      for (int b = 0; b < d.bricks(0) * d.bricks(1) * d.bricks(2); b++)
        empty += !sweep_occupied(d, b);
      return $sformatf(
          "%0dx%0dx%0d %s %s, %s view major %s%s sx %s sy %s, SS %0d, %s%s, LUT %02h, skip %s",
          d.n[0], d.n[1], d.n[2], formats[d.format], phantom, kind, view.dir_neg ? "-" : "+",
          axes.substr(view.major, view.major), shear_text(view.sx), shear_text(view.sy),
          1 << d.ss_log2, modes[d.mode], options, d.lut_set,
          d.skip_en ? $sformatf("on (%0d of %0d bricks empty)", empty,
                                d.bricks(0) * d.bricks(1) * d.bricks(2)) : "off");
    endfunction

    // Build one random job without its poison
    function mvr_ref_desc sweep_build(mvr_tb_rng rng, output string phantom, output string kind);
      string phantoms[4] = '{"sphere", "ramp", "noise", "flat"};
      int signed m[3][4];
      int unsigned n[3];
      mvr_ref_desc d;
      bit [1:0] format, mode;
      int ss_log2;
      bit skip;

      // Shape, format, mode and view
      foreach (n[k]) n[k] = 1 + rng.below(11);
      format = 2'(rng.below(3));
      mode = 2'(rng.below(3));
      ss_log2 = rng.below(3);
      phantom = phantoms[rng.below(4)];
      skip = rng.below(2);
      sweep_view(rng, m, kind);
      d = sweep_desc(phantom, n, format, mode, ss_log2, m, rng.below(2) ? SWEEP_OPAQUE : SWEEP_CLEAR,
                     skip);

      // Threshold, crop slab and cut plane
      if (mode == MODE_COMPOSITE && rng.below(2)) d.threshold = 12'(256 + rng.below(3328));
      d.crop = rng.below(2) ? CROP_OFF : 2'(1 + rng.below(2));
      foreach (d.crop_lo[k])
        if (d.crop == CROP_INSIDE) begin
          d.crop_lo[k] = 16'(int'(rng.below(8 * (n[k] + 4))) - 32);
          d.crop_hi[k] = 16'(int'(d.crop_lo[k]) + int'(16 * n[k] / 3 + rng.below(16 * (n[k] + 3))));
        end else if (d.crop == CROP_OUTSIDE) begin
          d.crop_lo[k] = 16'(int'(rng.below(16 * n[k])) - 16);
          d.crop_hi[k] = 16'(int'(d.crop_lo[k]) + int'(rng.below(8 * (n[k] + 1))));
        end
      d.cut = rng.below(2) ? CUT_OFF : 2'(1 + rng.below(2));
      if (d.cut != CUT_OFF) begin
        int signed centre;
        d.cut_a = 16'(int'(rng.below(32769)) - 16384);
        d.cut_b = 16'(int'(rng.below(32769)) - 16384);
        d.cut_c = 16'(int'(rng.below(32769)) - 16384);
        centre = (int'(d.cut_a) * int'(n[0] - 1) + int'(d.cut_b) * int'(n[1] - 1) +
                  int'(d.cut_c) * int'(n[2] - 1)) * 8;
        d.cut_near = centre - int'(rng.below(5 << 18));
        d.cut_far = d.cut_near + int'(rng.below(8 << 18));
      end
      if (skip) sweep_bitmap(rng, d);
      return d;
    endfunction

    function bit sweep_occupied(mvr_ref_desc d, int b);
      byte unsigned bits = env.mem.rd8(d.map_base + b / 8);
      return !d.skip_en || bits[b%8];
    endfunction

    function int sweep_brick_index(mvr_ref_desc d, int brick[3]);
      return brick[0] + d.bricks(0) * (brick[1] + d.bricks(1) * brick[2]);
    endfunction

    function void sweep_brick_of(mvr_ref_desc d, int b, output int brick[3]);
      brick[0] = b % d.bricks(0);
      brick[1] = (b / d.bricks(0)) % d.bricks(1);
      brick[2] = b / (d.bricks(0) * d.bricks(1));
    endfunction

    // Render the job as the model does, from the memory's error windows as they are now
    function mvr_ref_render sweep_render(mvr_ref_desc d);
      mvr_ref_render render = new();
      mvr_ref_view view = new();
      view.compute(d);
      render.run(env.mem, d, view, sweep_lut[d.lut_set]);
      return render;
    endfunction

    // Footprint of a sample against a brick: -1 when it misses the brick, else a mask of the
    // permuted axes on which only the outer offsets (-1 or 2) meet it. Bit k of high is set
    // when that offset is 2.
    function int sweep_reach(mvr_ref_render render, int m, int v, int u, int brick[3],
                             output int high);
      mvr_ref_view view = render.view;
      int base[3];
      int outer = 0;
      base[0] = int'(((longint'(u) <<< POS_FRAC) + view.x0 + view.shear_offset(view.sx, m)) >>>
                     POS_FRAC);
      base[1] = int'(((longint'(v) <<< POS_FRAC) + view.y0 + view.shear_offset(view.sy, m)) >>>
                     POS_FRAC);
      base[2] = int'(view.step_pos(m) >>> POS_FRAC);
      high = 0;
      for (int k = 0; k < 3; k++) begin
        bit inner = 0, below = 0, above = 0;
        for (int offset = -1; offset <= 2; offset++) begin
          int c = mvr_ref_render::clamp(base[k] + offset, 0, view.p[k] - 1);
          if (k == 2) c = view.object_slice(c);
          if ((c >> 2) == brick[view.perm[k]]) begin
            if (offset == 0 || offset == 1) inner = 1;
            else if (offset < 0) below = 1;
            else above = 1;
          end
        end
        if (!inner && !below && !above) return -1;
        if (!inner) begin
          outer |= 1 << k;
          if (above) high |= 1 << k;
        end
      end
      return outer;
    endfunction

    // Bricks that the footprints of the taken samples meet, and those that a taken sample
    // reads in its own cell
    function void sweep_reached(mvr_ref_desc d, mvr_ref_render render, ref bit reached[],
                                ref bit inner[]);
      int total = d.bricks(0) * d.bricks(1) * d.bricks(2);
      reached = new[total];
      inner = new[total];
      foreach (reached[b]) begin
        int brick[3];
        sweep_brick_of(d, b, brick);
        for (int i = 0; i < render.taken.size() && !inner[b]; i++)
          if (render.taken[i]) begin
            int high, outer;
            int u = i % render.bw;
            int v = (i / render.bw) % render.bh;
            int m = i / (render.bw * render.bh);
            outer = sweep_reach(render, m, v, u, brick, high);
            if (outer >= 0) reached[b] = 1;
            if (outer == 0) inner[b] = 1;
          end
      end
    endfunction

    // Class of a poisoned brick by how the taken samples' footprints reach it: through a
    // sample's own cell, or only through the brick row (y), layer (z) or column (x) after or
    // before it. Rows count in the walk's row direction and layers front to back.
    function string sweep_class(mvr_ref_render render, int brick[3], output string counts);
      int cell_changed = 0, cell_same = 0, rows_next = 0, rows_back = 0;
      int layers_next = 0, layers_back = 0, both = 0, columns_next = 0, columns_back = 0;
      int total = 0, gradient_reads = 0;
      bit composite = render.desc.mode == MODE_COMPOSITE;
      bit rows_up = render.view.sy >= 0;
      foreach (render.taken[i])
        if (render.taken[i]) begin
          int high, outer;
          int u = i % render.bw;
          int v = (i / render.bw) % render.bh;
          int m = i / (render.bw * render.bh);
          outer = sweep_reach(render, m, v, u, brick, high);
          if (outer < 0) continue;
          total++;
          if (outer == 0) begin
            if (composite || render.changed[i]) cell_changed++;
            else cell_same++;
          end else if (outer[0]) begin
            if (high[0]) columns_next++;
            else columns_back++;
          end else if (outer == 2) begin
            if (high[1] == rows_up) rows_next++;
            else rows_back++;
          end else if (outer == 4) begin
            if (high[2]) layers_next++;
            else layers_back++;
          end else both++;

          // Note whether the gradient reads the brick through an existing neighbour's cell
          if (outer > 0 && composite) begin
            int near[6][3] = '{'{m, v, u - 1}, '{m, v, u + 1}, '{m, v - 1, u}, '{m, v + 1, u},
                               '{m - 1, v, u}, '{m + 1, v, u}};
            bit read = 0;
            foreach (near[n]) begin
              int unused;
              if (near[n][0] >= 0 && near[n][0] < render.planes && near[n][1] >= 0 &&
                  near[n][1] < render.bh && near[n][2] >= 0 && near[n][2] < render.bw)
                if (render.exists[render.sidx(near[n][0], near[n][1], near[n][2])] &&
                    sweep_reach(render, near[n][0], near[n][1], near[n][2], brick, unused) == 0)
                  read = 1;
            end
            gradient_reads += read;
          end
        end
      counts = $sformatf(
          "%0d taken samples meet it: cell %0d (%0d without a ray change), row %0d next %0d previous, layer %0d next %0d previous, row and layer %0d, column %0d next %0d previous, %0d outside the cell read by the gradient",
          total, cell_changed + cell_same, cell_same, rows_next, rows_back, layers_next,
          layers_back, both, columns_next, columns_back, gradient_reads);
      if (total == 0) return "no taken sample";
      if (cell_changed != 0) return "own cell";
      if (cell_same != 0) return "MIP/MinIP without a ray change";
      if (both != 0 || (rows_next + rows_back != 0 && layers_next + layers_back != 0))
        return "row and layer";
      if (rows_next != 0) return "next brick row";
      if (rows_back != 0) return "previous brick row";
      if (layers_next != 0) return "next brick layer";
      if (layers_back != 0) return "previous brick layer";
      if (columns_next != 0) return "next brick column";
      return "previous brick column";
    endfunction

    // Keep a brick's burst back until delay cycles after its address was accepted
    task sweep_release(int port, longint unsigned addr, int delay);
      longint unsigned accepted = 0;
      while (env.vox[port].hold) begin
        @(negedge env.host.vif.clk_i);
        if (accepted == 0) begin
          foreach (env.vox[port].ar_log_addr[i])
            if (env.vox[port].ar_log_addr[i] == addr) accepted = env.vox[port].ar_log_cycle[i];
        end else if (env.vox[port].cycle >= accepted + delay) env.vox[port].hold = 0;
      end
    endtask

    function string sweep_poison_text(mvr_ref_desc d, sweep_poison_t poison);
      string resps[4] = '{"OKAY", "EXOKAY", "SLVERR", "DECERR"};
      int beats = d.brick_bytes() / 16;
      string text = poison.broken ?
          $sformatf("burst of %0d beats, RLAST on beat %0d", beats, beats + poison.shift - 1) :
          $sformatf("%s on beat %0d of %0d", resps[poison.resp], poison.beat, beats);
      if (poison.late) text = {text, $sformatf(", data %0d cycles late", poison.delay)};
      return $sformatf("brick (%0d, %0d, %0d) %s, %s timing", poison.brick[0], poison.brick[1],
                       poison.brick[2], text, poison.throughput ? "40-cycle full-ready" : "random");
    endfunction

    // Run one job with its poison and check it. Flag bit 1 of the record against the model
    // goes to flag_wrong, and its footprint class to class_name.
    task sweep_run(string job, mvr_ref_desc d, string text, sweep_poison_t poison,
                   string target, output bit flag_wrong, output string class_name,
                   output string summary, output int at_threshold);
      longint unsigned addr = d.brick_addr(poison.brick[0], poison.brick[1], poison.brick[2]);
      int port = ((poison.brick[0] & ~7) | ((poison.brick[0] + poison.brick[1] +
                                             poison.brick[2]) & 7)) & 1;
      mvr_ref_render render;
      mvr_ref_result r;
      record_t rec;
      string counts, wrong;
      int reads = 0, uncorrected, errors_before;
      longint unsigned accepted = 0, delivered = 0;
      int unsigned bp_wrong = 0, image_wrong = 0;
      bit [7:0] flags;

      // Poison the brick, then ask the model what it reaches
      if (poison.broken) env.mem.add_poison(addr, d.brick_bytes());
      else env.mem.add_error(addr + 16 * poison.beat, 16, poison.resp);
      render = sweep_render(d);
      class_name = sweep_class(render, poison.brick, counts);

      // Arm the bus models and submit
      foreach (env.vox[p]) env.vox[p].clear_logs();
      if (poison.broken) begin
        env.vox[port].rlast_addr = addr;
        env.vox[port].rlast_shift = poison.shift;
        env.vox[port].rlast_armed = 1;
      end
      if (poison.late) begin
        env.vox[port].hold_addr = addr;
        env.vox[port].hold = 1;
      end
      if (poison.throughput) env.set_throughput();
      env.submit(d);
      r = env.expected[$];
      if (r.status != ST_ERROR || r.poison_used != render.poison_used || r.crc != render.crc())
        env.fail(job, $sformatf(
                 "model predicts %s and poison %0b, its render gives poison %0b and crc %08h against %08h",
                 r.allowed_text(), r.poison_used, render.poison_used, render.crc(), r.crc));
      at_threshold = 0;
      if (d.mode == MODE_COMPOSITE)
        foreach (r.pixel[i]) at_threshold += (r.pixel[i][63:52] >= d.threshold);
      $display("[%s] %s: seed %0d, %s%s", env.test_name, job, env.seed, text,
               d.mode == MODE_COMPOSITE ? $sformatf(", %0d of %0d rays at the threshold",
                                                    at_threshold, r.pixel.size()) : "");
      $display("[%s] %s: poison %s on voxel port %0d, %s; %s: %s", env.test_name, job,
               sweep_poison_text(d, poison), port, target, class_name, counts);

      // Run it, releasing a late brick from a process of its own
      errors_before = env.errors;
      env.doorbell();
      if (poison.late)
        fork
          automatic int held_port = port;
          automatic longint unsigned held_addr = addr;
          automatic int held_delay = poison.delay;
          sweep_release(held_port, held_addr, held_delay);
        join_none
      wait_bounded(job, 400_000);
      env.vox[port].hold = 0;
      if (poison.broken && env.vox[port].rlast_armed) begin
        env.fail(job, "the broken burst was never requested");
        env.vox[port].rlast_armed = 0;
      end
      env.mem.clear_errors();
      sweep_restore_timing();

      // Reads, arrival and error count of the poisoned brick
      foreach (env.vox[port].ar_log_addr[i])
        if (env.vox[port].ar_log_addr[i] == addr) begin
          reads++;
          accepted = env.vox[port].ar_log_cycle[i];
        end
      foreach (env.vox[port].r_last_addr[i])
        if (env.vox[port].r_last_addr[i] == addr) delivered = env.vox[port].r_last_cycle[i];
      if (reads != 1) env.fail(job, $sformatf("poisoned brick read %0d times, expected once", reads));
      uncorrected = poison.broken ? 1 : env.vox[port].error_beats(addr, d.brick_bytes());
      rec = record_of(d.job_id);
      if (rec.uncorrected != uncorrected)
        env.fail(job, $sformatf("record uncorrected expected %0d, actual %0d", uncorrected,
                                rec.uncorrected));

      // Base plane and image, which an error response on a voxel read leaves defined
      for (int v = 0; v < r.bh; v++)
        for (int u = 0; u < r.bw; u++)
          if (env.mem.rd(d.bp_base + v * d.bp_pitch + 8 * u, 8) != r.pixel[v*r.bw+u]) bp_wrong++;
      for (int j = 0; j < int'(r.warp.height); j++)
        for (int i = 0; i < int'(r.warp.width); i++)
          if (32'(env.mem.rd(d.img_base + j * d.img_pitch + 4 * i, 4)) !=
              r.warp.pixel[j*r.warp.width+i])
            image_wrong++;
      if (image_wrong != 0)
        env.fail(job, $sformatf("image: %0d of %0d pixels differ from the model", image_wrong,
                                r.warp.width * r.warp.height));

      // Compare the record
      flags = {6'h0, r.poison_used, r.lut_loaded};
      flag_wrong = rec.flags[1] != flags[1];
      wrong = "";
      if (rec.flags != flags) wrong = {wrong, " flags"};
      if (rec.status != r.status) wrong = {wrong, " status"};
      if (rec.uncorrected != uncorrected) wrong = {wrong, " uncorrected"};
      if (rec.crc != r.crc) wrong = {wrong, " crc"};
      if (bp_wrong != 0) wrong = {wrong, $sformatf(" base plane (%0d pixels)", bp_wrong)};
      if (image_wrong != 0) wrong = {wrong, $sformatf(" image (%0d pixels)", image_wrong)};
      if (reads != 1) wrong = {wrong, $sformatf(" brick reads (%0d)", reads)};
      if (wrong == "" && env.errors != errors_before) wrong = " other scoreboard check";
      $display(
          "[%s] %s: status %02h, flags %02h (expected %02h), uncorrected %0d (expected %0d), %0d cycles, brick address accepted in cycle %0d, last beat in cycle %0d: %s",
          env.test_name, job, rec.status, rec.flags, flags, rec.uncorrected, uncorrected,
          rec.cycles, accepted, delivered, wrong == "" ? "pass" : {"FAIL", wrong});
      summary = $sformatf("%s; %s, %s; flags expected %02h, actual %02h; %s: %s", text,
                          sweep_poison_text(d, poison), target, flags, rec.flags, class_name,
                          counts);
      if (wrong != "" && wrong != " flags") sweep_other.push_back($sformatf("%s:%s", job, wrong));
    endtask

    // Drop the job's options one at a time while flag bit 1 stays wrong
    task sweep_reduce(int index, mvr_ref_desc d, string phantom, string kind,
                      sweep_poison_t poison, string target, string reduced);
      string steps[8] = '{"crop off", "cut off", "skip off", "SS 1", "threshold fff",
                          "data on time", "error response", "random timing"};
      string kept = "";
      string class_name, summary;
      int at_threshold;
      foreach (steps[s]) begin
        mvr_ref_desc trial = sweep_clone(d);
        sweep_poison_t trial_poison = poison;
        bit flag_wrong;
        case (s)
          0: trial.crop = CROP_OFF;
          1: trial.cut = CUT_OFF;
          2: trial.skip_en = 0;
          3: trial.ss_log2 = 0;
          4: trial.threshold = 12'hFFF;
          5: trial_poison.late = 0;
          6: begin
            trial_poison.broken = 0;
            trial_poison.resp = AXI_RESP_SLVERR;
          end
          default: trial_poison.throughput = 0;
        endcase
        if (trial.crop == d.crop && trial.cut == d.cut && trial.skip_en == d.skip_en &&
            trial.ss_log2 == d.ss_log2 && trial.threshold == d.threshold &&
            trial_poison.late == poison.late && trial_poison.broken == poison.broken &&
            trial_poison.resp == poison.resp && trial_poison.throughput == poison.throughput)
          continue;
        sweep_fit(trial);
        sweep_run($sformatf("sweep job %0d, reduction step %s", index, steps[s]), trial,
                  sweep_text(trial, phantom, kind), trial_poison, target, flag_wrong,
                  class_name, summary, at_threshold);
        if (!flag_wrong) continue;
        d = trial;
        poison = trial_poison;
        reduced = summary;
        kept = {kept, (kept == "") ? "" : ", ", steps[s]};
      end
      sweep_reduced.push_back($sformatf("reduced case: job %0d seed %0d (%s): %s", index,
                                        env.seed, kept == "" ? "no step kept" : kept, reduced));
    endtask

    function void sweep_count(string name);
      if (!sweep_mix.exists(name)) sweep_mix[name] = 0;
      sweep_mix[name]++;
    endfunction

    // Count the job's view class, mode, SS and poison
    function void sweep_count_job(mvr_ref_desc d, string kind, sweep_poison_t poison);
      string modes[3] = '{"composite", "MIP", "MinIP"};
      string signs[3] = '{"-", "0", "+"};
      string axes = "XYZ";
      mvr_ref_view view = new();
      view.compute(d);
      if (kind == "axis")
        sweep_count($sformatf("view axis %s%s", view.dir_neg ? "-" : "+",
                              axes.substr(view.major, view.major)));
      else sweep_count($sformatf("view oblique sx %s sy %s", signs[mvr_tb_env::sign_of(view.sx) + 1],
                                 signs[mvr_tb_env::sign_of(view.sy) + 1]));
      sweep_count($sformatf("mode %s", modes[d.mode]));
      sweep_count($sformatf("SS %0d", 1 << d.ss_log2));
      if (d.mode == MODE_COMPOSITE)
        sweep_count(d.threshold == 12'hFFF ? "threshold fff" : "threshold below fff");
      if (d.crop != CROP_OFF) sweep_count("crop on");
      if (d.cut != CUT_OFF) sweep_count("cut on");
      if (d.skip_en) sweep_count("skip on");
      sweep_count(poison.broken ? "poison wrong length" :
                  (poison.resp == AXI_RESP_SLVERR ? "poison SLVERR" : "poison DECERR"));
      if (poison.late) sweep_count("poison late");
      if (poison.throughput) sweep_count("40-cycle full-ready timing");
    endfunction

    function void sweep_tally(string class_name, bit failed);
      if (!sweep_passed.exists(class_name)) sweep_passed[class_name] = 0;
      if (!sweep_failed.exists(class_name)) sweep_failed[class_name] = 0;
      if (failed) sweep_failed[class_name]++;
      else sweep_passed[class_name]++;
    endfunction

    // One job of the sweep, drawn from its own random stream so that it can be run alone
    task sweep_job(int index, bit reduce);
      mvr_tb_rng rng = new(env.seed * 32'h9E37_79B1 + index * 40503 + 7);
      mvr_ref_desc d;
      mvr_ref_render render;
      sweep_poison_t poison;
      bit reached[];
      bit inner[];
      int candidates[$];
      string phantom, kind, target, class_name, summary, job;
      bit outside_wanted, flag_wrong;
      int pool, beats, at_threshold;

      // Draw jobs until one passes the checks. Bricks are drawn from every brick read, from
      // those that a footprint meets, or from those met only outside the samples' own cells,
      // and for one job in four from the bricks outside every footprint next to one inside.
      outside_wanted = rng.below(4) == 0;
      pool = rng.below(3);
      for (int attempt = 0; 1; attempt++) begin
        mvr_ref_result check = new();
        d = sweep_build(rng, phantom, kind);
        check.desc = d;
        check.view = new();
        check.view.compute(d);
        env.model.check(check, 0, 1);
        if (check.status != ST_OK) continue;
        render = sweep_render(d);
        sweep_reached(d, render, reached, inner);
        candidates.delete();

        // Take a brick that is read, as drawn
        if (!outside_wanted) begin
          for (int level = pool; level >= 0 && candidates.size() == 0; level--) begin
            foreach (reached[b])
              if (sweep_occupied(d, b) && (level == 0 || reached[b]) && (level < 2 || !inner[b]))
                candidates.push_back(b);
            if (level == 2 && candidates.size() == 0 && attempt < 8) break;
          end
          if (candidates.size() != 0) break;
          continue;
        end

        // Take a brick outside every footprint with a neighbour inside one
        foreach (reached[b]) begin
          bit next_to = 0;
          int brick[3];
          if (!sweep_occupied(d, b) || reached[b]) continue;
          sweep_brick_of(d, b, brick);
          for (int dz = -1; dz <= 1; dz++)
            for (int dy = -1; dy <= 1; dy++)
              for (int dx = -1; dx <= 1; dx++) begin
                int other[3] = '{brick[0] + dx, brick[1] + dy, brick[2] + dz};
                if (other[0] >= 0 && other[0] < d.bricks(0) && other[1] >= 0 &&
                    other[1] < d.bricks(1) && other[2] >= 0 && other[2] < d.bricks(2))
                  if (reached[sweep_brick_index(d, other)]) next_to = 1;
              end
          if (next_to) candidates.push_back(b);
        end
        if (candidates.size() != 0) break;
        if (attempt == 12) outside_wanted = 0;
      end
      sweep_brick_of(d, candidates[rng.below(candidates.size())], poison.brick);

      // Poison it by an error response on one beat or by a burst of the wrong length
      beats = d.brick_bytes() / 16;
      poison.broken = rng.below(4) == 0;
      poison.shift = rng.below(2) ? -(1 + int'(rng.below(beats - 1))) : 1 + int'(rng.below(3));
      poison.beat = rng.below(beats);
      poison.resp = rng.below(2) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      poison.late = rng.below(4) == 0;
      poison.delay = 200 + rng.below(600);
      poison.throughput = rng.below(4) == 0;
      target = outside_wanted ? "outside every footprint, next to one" : "read brick";

      job = $sformatf("sweep job %0d", index);
      sweep_run(job, d, sweep_text(d, phantom, kind), poison, target, flag_wrong, class_name,
                summary, at_threshold);
      if (outside_wanted && class_name != "no taken sample")
        $display("[%s] %s: the poisoned data reaches a footprint that the clean data did not",
                 env.test_name, job);
      sweep_tally(class_name, flag_wrong);
      sweep_count_job(d, kind, poison);
      if (outside_wanted) sweep_count("brick outside every footprint");
      if (d.mode == MODE_COMPOSITE)
        sweep_count(at_threshold != 0 ? "rays at the threshold" : "no ray at the threshold");
      if (!flag_wrong) return;
      sweep_cases.push_back($sformatf("job %0d seed %0d: %s", index, env.seed, summary));
      if (reduce) sweep_reduce(index, d, phantom, kind, poison, target, summary);
    endtask

    // Random small jobs, each with one poisoned brick, checked against the footprint rule of
    // record flag bit 1. A job can be run alone with +sweep_job, and +sweep_reduce drops the
    // options of every failing job while its flag stays wrong.
    task poison_sweep();
      int jobs = 2300;
      int only = -1;
      bit reduce = $test$plusargs("sweep_reduce");
      int failed = 0;
      longint unsigned start_cycle;
      if (env.loopback) return;
      void'($value$plusargs("sweep_jobs=%d", jobs));
      void'($value$plusargs("sweep_job=%d", only));
      env.host.write_ok(REG_ABORT_POLICY, 0);

      // Turn a hang on a broken burst into a fatal error soon
      env.host.write_ok(REG_RSP_TIMEOUT, 50_000);
      sweep_keep_timing();
      sweep_bp_base = env.mem.alloc(64 * 1024, 16);
      sweep_img_base = env.mem.alloc(64 * 1024, 16);

      // An opaque random LUT set and a clear smooth one that leaves rays below the threshold
      begin
        mvr_tb_lut_image clear = new();
        bit [7:0] sets[2] = '{SWEEP_OPAQUE, SWEEP_CLEAR};
        clear.smooth(40);
        clear.write(env.mem, env.lut_image(SWEEP_CLEAR));
        foreach (sets[i]) begin
          sweep_lut[sets[i]] = new();
          sweep_lut[sets[i]].load(env.mem, env.lut_image(sets[i]), sets[i]);
        end
      end

      start_cycle = now();
      for (int index = 0; index < jobs; index++) begin
        if (only < 0 || index == only) sweep_job(index, reduce);
        if (index % 100 == 99)
          $display("[%s] %0d of %0d jobs run, %0d with flag bit 1 wrong", env.test_name,
                   index + 1, jobs, sweep_cases.size());
      end

      // Tallies and the cases that failed
      $display("[%s] %0d jobs in %0d cycles", env.test_name, only < 0 ? jobs : 1,
               now() - start_cycle);
      foreach (sweep_passed[name]) begin
        $display("[%s] class %s: %0d passed, %0d failed on flag bit 1", env.test_name, name,
                 sweep_passed[name], sweep_failed[name]);
        failed += sweep_failed[name];
      end
      foreach (sweep_mix[name]) $display("[%s] jobs with %s: %0d", env.test_name, name, sweep_mix[name]);
      foreach (sweep_cases[i]) $display("[%s] flag case: %s", env.test_name, sweep_cases[i]);
      foreach (sweep_reduced[i]) $display("[%s] %s", env.test_name, sweep_reduced[i]);
      foreach (sweep_other[i]) $display("[%s] other failure: %s", env.test_name, sweep_other[i]);
      if (failed != sweep_cases.size())
        env.fail("poison sweep", $sformatf("%0d flag failures tallied, %0d cases listed", failed,
                                           sweep_cases.size()));
    endtask
