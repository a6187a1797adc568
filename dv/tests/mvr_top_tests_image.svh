// Warped image

    // Size the image around the warped base plane and move the translation so that the
    // plane lands a few pixels inside it
    function void frame_image(mvr_ref_desc d, int margin);
      mvr_ref_view view = new();
      real corner_x[4], corner_y[4];
      real lo_x, hi_x, lo_y, hi_y;
      real a00, a01, a10, a11, front_x, front_y;
      real origin_x, origin_y;

      // Map the base-plane corners with zero translation
      d.m[0][3] = 0;
      d.m[1][3] = 0;
      view.compute(d);
      a00 = d.m[0][view.perm[0]] / 65536.0;
      a01 = d.m[0][view.perm[1]] / 65536.0;
      a10 = d.m[1][view.perm[0]] / 65536.0;
      a11 = d.m[1][view.perm[1]] / 65536.0;
      front_x = d.m[0][view.perm[2]] / 65536.0 * view.z_front;
      front_y = d.m[1][view.perm[2]] / 65536.0 * view.z_front;
      origin_x = view.x0 / 268435456.0;
      origin_y = view.y0 / 268435456.0;
      foreach (corner_x[k]) begin
        real u = origin_x + ((k % 2) ? view.bw : 0);
        real v = origin_y + ((k / 2) ? view.bh : 0);
        corner_x[k] = a00 * u + a01 * v + front_x;
        corner_y[k] = a10 * u + a11 * v + front_y;
      end
      lo_x = corner_x[0];
      hi_x = corner_x[0];
      lo_y = corner_y[0];
      hi_y = corner_y[0];
      foreach (corner_x[k]) begin
        if (corner_x[k] < lo_x) lo_x = corner_x[k];
        if (corner_x[k] > hi_x) hi_x = corner_x[k];
        if (corner_y[k] < lo_y) lo_y = corner_y[k];
        if (corner_y[k] > hi_y) hi_y = corner_y[k];
      end

      // Shift by a fraction as well, so that the filter weights are not all zero
      d.m[0][3] = mvr_tb_views::fixed(margin - lo_x + 0.3125);
      d.m[1][3] = mvr_tb_views::fixed(margin - lo_y + 0.6875);
      d.img_width = int'($ceil(hi_x - lo_x)) + 2 * margin;
      d.img_height = int'($ceil(hi_y - lo_y)) + 2 * margin;
      d.img_pitch = (4 * d.img_width + 15) / 16 * 16 + 16;
      d.img_base = env.mem.alloc(d.img_pitch * d.img_height, 16);
      env.mem.fill_junk(d.img_base, d.img_pitch * d.img_height, env.seed + d.img_width);
    endfunction

    // Scale the rows that map to the image, so that one image pixel is not one ray
    function void zoom(ref int signed m[3][4], real factor);
      for (int r = 0; r < 2; r++)
        for (int c = 0; c < 3; c++) m[r][c] = int'(m[r][c] * factor);
    endfunction

    // Whole base planes inside their images, from the front and the back of each axis,
    // zoomed in and out and mirrored, so that every inverse entry, both translations and
    // z_front take part
    task image_views();
      real views[6][2] = '{
          '{30.0, 20.0},
          '{160.0, -25.0},
          '{-70.0, 35.0},
          '{100.0, 10.0},
          '{15.0, 75.0},
          '{200.0, -60.0}
      };
      real factors[6] = '{1.0, 1.75, 0.625, 1.3, 2.5, 0.8};
      int signed m[3][4];
      mvr_ref_desc d;

      foreach (views[i]) begin
        mvr_tb_views::oblique(views[i][0], views[i][1], m);
        zoom(m, factors[i]);
        if (i == 3) for (int c = 0; c < 3; c++) m[0][c] = -m[0][c];
        d = env.make_job(i % 2 ? "sphere" : "noise", 12 + i, 10, 9 - i % 3, 2'(i % 3),
                         MODE_COMPOSITE, i % 3, m);
        frame_image(d, 3);
        d.threshold = 12'hFFF;
        $display("[%s] view %0d: yaw %0.1f, pitch %0.1f, zoom %0.3f%s, image %0dx%0d",
                 env.test_name, i, views[i][0], views[i][1], factors[i],
                 (i == 3) ? ", mirrored" : "", d.img_width, d.img_height);
        env.submit(d);
      end

      // Views along every axis from the back, where z_front is the far slice
      for (int view_axis = 0; view_axis < 3; view_axis++) begin
        mvr_tb_views::diagonal(view_axis, -1, m);
        d = env.make_job("sphere", 11, 9, 10, FMT_U12, MODE_MIP, 1, m);
        frame_image(d, 2);
        $display("[%s] diagonal view about axis %0d from the back, image %0dx%0d", env.test_name,
                 view_axis, d.img_width, d.img_height);
        env.submit(d);
      end
      run_jobs();
    endtask
