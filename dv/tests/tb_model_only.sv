// Reference model on the phantoms

module tb_model_only;
  import mvr_pkg::*;
  import mvr_tb_pkg::*;
  import mvr_top_tests_pkg::*;

  string dump_dir;
  bit selfcheck_done;
  int selfcheck_failures;

  mvr_tb_selfcheck selfcheck (
      .done_o(selfcheck_done),
      .failures_o(selfcheck_failures)
  );
  int failures = 0;
  string trace_case = "";
  int trace_u = -1;
  int trace_v = -1;

  task automatic run_case(string name, string phantom, int unsigned nx, int unsigned ny,
                          int unsigned nz, bit [1:0] format, int ss_log2, bit [1:0] mode,
                          int view_kind, real yaw, real pitch, bit skip, bit modulate = 0);
    mvr_tb_mem mem = new();
    mvr_ref_model model = new();
    mvr_tb_volume vol = new(nx, ny, nz, format);
    mvr_tb_lut_image lut = new();
    mvr_ref_desc d = new();
    mvr_ref_result r;
    longint unsigned desc_addr;
    int t0;

    case (phantom)
      "sphere": vol.sphere();
      "ramp":   vol.ramp();
      default:  vol.noise(nx * 7 + nz);
    endcase
    lut.smooth((phantom == "noise") ? 500 : 1400, 0, modulate);

    // Lay out the job
    desc_addr = mem.alloc(DESC_BYTES);
    d.job_id = 16'h100 + nx;
    d.format = format;
    d.mode = mode;
    d.ss_log2 = ss_log2;
    d.skip_en = skip;
    d.lut_set = 8'd3;
    d.threshold = 12'd4000;
    d.gm_shift = 4'd9;
    d.n = '{nx, ny, nz};
    d.win_lo = 16'd0;
    d.win_scale = 16'd1;
    d.win_shift = 5'd4;
    d.vol_base = mem.alloc(vol.footprint_bytes(), 128);
    d.map_base = mem.alloc((vol.bricks(0) * vol.bricks(1) * vol.bricks(2) + 7) / 8, 16);
    d.lut_base = mem.alloc(LUT_IMAGE_BYTES, 16);
    case (view_kind)
      0: mvr_tb_views::oblique(yaw, pitch, d.m);
      1: mvr_tb_views::axis(int'(yaw), int'(pitch), d.m);
      default: mvr_tb_views::diagonal(int'(yaw), int'(pitch), d.m);
    endcase
    d.ke = 700;
    d.kd = 3000;
    d.ks = 1500;
    d.spec = '{255, 240, 200};
    d.bp_pitch = 16 * 2 * (nx + ny + nz);
    d.bp_size = d.bp_pitch * 2 * (nx + ny + nz);
    d.bp_base = mem.alloc(d.bp_size, 16);
    d.img_width = 64;
    d.img_height = 64;
    d.img_pitch = 256;
    d.img_base = mem.alloc(256 * 64, 16);
    vol.write(mem, d.vol_base, nx + ny);
    vol.write_bitmap(mem, d.map_base, 16'h3000);
    lut.write(mem, d.lut_base);
    d.write_to(mem, desc_addr);

    // Render and dump
    t0 = $time;
    r  = model.run_job(mem, desc_addr);
    if (name == trace_case) begin
      mvr_ref_render tracer = new();
      tracer.trace_u = trace_u;
      tracer.trace_v = trace_v;
      tracer.run(mem, r.desc, r.view, model.luts.current());
    end
    $display("case %s %0dx%0dx%0d SS %0d: status %s, base plane %0dx%0d, major %0d%s, crc %08x",
             name, nx, ny, nz, 1 << ss_log2, r.status.name(), r.bw, r.bh, r.view.major,
             r.view.dir_neg ? " reversed" : "", r.crc);
    if (r.status != ST_OK) begin
      $error("case %s: model status %s, expected ST_OK", name, r.status.name());
      failures++;
      return;
    end
    if (dump_dir != "") begin
      mvr_tb_env writer = new(name, 1, CFG_DEFAULT, null, null, null, null);
      writer.mem = mem;
      writer.dump_dir = dump_dir;
      writer.dump_case(name, r, 0);
      failures += writer.errors;
    end
  endtask

  // Run every top-level test against its own predictions
  task automatic run_loopback();
    string names[] = '{
        "smoke",
        "views",
        "dims",
        "modes",
        "supersample",
        "crop_all",
        "reject",
        "lut_sets",
        "random",
        "skip_footprint",
        "skip_errors"
    };
    foreach (names[i]) begin
      automatic mvr_tb_env env = new(names[i], 5 + i, CFG_DEFAULT, null, null, null, null);
      automatic mvr_top_tests tests = new(env);
      env.loopback = 1;
      tests.run(names[i]);
      if (!env.passed() || env.jobs_checked != env.jobs_submitted || env.jobs_checked == 0) begin
        $error("loopback %s: %0d errors, %0d of %0d jobs checked", names[i], env.errors,
               env.jobs_checked, env.jobs_submitted);
        failures++;
      end
      $display("loopback %s: %0d jobs predicted and checked", names[i], env.jobs_checked);
    end
  endtask

  // Accuracy phantoms of top/accuracy, with the flat and the modulated GM table
  string accuracy_phantoms[3] = '{"sphere", "ramp", "noise"};
  int unsigned accuracy_sizes[3][3] = '{'{30, 27, 22}, '{26, 21, 18}, '{20, 18, 15}};
  bit [1:0] accuracy_formats[3] = '{FMT_U12, FMT_U16, FMT_U8};
  real accuracy_views[3][2] = '{'{205.0, 25.0}, '{35.0, -30.0}, '{120.0, 50.0}};

  function automatic string accuracy_name(int phantom, int modulate, int ss_log2);
    string suffix = modulate ? "_mod" : "";
    return $sformatf("%s%s_ss%0d", accuracy_phantoms[phantom], suffix, 1 << ss_log2);
  endfunction

  // List the accuracy cases for the float comparison
  task automatic list_cases();
    int fd;
    if (dump_dir == "") return;
    fd = $fopen({dump_dir, "/cases.txt"}, "w");
    if (fd == 0) begin
      $error("cannot write %s/cases.txt", dump_dir);
      failures++;
      return;
    end
    foreach (accuracy_phantoms[p]) begin
      for (int modulate = 0; modulate < 2; modulate++) begin
        for (int ss_log2 = 0; ss_log2 <= 2; ss_log2 += 2) begin
          string name = accuracy_name(p, modulate, ss_log2);
          string gm_table = modulate ? "modulated" : "flat";
          $fwrite(fd, "%s %s %0d %s\n", name, accuracy_phantoms[p], 1 << ss_log2, gm_table);
        end
      end
    end
    $fclose(fd);
  endtask

  // Stop a hung run
  initial begin
    repeat (200_000) @(posedge selfcheck.clk);
    $fatal(1, "watchdog: run did not finish in 200000 cycles");
  end

  initial begin
    if (!$value$plusargs("dump_dir=%s", dump_dir)) dump_dir = "";
    void'($value$plusargs("trace_case=%s", trace_case));
    void'($value$plusargs("trace_u=%d", trace_u));
    void'($value$plusargs("trace_v=%d", trace_v));
    $display("reference model run%s", (dump_dir == "") ? "" : {", dumps in ", dump_dir});
    list_cases();
    foreach (accuracy_phantoms[p]) begin
      for (int modulate = 0; modulate < 2; modulate++) begin
        for (int ss_log2 = 0; ss_log2 <= 2; ss_log2 += 2) begin
          run_case(accuracy_name(p, modulate, ss_log2), accuracy_phantoms[p], accuracy_sizes[p][0],
                   accuracy_sizes[p][1], accuracy_sizes[p][2], accuracy_formats[p], ss_log2,
                   MODE_COMPOSITE, 0, accuracy_views[p][0], accuracy_views[p][1], 0, 1'(modulate));
        end
      end
    end
    run_case("sphere_mip", "sphere", 22, 19, 17, FMT_U12, 1, MODE_MIP, 0, 160.0, 10.0, 1);
    run_case("sphere_skip", "sphere", 25, 21, 19, FMT_U12, 0, MODE_COMPOSITE, 2, 1, -1, 1);
    run_loopback();
    wait (selfcheck_done);
    failures += selfcheck_failures;
    if (failures != 0) $fatal(1, "%0d failures", failures);
    $display("TEST PASSED");
    $finish;
  end
endmodule
