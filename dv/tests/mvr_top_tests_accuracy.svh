// Accuracy phantoms

// Smooth tables for one phantom. The flat table lights regions without a gradient, the
// modulated one raises diffuse and specular light from zero with the gradient magnitude.
function bit [7:0] accuracy_lut(int unsigned opacity, bit modulate);
  mvr_tb_lut_image lut = new();
  bit [7:0] lut_set = 8'hC0 + 8'(2 * (opacity / 100) + modulate);

  if (!env.lut_base_of.exists(lut_set)) begin
    env.lut_base_of[lut_set] = env.mem.alloc(LUT_IMAGE_BYTES, 16);
    lut.smooth(opacity, 0, modulate);
    lut.write(env.mem, env.lut_base_of[lut_set]);
  end
  return lut_set;
endfunction

function mvr_ref_desc accuracy_job(string phantom, int unsigned nx, int unsigned ny,
                                   int unsigned nz, bit [1:0] format, int ss_log2, real yaw,
                                   real pitch, bit modulate);
  mvr_ref_desc  d = new();
  mvr_tb_volume vol = new(nx, ny, nz, format);
  int unsigned  span = nx + ny + nz;

  // Build the phantom
  case (phantom)
    "sphere": vol.sphere();
    "ramp":   vol.ramp();
    default:  vol.noise(nx * 7 + nz);
  endcase

  // Set the descriptor fields
  d.format = format;
  d.mode = MODE_COMPOSITE;
  d.ss_log2 = ss_log2;
  d.lut_set = accuracy_lut((phantom == "noise") ? 500 : 1400, modulate);
  d.threshold = 12'd4000;
  d.gm_shift = 4'd9;
  d.n = '{nx, ny, nz};
  d.win_lo = 16'd0;
  d.win_scale = 16'd1;
  d.win_shift = 5'd4;
  mvr_tb_views::oblique(yaw, pitch, d.m);
  d.ke = 700;
  d.kd = 3000;
  d.ks = 1500;
  d.spec = '{255, 240, 200};

  // Place the buffers
  d.vol_base = env.mem.alloc(vol.footprint_bytes(), 128);
  d.map_base = env.mem.alloc((vol.bricks(0) * vol.bricks(1) * vol.bricks(2) + 7) / 8, 16);
  d.lut_base = env.lut_base_of[d.lut_set];
  d.bp_pitch = (8 * 2 * span + 16 + 15) / 16 * 16;
  d.bp_size = d.bp_pitch * 2 * span;
  d.bp_base = env.mem.alloc(d.bp_size, 16);
  d.img_width = 2 * span;
  d.img_height = 2 * span;
  d.img_pitch = (4 * d.img_width + 15) / 16 * 16;
  d.img_base = env.mem.alloc(d.img_pitch * d.img_height, 16);

  // Write the volume, and junk where the base plane goes
  vol.write(env.mem, d.vol_base, nx + ny);
  vol.write_bitmap(env.mem, d.map_base, 16'h3000);
  env.mem.fill_junk(d.bp_base, d.bp_size, env.seed + span);
  return d;
endfunction

// Sphere, ramp and noise at SS 1 and 4 with both GM tables. Every job is checked bit-exact
// by the scoreboard, which then dumps its inputs and base plane for the float comparison.
task accuracy();
  string phantoms[3] = '{"sphere", "ramp", "noise"};
  int unsigned sizes[3][3] = '{'{30, 27, 22}, '{26, 21, 18}, '{20, 18, 15}};
  bit [1:0] formats[3] = '{FMT_U12, FMT_U16, FMT_U8};
  real views[3][2] = '{'{205.0, 25.0}, '{35.0, -30.0}, '{120.0, 50.0}};
  string tables[2] = '{"flat", "modulated"};
  string index_file;
  int fd;

  // Refuse to run without a dump folder
  if (env.dump_dir == "") begin
    env.fail("accuracy", "no +dump_dir given, so no base plane can be compared");
    return;
  end
  index_file = {env.dump_dir, "/cases.txt"};
  fd = $fopen(index_file, "w");
  if (fd == 0) begin
    env.fail("accuracy", $sformatf("cannot write %s", index_file));
    return;
  end

  // Submit every case and list its dump
  foreach (phantoms[p])
    foreach (tables[t])
      for (int ss_log2 = 0; ss_log2 <= 2; ss_log2 += 2) begin
        mvr_ref_desc d = accuracy_job(
            phantoms[p],
            sizes[p][0],
            sizes[p][1],
            sizes[p][2],
            formats[p],
            ss_log2,
            views[p][0],
            views[p][1],
            1'(t)
        );
        env.submit(d);
        $fwrite(fd, "%s_%04h %s %0d %s\n", env.test_name, d.job_id, phantoms[p], 1 << ss_log2,
                tables[t]);
      end
  $fclose(fd);
  $display("[%s] %0d cases listed in %s", env.test_name, env.jobs_submitted, index_file);
  run_jobs();
endtask
