// Poisoned next-layer bricks in strips that stop early

    localparam bit [7:0] STOP_LUT = 8'h76;
    localparam int STOP_ISSUE_JOBS = 60;
    localparam int STOP_GROUP_JOBS = 12;

    // What one stop job gave
    typedef struct {
      longint unsigned reached;
      longint unsigned inner;
      bit predicted;
      bit expected;
      int reads;
      int beats;
      bit stopped;
      bit flag_wrong;
      string summary;
    } stop_outcome_t;

    // Tallies of the sweep by group, and its failing cases
    int stop_jobs_run[string];
    int stop_jobs_stopped[string];
    int stop_flag_wrong[string];
    int stop_flag_set[string];
    string stop_cases[$];

    // Opacity 0 below index 64 and from 0xC00 up to 0xFFF from there on, GM opacity 0xFFF
    function void stop_lut();
      mvr_tb_lut_image lut = new();
      if (env.lut_base_of.exists(STOP_LUT)) return;
      env.lut_base_of[STOP_LUT] = env.mem.alloc(LUT_IMAGE_BYTES, 16);
      lut.smooth(4095);
      foreach (lut.color[i])
        lut.color[i][35:24] = (i < 64) ? 12'h000 :
            12'(12'hC00 + (i - 64) * 12'h3FF / (COLOR_LUT_ENTRIES - 65));
      foreach (lut.gm[i]) lut.gm[i][35:24] = 12'hFFF;
      lut.write(env.mem, env.lut_base_of[STOP_LUT]);
    endfunction

    // u16 job of 8 x 4R x 12 voxels seen along +Z, composite with term_skip, threshold 0x800
    // and index = min(S, 4095). Brick row r is 0 in front of slice front[r] and 0xFFFF from
    // there on, so each ray ends at its first sample that reaches that slice.
    function mvr_ref_desc stop_job(int ss_log2, int front[$]);
      int signed m[3][4];
      mvr_ref_desc d;
      int ny = 4 * front.size();
      mvr_tb_views::axis(2, 1, m);
      d = tight(env.make_job("point", 8, ny, 12, FMT_U16, MODE_COMPOSITE, ss_log2, m, STOP_LUT));
      d.term_skip = 1;
      d.threshold = 12'h800;
      d.win_lo = 16'h0000;
      d.win_scale = 16'h0100;
      d.win_shift = 5'd8;
      for (int z = 0; z < 12; z++)
        for (int y = 0; y < ny; y++)
          for (int x = 0; x < 8; x++)
            env.mem.wr(d.voxel_addr(x, y, z), (z >= front[y/4]) ? 16'hFFFF : 16'h0000, 2);
      return d;
    endfunction

    // Bricks are named by bx + 8 * by + 64 * bz
    function int stop_brick(int bx, int by, int bz);
      return bx + 8 * by + 64 * bz;
    endfunction

    function longint unsigned stop_brick_addr(mvr_ref_desc d, int code);
      return d.brick_addr(code % 8, (code / 8) % 8, code / 64);
    endfunction

    function string stop_brick_text(int code);
      return $sformatf("(%0d, %0d, %0d)", code % 8, (code / 8) % 8, code / 64);
    endfunction

    function string stop_fronts(int front[$]);
      string text = "";
      foreach (front[r]) text = {text, (r == 0) ? "" : " ", $sformatf("%0d", front[r])};
      return text;
    endfunction

    // Run one job alone with SLVERR on the first beat of each listed brick, the data late
    // when asked, and check its record against the model and the memory's answers. With
    // need_stop, STOP_COUNT must grow.
    task stop_run(string label, mvr_ref_desc d, int front[$], int bricks[$], bit late,
                  bit need_stop, output stop_outcome_t outcome);
      mvr_ref_result r;
      record_t rec;
      bit [31:0] count_before, count_after;
      bit [7:0] flags;
      string listed = "", answers = "", wrong = "";
      status_e status;

      // Poison the bricks and ask the model what the taken samples meet
      foreach (bricks[i]) begin
        longint unsigned addr = stop_brick_addr(d, bricks[i]);
        env.mem.add_error(addr, 16, AXI_RESP_SLVERR);
        if (late) foreach (env.vox[p]) env.vox[p].add_late(addr, d.brick_bytes(), LATE_CYCLES);
        listed = {listed, (i == 0) ? "" : " ", stop_brick_text(bricks[i])};
      end
      env.submit(d);
      r = env.expected[$];
      outcome.reached = poisoned_samples(d, -1, 2);
      outcome.inner = poisoned_samples(d, 0, 1);
      outcome.predicted = r.poison_used;
      $display("[%s] %s: job %04h, SS %0d, %0d brick rows with fronts %s, SLVERR on %s%s, %0d taken samples meet them, %0d with a 2x2x2 footprint",
               env.test_name, label, d.job_id, 1 << d.ss_log2, front.size(), stop_fronts(front),
               listed, late ? $sformatf(", data %0d cycles late", LATE_CYCLES) : "",
               outcome.reached, outcome.inner);

      // Run it alone and count the stopped strips
      foreach (env.vox[p]) env.vox[p].clear_logs();
      env.host.read_ok(REG_STOP_COUNT, count_before);
      run_jobs();
      env.host.read_ok(REG_STOP_COUNT, count_after);
      outcome.stopped = count_after != count_before;

      // Note each poisoned brick's read and the beats that erred
      outcome.reads = 0;
      outcome.beats = 0;
      foreach (bricks[i]) begin
        longint unsigned addr = stop_brick_addr(d, bricks[i]);
        longint unsigned accepted = 0, delivered = 0;
        int reads = 0;
        foreach (env.vox[p]) begin
          outcome.beats += env.vox[p].error_beats(addr, d.brick_bytes());
          foreach (env.vox[p].ar_log_addr[k])
            if (env.vox[p].ar_log_addr[k] == addr) begin
              reads++;
              accepted = env.vox[p].ar_log_cycle[k];
            end
          foreach (env.vox[p].r_last_addr[k])
            if (env.vox[p].r_last_addr[k] == addr) delivered = env.vox[p].r_last_cycle[k];
        end
        outcome.reads += (reads != 0);
        answers = {answers, (i == 0) ? "" : ", ", stop_brick_text(bricks[i]),
                   reads == 0 ? " not read" :
                   $sformatf(" read in cycle %0d, last beat %0d cycles later", accepted,
                             delivered - accepted)};
        if (reads > 1)
          wrong = {wrong, $sformatf(", brick %s read %0d times", stop_brick_text(bricks[i]),
                                    reads)};
        if (late && reads != 0 && delivered < accepted + LATE_CYCLES)
          wrong = {wrong, $sformatf(", brick %s came %0d cycles after its address, expected %0d or more",
                                    stop_brick_text(bricks[i]), delivered - accepted, LATE_CYCLES)};
      end
      env.mem.clear_errors();
      foreach (env.vox[p]) env.vox[p].clear_late();

      // Compare the record. The scoreboard has taken flag bit 1 from the bricks read.
      rec = record_of(d.job_id);
      outcome.expected = r.poison_used;
      flags = {6'h0, r.poison_used, r.lut_loaded};
      status = (outcome.beats != 0) ? ST_ERROR : ST_OK;
      outcome.flag_wrong = rec.flags[1] != r.poison_used;
      if (rec.flags != flags)
        wrong = {wrong, $sformatf(", flags expected %02h, actual %02h", flags, rec.flags)};
      if (rec.status != status)
        wrong = {wrong, $sformatf(", status expected %02h, actual %02h", status, rec.status)};
      if (rec.uncorrected != outcome.beats || rec.corrected != 0)
        wrong = {wrong, $sformatf(", counts expected 0 corrected and %0d uncorrected, actual %0d and %0d",
                                  outcome.beats, rec.corrected, rec.uncorrected)};
      if (need_stop && !outcome.stopped) wrong = {wrong, ", STOP_COUNT did not grow"};
      outcome.summary = $sformatf(
          "SS %0d, fronts %s, SLVERR on %s%s; %s; %0d taken samples meet a poisoned brick; record status %02h, uncorrected %0d, flags %02h (expected %02h), STOP_COUNT +%0d, %0d cycles",
          1 << d.ss_log2, stop_fronts(front), listed, late ? ", data late" : "", answers,
          outcome.reached, rec.status, rec.uncorrected, rec.flags, flags,
          count_after - count_before, rec.cycles);
      $display("[%s] %s: %s: %s", env.test_name, label, outcome.summary,
               wrong == "" ? "pass" : {"FAIL", wrong});
      if (wrong != "") env.fail(label, wrong.substr(2, wrong.len() - 1));
    endtask

    // Load the set with a clean job, so that the jobs that follow find it loaded
    task stop_warm();
      int front[$];
      repeat (2) front.push_back(3);
      env.submit(stop_job(1, front));
      run_jobs();
    endtask

    // The input of the case, and two controls whose poisoned brick no taken footprint meets:
    // the next layer of the same volume, and the same brick behind a front one slice nearer
    task stop_directed();
      string labels[3] = '{"case", "control, brick one layer further",
                           "control, front one slice nearer"};
      int fronts[3] = '{3, 3, 2};
      int layers[3] = '{1, 2, 1};
      foreach (labels[i]) begin
        int front[$];
        int bricks[$];
        mvr_ref_desc d;
        stop_outcome_t outcome;
        repeat (2) front.push_back(fronts[i]);
        bricks.push_back(stop_brick(0, 0, layers[i]));
        d = stop_job(1, front);
        stop_run(labels[i], d, front, bricks, 1, 1, outcome);

        // Hold the model and the run to the figures of the case
        if (i == 0) begin
          if (outcome.reached != 36 || outcome.inner != 0 || !outcome.predicted)
            env.fail(labels[i], $sformatf(
                     "model has %0d poisoned taken samples, %0d with a 2x2x2 footprint, flag %0b, expected 36, 0 and 1",
                     outcome.reached, outcome.inner, outcome.predicted));
          if (outcome.reads == 0)
            env.fail(labels[i], "brick (0, 0, 1) was not read before the stop, so the case does not hold");
          if (record_of(d.job_id).flags != 8'h02)
            env.fail(labels[i], $sformatf("record flags expected 02, actual %02h",
                                          record_of(d.job_id).flags));
        end else begin
          if (outcome.reached != 0 || outcome.predicted)
            env.fail(labels[i], $sformatf("model has %0d poisoned taken samples, expected none",
                                          outcome.reached));
          if (record_of(d.job_id).flags[1])
            env.fail(labels[i], "record flag bit 1 set, expected clear");
          $display("[%s] %s: the poisoned brick was %s", env.test_name, labels[i],
                   outcome.reads != 0 ? "read before the stop" : "not read");
        end
      end
    endtask

    // Run one job of the sweep and tally it under its group. STOP_COUNT is tallied and not
    // required, because a strip this small can stop after its last group was issued.
    task stop_sweep_job(int index, string group, int ss_log2, int front[$], int bricks[$],
                        bit late);
      stop_outcome_t outcome;
      string label = $sformatf("job %0d (%s)", index, group);
      stop_run(label, stop_job(ss_log2, front), front, bricks, late, 0, outcome);
      if (!stop_jobs_run.exists(group)) begin
        stop_jobs_run[group] = 0;
        stop_jobs_stopped[group] = 0;
        stop_flag_wrong[group] = 0;
        stop_flag_set[group] = 0;
      end
      stop_jobs_run[group]++;
      stop_jobs_stopped[group] += outcome.stopped;
      stop_flag_set[group] += outcome.expected;
      if (outcome.flag_wrong) begin
        stop_flag_wrong[group]++;
        stop_cases.push_back($sformatf("%s seed %0d: %s", label, env.seed, outcome.summary));
      end
    endtask

    // The jobs of the case at SS 1, 2 and 4 with 2 to 6 brick rows and one poisoned brick of
    // layer 1, then jobs with a poisoned brick of layer 1 in every brick row, and jobs whose
    // front rows are opaque early so that their groups are left out around poisoned blocks
    task stop_sweep();
      mvr_tb_rng rng = new(env.seed * 32'h2545_F491 + 11);
      int total = STOP_ISSUE_JOBS + 2 * STOP_GROUP_JOBS;
      int wrong = 0;

      for (int i = 0; i < total; i++) begin
        int front[$];
        int bricks[$];
        int rows, split;
        int ss_log2 = i % 3;
        bit late = rng.below(2);
        string group;

        if (i < STOP_ISSUE_JOBS) begin
          // One poisoned brick of layer 1, every ray ending in cell 2
          rows = 2 + rng.below(5);
          repeat (rows) front.push_back(3);
          bricks.push_back(stop_brick(rng.below(2), rng.below(rows), 1));
          group = $sformatf("one brick, SS %0d", 1 << ss_log2);
        end else if (i < STOP_ISSUE_JOBS + STOP_GROUP_JOBS) begin
          // A poisoned brick of layer 1 in every brick row, or both of each row. In every
          // other pair the last row ends in cell 4, so the strip ends in layer 1.
          int k = i - STOP_ISSUE_JOBS;
          rows = 5 + rng.below(2);
          repeat (rows) front.push_back(3);
          if (k % 4 >= 2) front[rows-1] = 5;
          for (int by = 0; by < rows; by++)
            if (k % 2) begin
              bricks.push_back(stop_brick(0, by, 1));
              bricks.push_back(stop_brick(1, by, 1));
            end else begin
              bricks.push_back(stop_brick(rng.below(2), by, 1));
            end
          group = "several bricks";
        end else begin
          // Rows in front of the split end in cell 0 or 1 (cell 1 or 2 at SS 1) and leave
          // their later groups out. Even jobs poison both bricks of layer 1 up to the row
          // after the split, odd jobs only those of rows whose neighbours end early too.
          int k = i - STOP_ISSUE_JOBS - STOP_GROUP_JOBS;
          rows = 3 + rng.below(4);
          split = 1 + rng.below(rows - 1);
          for (int by = 0; by < rows; by++) front.push_back(by < split ? 1 + rng.below(2) : 3);
          if (k % 3 == 2) front[rows-1] = 5;
          for (int by = 0; by < ((k % 2) ? split - 1 : split + 1); by++) begin
            bricks.push_back(stop_brick(0, by, 1));
            bricks.push_back(stop_brick(1, by, 1));
          end
          if (bricks.size() == 0) bricks.push_back(stop_brick(rng.below(2), 0, 1));
          group = "drop rows";
        end
        stop_sweep_job(i, group, ss_log2, front, bricks, late);
        if ((i + 1) % 10 == 0 || i + 1 == total)
          $display("[%s] %0d of %0d jobs run, %0d with flag bit 1 wrong", env.test_name, i + 1,
                   total, stop_cases.size());
      end

      // Tallies and the cases that failed
      foreach (stop_jobs_run[group]) begin
        $display("[%s] %s: %0d jobs, %0d with a stopped strip, flag bit 1 expected set in %0d, wrong in %0d",
                 env.test_name, group, stop_jobs_run[group], stop_jobs_stopped[group],
                 stop_flag_set[group], stop_flag_wrong[group]);
        wrong += stop_flag_wrong[group];
      end
      foreach (stop_cases[i]) $display("[%s] flag case: %s", env.test_name, stop_cases[i]);
      if (wrong != stop_cases.size())
        env.fail("stop sweep", $sformatf("%0d flag failures tallied, %0d cases listed", wrong,
                                         stop_cases.size()));
    endtask

    // Record flag bit 1 of strips that stop early after their taken samples met a poisoned
    // brick of the next layer. Seed 1 runs the case and its controls, other seeds the sweep.
    task flag_poison_stop();
      if (env.loopback) return;
      env.set_throughput();
      env.host.write_ok(REG_ABORT_POLICY, 0);
      stop_lut();
      stop_warm();
      if (env.seed == 1) stop_directed();
      else stop_sweep();
    endtask
