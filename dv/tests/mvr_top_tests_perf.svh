// Frame rate, scrubbing and stage overlap

    // Cycle of the first descriptor read
    function longint unsigned first_descriptor_read();
      foreach (env.shr.ar_log_id[i]) if (env.shr.ar_log_id[i] == 0) return env.shr.ar_log_cycle[i];
      return 0;
    endfunction

    // One oblique view of a 256-cube 12-bit phantom against the 40-cycle full-ready memory
    // The image has the base plane's size, as in top/throughput.
    task frame_256();
      int signed m[3][4];
      mvr_ref_desc first, d;
      mvr_ref_result r;
      longint unsigned start_cycle, render_end, record_end, samples;
      real render_fps, frame_fps;

      env.set_throughput();
      mvr_tb_views::oblique(25.0, -30.0, m);
      $display("[%s] building the 256-cube volume", env.test_name);
      first = env.make_job("sphere", 256, 256, 256, FMT_U12, MODE_COMPOSITE, 0, m, 8'h70, 0, 0);
      d = on_view(first, m);
      d.skip_en = 0;
      d.term_skip = 0;
      d.threshold = 12'hFFF;
      $display("[%s] predicting the frame", env.test_name);
      env.submit(d);
      $display("[%s] memory image holds %0d MB", env.test_name, env.mem.bytes_held() >> 20);
      r = env.expected[$];
      samples = longint'(1 << d.ss_log2) * d.n[0] * d.n[1] * d.n[2];
      env.doorbell();
      env.wait_and_check(2000);
      if (env.loopback) return;

      // First descriptor read to the base plane's last write and to the record
      start_cycle = first_descriptor_read();
      render_end = env.shr.last_write_response(d.bp_base, d.bp_size);
      record_end = env.shr.last_write_response(env.rec_base + REC_BYTES * r.slot, REC_BYTES);
      if (start_cycle == 0 || render_end <= start_cycle || record_end < render_end) begin
        env.fail("frame_256", $sformatf(
                 "no measurement, start %0d, base plane %0d, record %0d", start_cycle, render_end,
                 record_end));
        return;
      end
      render_fps = 96.0e6 / real'(render_end - start_cycle);
      frame_fps  = 96.0e6 / real'(record_end - start_cycle);
      $display("[%s] %0d samples, base plane %0dx%0d, image %0dx%0d", env.test_name, samples,
               r.bw, r.bh, d.img_width, d.img_height);
      $display("[%s] base plane written in %0d cycles: %0.2f%% of 8 samples per cycle, %0.1f frames per second at 96 MHz",
               env.test_name, render_end - start_cycle,
               100.0 * samples / (8.0 * (render_end - start_cycle)), render_fps);
      $display("[%s] record written in %0d cycles: %0.1f frames per second at 96 MHz",
               env.test_name, record_end - start_cycle, frame_fps);

      // Judge the render, since the next job renders while this one warps
      if (render_fps < 38.0)
        env.fail("frame_256", $sformatf(
                 "%0.1f frames per second is below the 38 required", render_fps));
    endtask

    // Five 128-cube jobs back to back, each with a 256x256 image
    // The render stage must never wait on the warp stage.
    task render_warp();
      real views[5][2] = '{
          '{25.0, -30.0},
          '{-35.0, 20.0},
          '{3.0, 30.0},
          '{120.0, -15.0},
          '{-150.0, 40.0}
      };
      int signed m[3][4];
      mvr_ref_desc first, d;
      longint unsigned waits;

      env.set_throughput();
      mvr_tb_views::oblique(views[0][0], views[0][1], m);
      first = env.make_job("sphere", 128, 128, 128, FMT_U12, MODE_COMPOSITE, 0, m, 8'h70, 0, 0);
      foreach (views[i]) begin
        mvr_tb_views::oblique(views[i][0], views[i][1], m);
        d = on_view(first, m);
        d.skip_en = 0;
        d.term_skip = 0;
        d.threshold = 12'hFFF;
        d.img_width = 256;
        d.img_height = 256;
        d.img_pitch = 4 * 256;
        d.img_base = env.mem.alloc(d.img_pitch * d.img_height, 16);
        env.submit(d);
      end
      env.doorbell();
      env.wait_and_check(2000);
      if (env.loopback) return;

      waits = mvr_tb_stage_count::render_held + mvr_tb_stage_count::render_blocked;
      $display("[%s] render stage busy %0d cycles, warp stage busy %0d cycles over 5 jobs",
               env.test_name, mvr_tb_stage_count::render_busy, mvr_tb_stage_count::warp_busy);
      $display("[%s] render stage waited on the warp stage for %0d cycles (%0d holding a finished job, %0d of them with the next job loaded, %0d with a job barred by buffer overlap)",
               env.test_name, waits, mvr_tb_stage_count::render_held,
               mvr_tb_stage_count::render_held_next, mvr_tb_stage_count::render_blocked);
      if (waits != 0)
        env.fail("render_warp", $sformatf(
                 "render stage waited on the warp stage for %0d cycles", waits));
    endtask
