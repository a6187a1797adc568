// Supervolume tests near 45 degrees

    task super45_tests(string name);
      if (env.loopback) begin
        env.fail(name, "supervolume tests need the design, not the loopback");
        return;
      end

      // Hold every partial-result read until the base-plane writes before it are answered
      env.shr.order_read_id = 3;
      env.shr.order_write_id = 2;
      smooth_lut(8'h31, 320);
      case (name)
        "super_45_ss2": super_45(1);
        "super_45_ss4": super_45(2);
        "super_45_near": super_45_near();
        "super_fit_edge": super_fit_edge();
        default: env.fail("setup", $sformatf("unknown test %s", name));
      endcase
      if (env.shr.order_violations != 0)
        env.fail(name, $sformatf("%0d partial-result reads overtook a base-plane write response",
                                 env.shr.order_violations));
    endtask

    // Submit a job whose full tiles fit the accumulator ring or not, as the job expects
    function void super_45_submit(mvr_ref_desc d, bit short_tiles);
      mvr_ref_view view = new();
      bit fits;
      view.compute(d);
      fits = env.model.full_tiles_fit(view);
      $display("[%s] job %04h: sx %0d, sy %0d, SS %0d, %s, %s tiles", env.test_name, d.job_id,
               view.sx, view.sy, view.ss, view.dir_neg ? "dz < 0" : "dz > 0",
               fits ? "full" : "short");
      if (fits == short_tiles)
        env.fail("tiling", $sformatf("job %04h: full tiles %s the ring, expected otherwise",
                                     d.job_id, fits ? "fit" : "overflow"));
      super_submit(d);
    endfunction

    // View of diagonal(1, sign), seen from the back when reversed
    function void diagonal_y(int sign, bit reversed, output int signed m[3][4]);
      mvr_tb_views::diagonal(1, sign, m);
      if (reversed) for (int c = 0; c < 3; c++) m[2][c] = -m[2][c];
    endfunction

    // Exactly 45 degrees in y with both signs and both directions, three y and z tiles
    // (two for the 40-row volumes). At SS 2 a view with sy = +1 and dz > 0 always fits full
    // tiles, at SS 4 none of these does.
    task super_45(int ss_log2);
      int signed m[3][4];
      bit ss4 = ss_log2 == 2;
      diagonal_y(1, 0, m);
      super_45_submit(super_job("sphere", 12, 66, 64, FMT_U12, MODE_COMPOSITE, ss_log2, m), ss4);
      diagonal_y(-1, 0, m);
      super_45_submit(super_job("noise", 12, ss4 ? 40 : 66, 64, FMT_U12, MODE_MIP, ss_log2, m,
                                8'h01), 1);
      diagonal_y(1, 1, m);
      super_45_submit(super_job("sphere", 12, 66, 64, FMT_U16, MODE_COMPOSITE, ss_log2, m), 1);
      diagonal_y(-1, 1, m);
      super_45_submit(super_job(ss4 ? "sphere" : "ramp", 12, 40, ss4 ? 64 : 70, FMT_U12,
                                ss4 ? MODE_MIP : MODE_COMPOSITE, ss_log2, m,
                                ss4 ? 8'h01 : 8'h31), ss4);
      super_run();
    endtask

    // Views whose |sy| lies within 1/MAX_DIM of 1, with and without a shear in x
    task super_45_near();
      int signed m[3][4];
      mvr_tb_views::oblique(0.0, 44.5, m);
      super_45_submit(super_job("sphere", 12, 66, 64, FMT_U12, MODE_COMPOSITE, 2, m), 1);
      mvr_tb_views::oblique(0.0, -44.5, m);
      super_45_submit(super_job("noise", 12, 66, 64, FMT_U12, MODE_MIP, 2, m, 8'h01), 1);
      mvr_tb_views::oblique(10.0, 44.3, m);
      super_45_submit(super_job("sphere", 12, 66, 64, FMT_U12, MODE_COMPOSITE, 1, m), 1);
      super_45_submit(super_job("ramp", 12, 40, 64, FMT_U8, MODE_MIP, 2, m, 8'h01), 1);
      super_run();
    endtask

    // Submit a job whose short tiles need the given number of ring rows, and expect it to be
    // rejected exactly when they do not fit the ring
    function void super_fit_submit(mvr_ref_desc d, int rows);
      mvr_ref_view view = new();
      int full_rows, short_rows;
      bit refused;
      view.compute(d);
      full_rows = env.model.ring_rows_needed(view, 1'b0);
      short_rows = env.model.ring_rows_needed(view, 1'b1);
      $display("[%s] job %04h: full tiles need %0d ring rows, short tiles %0d, ring of %0d",
               env.test_name, d.job_id, full_rows, short_rows, env.model.ring_rows);
      if (short_rows != rows)
        env.fail("fit edge", $sformatf("job %04h: short tiles need %0d ring rows, expected %0d",
                                       d.job_id, short_rows, rows));
      super_submit(d);
      refused = full_rows > int'(env.model.ring_rows) && short_rows > int'(env.model.ring_rows);
      $display("[%s] job %04h: model predicts %s", env.test_name, d.job_id,
               env.expected[$].status.name());
      if (refused != (env.expected[$].status == ST_REJ_FIT))
        env.fail("fit edge", $sformatf("job %04h: model predicts %s", d.job_id,
                                       env.expected[$].status.name()));
    endfunction

    // Jobs at exactly 45 degrees whose short tiles need 2 * MAX_DIM - 1 and 2 * MAX_DIM ring
    // rows. With the specified ring every job renders. A build that defines
    // MVR_TEST_RING_ROWS gives the traversal's fit check a smaller ring, and the second job
    // must then be rejected with ST_REJ_FIT between two jobs that render.
    task super_fit_edge();
      int signed m[3][4];
      int dim = env.cfg.max_dim;
`ifdef MVR_TEST_RING_ROWS
      env.model.ring_rows = `MVR_TEST_RING_ROWS;
`endif
      diagonal_y(1, 1, m);
      super_fit_submit(super_job("sphere", 12, 60, 33, FMT_U12, MODE_COMPOSITE, 2, m),
                       2 * dim - 1);
      super_fit_submit(super_job("ramp", 12, 61, 33, FMT_U12, MODE_MIP, 2, m, 8'h01), 2 * dim);
      diagonal_y(-1, 1, m);
      super_fit_submit(super_job("noise", 12, 60, 34, FMT_U16, MODE_COMPOSITE, 2, m),
                       2 * dim - 1);
      super_run();
    endtask

