// Constrained-random regression

    mvr_tb_job_item regress_item;
    mvr_tb_axi_policy regress_timing[3];
    mvr_tb_apb_policy regress_pacing;
    mvr_tb_axi_error regress_fault;
    mvr_tb_batch_plan regress_plan;
    bit regress_flipped;
    bit regress_flip_taken[string];
    int regress_events[string];

    task regress();
      int batches = 8;
      void'($value$plusargs("batches=%d", batches));
      if (env.loopback) begin
        env.fail("regress", "the regression needs the design, not the loopback");
        return;
      end
      env.regress_cov = new();
      regress_item = new();
      regress_item.max_dim = env.cfg.max_dim;
      regress_item.dim_limit = (env.cfg.max_dim < 24) ? env.cfg.max_dim : 24;
      regress_item.depth_limit = 16;
      regress_item.super_allowed = env.cfg.max_dim <= 64;
      foreach (regress_timing[p]) regress_timing[p] = new();
      regress_pacing = new();
      regress_fault = new();
      regress_plan = new();

      // Check that partial-result reads wait for the base-plane writes before them
      if (regress_item.super_allowed) begin
        env.shr.order_read_id  = 3;
        env.shr.order_write_id = 2;
      end

      for (int batch = 0; batch < batches; batch++) regress_batch(batch);

      // Print the bins, the events and the traffic of the run
      env.regress_cov.report(env.test_name);
      foreach (regress_events[name])
        $display("[%s] events: %s %0d", env.test_name, name, regress_events[name]);
      foreach (env.vox[p])
        $display("[%s] %s: %0d beats read, %0d interleaved", env.test_name, env.vox[p].name,
                 env.vox[p].beats_read, env.vox[p].beats_interleaved);
      $display("[%s] %s: %0d beats read, %0d interleaved, %0d beats written, %0d before their address",
               env.test_name, env.shr.name, env.shr.beats_read, env.shr.beats_interleaved,
               env.shr.beats_written, env.shr.beats_early);
      if (env.shr.order_violations != 0)
        env.fail("regress", $sformatf("%0d partial-result reads overtook a base-plane write response",
                                      env.shr.order_violations));
    endtask

    function void regress_note(string name);
      if (!regress_events.exists(name)) regress_events[name] = 0;
      regress_events[name]++;
    endfunction

    // Draw the bus timing of every port and the host's pacing
    function void regress_draw_timing();
      mvr_tb_axi_sub subs[3] = '{env.vox[0], env.vox[1], env.shr};
      foreach (subs[p]) begin
        if (!regress_timing[p].randomize()) env.fail("regress", "AXI policy draw failed");
        regress_timing[p].apply(subs[p]);
        $display("[%s] %s timing: %s", env.test_name, subs[p].name, regress_timing[p].describe());
      end
      if (!regress_pacing.randomize()) env.fail("regress", "APB policy draw failed");
      regress_pacing.apply(env.host);
      $display("[%s] APB idle cycles up to %0d", env.test_name, regress_pacing.idle_max);
    endfunction

    task regress_batch(int batch);
      int error_job = -1;
      bit ok;

      // Draw the batch's events and bus timing
      ok = regress_plan.randomize() with {batch == 0 -> !reset && !host_abort;};
      if (!ok) env.fail("regress", "batch plan draw failed");
      if (batch == 0 || regress_plan.new_timing) regress_draw_timing();
      ok = regress_fault.randomize() with {batch == 0 -> target == ERR_NONE;};
      if (!ok) env.fail("regress", "error plan draw failed");
      $display("[%s] batch %0d: %0d jobs, abort %0d, reset %0d, flips %0d, LUT edit %0d, error %s%s",
               env.test_name, batch, regress_plan.jobs, regress_plan.host_abort, regress_plan.reset,
               regress_plan.flips, regress_plan.lut_edit, regress_fault.target.name(),
               regress_fault.abort_policy ? " with the abort policy" : "");
      env.host.write_ok(REG_ABORT_POLICY, regress_fault.abort_policy ? 32'h1 << POLICY_ABORT_AXI : 0);

      // Edit a LUT image in place while no job runs
      if (regress_plan.lut_edit) begin
        env.edit_lut(8'(regress_plan.lut_edit_set), 100 + batch);
        regress_note("LUT image edited");
      end

      // Draw and submit the jobs, the first of them with the batch's planted error
      if (regress_fault.target != mvr_tb_axi_error::ERR_NONE) error_job = 0;
      for (int j = 0; j < regress_plan.jobs; j++) begin
        mvr_ref_desc d;
        bit want_broken = (j != error_job) && $urandom_range(2, 0) == 0;
        int aim = 0, aim_a, aim_b, aim_c;
        mvr_tb_job_item::reject_e aim_reject = mvr_tb_job_item::REJ_NONE;

        // Every other rendered job aims at a cross bin that no job has hit yet. Axis
        // views give the major axis and direction of a bin directly.
        if (!want_broken && $urandom_range(1, 0)) aim = env.regress_cov.pick_missed(aim_a, aim_b, aim_c);

        // A broken job aims at a rejection status that no record has shown yet
        if (want_broken) aim_reject = regress_reject_for(env.regress_cov.pick_missed_rejection());
        for (int attempt = 0; attempt < 2; attempt++) begin
          ok = regress_item.randomize() with {
            broken == want_broken;
            (j == error_job) -> !supervolume;
            (regress_fault.target == mvr_tb_axi_error::ERR_LUT && j == error_job) -> lut_set == 4;
            (aim == 1) -> (mode == aim_a && format == aim_b && ss_log2 == aim_c);
            (aim == 2) -> (view == VIEW_AXIS && view_axis == aim_a && back == aim_b && ss_log2 == aim_c);
            (aim == 3) -> (mode == aim_a && view == VIEW_AXIS && view_axis == aim_b && back == aim_c);
            (aim_reject != REJ_NONE) -> reject == aim_reject;
          };
          if (ok) break;
          aim = 0;
          aim_reject = mvr_tb_job_item::REJ_NONE;
        end
        if (!ok) begin
          env.fail("regress", "job draw failed");
          continue;
        end
        regress_item.note_view();
        d = regress_job(regress_item);
        $display("[%s] batch %0d draw %0d: %s", env.test_name, batch, j, regress_item.describe());
        if (j == error_job) regress_plant_error(d);
        if (regress_item.reject == mvr_tb_job_item::REJ_DESC_ERR)
          env.mem.add_error(env.ring_base + DESC_BYTES * env.head + 16 * $urandom_range(DESC_BEATS - 1, 0),
                            16, AXI_RESP_SLVERR);
        env.submit(d);
        if (j == error_job && regress_fault.abort_policy) regress_expect_abort();
        if (regress_item.reject != mvr_tb_job_item::REJ_NONE) regress_note({"reject ", regress_item.reject.name()});
        if (regress_item.supervolume) regress_note("supervolume");
      end

      // Any job may count a corrected word once a bit has been flipped, and any job of a
      // batch with a host abort may be the one aborted. Flag bit 1 is not defined once a
      // RAM word may have been flipped uncorrectably.
      foreach (env.expected[i]) begin
        if (regress_flipped || regress_plan.flips != 0) begin
          env.expected[i].allow_corrected = 1;
          env.expected[i].loose_poison_flag = 1;
        end
        if (regress_plan.host_abort && !mvr_tb_env::is_rejection(env.expected[i].status) &&
            !env.expected[i].allows(ST_ABORTED))
          env.expected[i].allowed.push_back(ST_ABORTED);
      end
      env.doorbell();
      regress_events_in_flight(batch);
      env.wait_and_check();
      env.mem.clear_errors();
    endtask

    // Apply the flips, the host abort and the reset in time order after the doorbell
    task regress_events_in_flight(int batch);
      int unsigned elapsed = 0;
      int unsigned abort_at = regress_plan.host_abort ? regress_plan.abort_delay : 0;
      int unsigned reset_at = regress_plan.reset ? regress_plan.reset_delay : 0;
      int flips_left = (env.flipper != null && env.flipper.count() != 0) ? regress_plan.flips : 0;
      while (flips_left != 0 || abort_at != 0 || reset_at != 0) begin
        int unsigned next = regress_plan.flip_gap * (regress_plan.flips - flips_left + 1);
        if (flips_left == 0) next = '1;
        if (abort_at != 0 && abort_at <= next) next = abort_at;
        if (reset_at != 0 && reset_at <= next) next = reset_at;
        if (next > elapsed) wait_cycles(next - elapsed);
        elapsed = next;
        if (abort_at != 0 && abort_at == next) begin
          env.host.write_ok(REG_CTRL, 32'h3);
          $display("[%s] batch %0d: CTRL.abort written at cycle %0d", env.test_name, batch, now());
          regress_note("host abort");
          abort_at = 0;
        end else if (reset_at != 0 && reset_at == next) begin
          $display("[%s] batch %0d: reset at cycle %0d, %0d jobs abandoned", env.test_name, batch,
                   now(), env.expected.size());
          env.reset_dut();
          regress_note("reset in traffic");
          reset_at = 0;
        end else begin
          regress_flip();
          flips_left--;
        end
      end
    endtask

    // Flip one bit of a RAM word that was never flipped before, so that no word can hold two
    function void regress_flip();
      int entry, addr, bitpos;
      string key;
      for (int attempt = 0; attempt < 8; attempt++) begin
        entry = $urandom_range(env.flipper.count() - 1, 0);
        do addr = $urandom_range(env.flipper.depth(entry) - 1, 0);
        while (!env.flipper.holds(entry, addr));
        bitpos = $urandom_range(env.flipper.width(entry) - 1, 0);
        key = $sformatf("%0d.%0d", entry, addr);
        if (!regress_flip_taken.exists(key)) break;
      end
      if (regress_flip_taken.exists(key)) return;
      regress_flip_taken[key] = 1;
      regress_flipped = 1;
      fork
        env.flipper.flip(entry, addr, bitpos);
      join_none
      $display("[%s] bit %0d of word %0d flipped in %s", env.test_name, bitpos, addr,
               env.flipper.name(entry));
      regress_note("RAM bit flipped");
    endfunction

    // Build the drawn job from the shared builders
    function mvr_ref_desc regress_job(mvr_tb_job_item item);
      string phantoms[4] = '{"sphere", "ramp", "noise", "point"};
      int signed m[3][4];
      mvr_ref_desc d;
      case (item.view)
        mvr_tb_job_item::VIEW_AXIS: mvr_tb_views::axis(item.view_axis, item.back ? -1 : 1, m);
        mvr_tb_job_item::VIEW_DIAGONAL:
          mvr_tb_views::diagonal(item.view_axis, item.back ? -1 : 1, m);
        default: mvr_tb_views::oblique(item.yaw, item.pitch, m);
      endcase
      d = tight(env.make_job(phantoms[item.phantom], item.nx, item.ny, item.nz, item.format,
                             item.mode, item.ss_log2, m, item.lut_set, item.skip_en));
      d.supervolume = item.supervolume;
      d.reload = item.reload;
      d.term_skip = item.term_skip;
      d.threshold = 12'($urandom_range(4095, 2048));
      d.gm_shift = 4'($urandom_range(12, 6));

      // Set a crop slab, random or one that leaves no sample
      if (item.crop != 0) begin
        d.crop = item.crop;
        if (item.crop_everything) begin
          d.crop_lo = '{16'sh1000, 16'sh1000, 16'sh1000};
          d.crop_hi = '{16'sh1100, 16'sh1100, 16'sh1100};
          if (item.crop == CROP_OUTSIDE) begin
            d.crop_lo = '{-16'sh0400, -16'sh0400, -16'sh0400};
            d.crop_hi = '{16'sh7000, 16'sh7000, 16'sh7000};
          end
        end else
          foreach (d.crop_lo[k]) begin
            d.crop_lo[k] = 16'($urandom_range(16 * d.n[k], 0)) - 16'sd16;
            d.crop_hi[k] = d.crop_lo[k] + 16'($urandom_range(16 * d.n[k], 0));
          end
      end

      // Set cut planes through the volume
      if (item.cut != 0) begin
        d.cut = item.cut;
        d.cut_a = 16'($urandom_range(16'h4000, 0)) - 16'sh2000;
        d.cut_b = 16'($urandom_range(16'h4000, 0)) - 16'sh2000;
        d.cut_c = 16'sh0800;
        d.cut_near = -(32'sd1 + 32'($urandom_range(20, 0))) <<< 18;
        d.cut_far = 32'($urandom_range(30, 1)) <<< 18;
      end

      if (item.reject != mvr_tb_job_item::REJ_NONE) regress_reject(d, item.reject);
      return d;
    endfunction

    // The fault that gives a rejection status bin, drawn where two checks give it
    function mvr_tb_job_item::reject_e regress_reject_for(string bin);
      case (bin)
        "rej_dims": return $urandom_range(1, 0) ? mvr_tb_job_item::REJ_DIMS : mvr_tb_job_item::REJ_IMG_DIMS;
        "rej_format": return mvr_tb_job_item::REJ_FORMAT;
        "rej_ss": return mvr_tb_job_item::REJ_SS;
        "rej_align": return mvr_tb_job_item::REJ_ALIGN;
        "rej_range": return $urandom_range(1, 0) ? mvr_tb_job_item::REJ_RANGE : mvr_tb_job_item::REJ_IMG_RANGE;
        "rej_view": return mvr_tb_job_item::REJ_VIEW;
        "rej_fit": return $urandom_range(1, 0) ? mvr_tb_job_item::REJ_FIT : mvr_tb_job_item::REJ_IMG_FIT;
        "rej_reserved": return mvr_tb_job_item::REJ_RESERVED;
        "rej_desc_err": return mvr_tb_job_item::REJ_DESC_ERR;
        "rej_overlap": return mvr_tb_job_item::REJ_OVERLAP;
        default: return mvr_tb_job_item::REJ_NONE;
      endcase
    endfunction

    // Break the descriptor for one reject status
    function void regress_reject(mvr_ref_desc d, mvr_tb_job_item::reject_e reject);
      mvr_ref_result check = new();
      case (reject)
        mvr_tb_job_item::REJ_RESERVED:
          if ($urandom_range(1, 0)) d.reserved0 = 2'b10;
          else d.reserved1 = 8'h01;
        mvr_tb_job_item::REJ_FORMAT:
          case ($urandom_range(3, 0))
            0: d.format = 2'd3;
            1: d.mode = 2'd3;
            2: d.crop = 2'd3;
            default: d.cut = 2'd3;
          endcase
        mvr_tb_job_item::REJ_SS: d.ss_log2 = 2'd3;
        mvr_tb_job_item::REJ_DIMS:
          if ($urandom_range(1, 0)) d.n[$urandom_range(2, 0)] = 0;
          else d.n[$urandom_range(2, 0)] = env.cfg.max_dim + 1;
        mvr_tb_job_item::REJ_ALIGN:
          case ($urandom_range(2, 0))
            0: d.vol_base += (d.format == FMT_U8) ? 16 : 64;
            1: d.bp_base += 8;
            default: d.img_pitch += 4;
          endcase
        mvr_tb_job_item::REJ_RANGE: d.vol_base = env.win_limit + 64'h1000;
        mvr_tb_job_item::REJ_VIEW:
          if ($urandom_range(1, 0)) d.m[2][1] = 32'sh0080_0000;
          else for (int c = 0; c < 4; c++) d.m[0][c] = d.m[1][c];
        mvr_tb_job_item::REJ_FIT: d.bp_size -= 16;
        mvr_tb_job_item::REJ_IMG_DIMS:
          if ($urandom_range(1, 0)) d.img_width = 0;
          else d.img_height = 0;
        mvr_tb_job_item::REJ_IMG_FIT: begin
          d.img_width = 16;
          d.img_pitch = 32;
        end
        mvr_tb_job_item::REJ_IMG_RANGE: d.img_base = env.win_limit + 64'h1000;
        mvr_tb_job_item::REJ_OVERLAP: d.img_base = d.bp_base;
        default: ;
      endcase

      // Give a job that the model rejects a LUT set that no other job loads, because the
      // scoreboard counts any read of a rejected job's LUT image against it
      check.desc = d;
      check.view = new();
      check.view.compute(d);
      env.model.check(check, reject == mvr_tb_job_item::REJ_DESC_ERR, 1);
      if (check.status == ST_OK) return;
      d.lut_set  = 8'hEE;
      d.lut_base = env.lut_image(8'hEE);
    endfunction

    // Plant the batch's error response in a brick or a LUT beat of the job
    function void regress_plant_error(mvr_ref_desc d);
      longint unsigned addr;
      if (regress_fault.target == mvr_tb_axi_error::ERR_LUT) begin
        addr = d.lut_base + 16 * $urandom_range(LUT_IMAGE_BYTES / 16 - 1, 0);
        env.mem.add_error(addr, 16, regress_fault.resp);
        $display("[%s] LUT beat at %h answers %0d", env.test_name, addr, regress_fault.resp);
        regress_note("LUT error response");
        return;
      end
      addr = d.brick_addr($urandom_range(d.bricks(0) - 1, 0), $urandom_range(d.bricks(1) - 1, 0),
                          $urandom_range(d.bricks(2) - 1, 0));
      if (regress_fault.whole_burst) env.mem.add_error(addr, d.brick_bytes(), regress_fault.resp, 1);
      else env.mem.add_error(addr + 16 * $urandom_range(d.brick_bytes() / 16 - 1, 0), 16,
                             regress_fault.resp);
      $display("[%s] brick at %h answers %0d%s", env.test_name, addr, regress_fault.resp,
               regress_fault.whole_burst ? " on every beat of its burst" : " on one beat");
      regress_note("voxel error response");
    endfunction

    // With the abort policy, a job that meets its error response is aborted
    function void regress_expect_abort();
      mvr_ref_result r = env.expected[$];
      if (r.status != ST_ERROR) return;
      r.allowed.delete();
      r.allowed.push_back(ST_ABORTED);
      if (r.desc.term_skip) r.allowed.push_back(ST_OK);
      r.status = ST_ABORTED;
    endfunction
