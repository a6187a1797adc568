// Top-level environment and scoreboard

class mvr_tb_env;
  string test_name;
  int unsigned seed;
  cfg_t cfg;
  mvr_tb_mem mem;
  mvr_ref_model model;
  mvr_tb_axi_sub vox[2];
  mvr_tb_axi_sub shr;
  mvr_tb_apb_host host;
  virtual mvr_tb_ctrl_if ctrl;
  mvr_tb_flipper flipper;

  longint unsigned ring_base;
  int unsigned ring_size;
  longint unsigned rec_base;
  longint unsigned win_base;
  longint unsigned win_limit;
  int unsigned head;
  int unsigned jobs_submitted;
  int unsigned jobs_checked;
  int unsigned next_job_id;
  int errors;

  // Base planes read back from memory go here for the float comparison, when set
  string dump_dir;

  // Write the predicted results into memory instead of running the design, to check the
  // tests and the scoreboard on their own
  bit loopback;

  mvr_ref_result expected[$];
  longint unsigned lut_base_of[int];

  // Bytes after each image row, by job ID, as they were before the job
  byte unsigned image_gap[int][$];

  // Records of the last checked jobs, for tests that look at counts and flags
  record_t last_record;
  record_t records[$];

  // Brick reads of the jobs that render, in ring order, and the job each port is in
  mvr_tb_fetch_job fetch_jobs[$];
  mvr_tb_fetch_job fetch_of[int];
  int fetch_current[2] = '{0, 0};

  // Regression coverage, sampled with every record when a test sets it
  mvr_tb_regress_cov regress_cov;

  // Job coverage, sampled by the scoreboard
  int previous_major = -1;
  bit previous_dir_neg;
  covergroup job_cg with function sample (
      bit [1:0] format,
      bit [1:0] mode,
      bit [1:0] ss_log2,
      int major,
      bit dir_neg,
      int sx_sign,
      int sy_sign,
      int flip,
      int dim_x,
      int dim_y,
      int dim_z,
      int outcome
  );
    cp_format: coverpoint format {bins u8 = {FMT_U8}; bins u12 = {FMT_U12}; bins u16 = {FMT_U16};}
    cp_mode: coverpoint mode {
      bins composite = {MODE_COMPOSITE}; bins mip = {MODE_MIP}; bins minip = {MODE_MINIP};
    }
    cp_ss: coverpoint ss_log2 {bins ss1 = {0}; bins ss2 = {1}; bins ss4 = {2};}
    cp_major: coverpoint major {bins x = {0}; bins y = {1}; bins z = {2};}
    cp_direction: coverpoint dir_neg {bins forward = {0}; bins reversed = {1};}
    cp_sx: coverpoint sx_sign {bins negative = {-1}; bins zero = {0}; bins positive = {1};}
    cp_sy: coverpoint sy_sign {bins negative = {-1}; bins zero = {0}; bins positive = {1};}
    cp_flip: coverpoint flip {bins same = {0}; bins direction = {1}; bins axis = {2};}
    cp_dim_x: coverpoint dim_x {
      bins one = {0}; bins thin = {1}; bins partial = {2}; bins whole = {3};
    }
    cp_dim_y: coverpoint dim_y {
      bins one = {0}; bins thin = {1}; bins partial = {2}; bins whole = {3};
    }
    cp_dim_z: coverpoint dim_z {
      bins one = {0}; bins thin = {1}; bins partial = {2}; bins whole = {3};
    }
    cp_outcome: coverpoint outcome {
      bins ok = {0}; bins error = {1}; bins aborted = {2}; bins rejected = {3};
    }
    x_format_mode: cross cp_format, cp_mode;
    x_major_direction: cross cp_major, cp_direction;
  endgroup

  function new(string name, int unsigned seed_value, cfg_t cfg_value, virtual mvr_tb_axi_if vox0_if,
               virtual mvr_tb_axi_if vox1_if, virtual mvr_tb_axi_if shr_if,
               virtual mvr_tb_apb_if apb_if, virtual mvr_tb_ctrl_if ctrl_if = null);
    job_cg = new();
    ctrl = ctrl_if;
    test_name = name;
    seed = seed_value;
    cfg = cfg_value;
    mem = new();
    model = new(cfg.max_dim);
    loopback = 0;
    dump_dir = "";
    vox[0] = new("vox0", vox0_if, mem, seed + 1);
    vox[1] = new("vox1", vox1_if, mem, seed + 2);
    shr = new("shared", shr_if, mem, seed + 3);
    vox[0].write_allowed = 0;
    vox[1].write_allowed = 0;
    shr.mark_read_id = 0;
    shr.mark_write_id = 7;
    host = new(apb_if);
    ring_size = 64;
    ring_base = 64'h0010_0000;
    rec_base = 64'h0011_0000;
    win_base = 64'h0008_0000;
    win_limit = 64'h4000_0000;
    model.win_base = win_base;
    model.win_limit = win_limit;
    model.ring_base = ring_base;
    model.ring_size = ring_size;
    model.rec_base = rec_base;
    head = 0;
    errors = 0;
  endfunction

  function void set_throughput();
    vox[0].set_throughput();
    vox[1].set_throughput();
    shr.set_throughput();
  endfunction

  task start();
    fork
      vox[0].run();
      vox[1].run();
      shr.run();
    join_none
  endtask

  function void fail(string job, string text);
    errors++;
    $error("%s seed %0d %s: %s", test_name, seed, job, text);
  endfunction

  // Program the ring, records and window, then enable
  task configure();
    if (loopback) return;
    host.write_ok(REG_RING_BASE_LO, 32'(ring_base));
    host.write_ok(REG_RING_BASE_HI, 32'(ring_base >> 32));
    host.write_ok(REG_RING_SIZE, ring_size);
    host.write_ok(REG_REC_BASE_LO, 32'(rec_base));
    host.write_ok(REG_REC_BASE_HI, 32'(rec_base >> 32));
    host.write_ok(REG_WIN_BASE_LO, 32'(win_base));
    host.write_ok(REG_WIN_BASE_HI, 32'(win_base >> 32));
    host.write_ok(REG_WIN_LIMIT_LO, 32'(win_limit));
    host.write_ok(REG_WIN_LIMIT_HI, 32'(win_limit >> 32));
    host.write_ok(REG_IRQ_ENABLE, 32'h1FF);
    host.write_ok(REG_CTRL, 32'h1);
  endtask

  // Place a descriptor in the next ring slot and predict its outcome
  function void submit(mvr_ref_desc desc);
    longint unsigned slot_addr = ring_base + DESC_BYTES * head;
    mvr_ref_result   r;

    // Number jobs here, so that jobs built before they are submitted still differ
    desc.job_id = 16'h0100 + next_job_id;
    next_job_id++;
    desc.write_to(mem, slot_addr);
    mem.fill_junk(rec_base + REC_BYTES * head, REC_BYTES, head + 99);
    r = model.run_job(mem, slot_addr, head);
    keep_image_gap(r);
    expected.push_back(r);
    // Tiled jobs are checked per subvolume strip, in the tiles the check stage chooses
    if (!is_rejection(r.status) && r.view.valid) begin
      mvr_tb_fetch_job tracker = new(r.desc, r.view, cfg.strip_w, mem, cfg.max_dim,
                                     r.desc.supervolume && !model.full_tiles_fit(r.view));
      fetch_jobs.push_back(tracker);
      fetch_of[r.desc.job_id] = tracker;
    end
    $display("[%s] job %04h in slot %0d: expect %s, base plane %0dx%0d, crc %08h", test_name,
             desc.job_id, head, r.allowed_text(), r.bw, r.bh, r.crc);
    head = (head + 1) % ring_size;
    jobs_submitted++;
  endfunction

  task doorbell();
    if (loopback) return;
    host.write_ok(REG_RING_HEAD, head);
  endtask

  // Wait until RING_TAIL reaches the head, then check every finished job in order
  task wait_and_check(int unsigned poll_cycles = 200);
    bit [31:0] tail;
    if (loopback) begin
      foreach (expected[i]) write_prediction(expected[i]);
      while (expected.size() != 0) check_job(expected.pop_front());
      return;
    end
    for (int poll = 1; 1; poll++) begin
      repeat (poll_cycles) @(posedge host.vif.clk_i);
      host.read_ok(REG_RING_TAIL, tail);
      if (tail == head) break;
      if (poll % 16 == 0) check_fetches();
      if (poll % (100_000 / poll_cycles) == 0)
        $display(
            "[%s] waiting for records: tail %0d, head %0d, %0d voxel beats read",
            test_name,
            tail,
            head,
            vox[0].beats_read + vox[1].beats_read
        );
    end
    check_fetches();
    while (expected.size() != 0) check_job(expected.pop_front());
  endtask

  // Place one voxel read in its job: the port's current job, or a later one once the
  // current job cannot hold it. Jobs render one after another, so a port never goes back.
  function void place_fetch(int port, longint unsigned addr);
    int owner = -1;
    string text;
    for (int k = fetch_current[port]; k < fetch_jobs.size(); k++)
    if (fetch_jobs[k].holds(addr) && fetch_jobs[k].fits(port, addr)) begin
      owner = k;
      break;
    end
    if (owner < 0)
      for (int k = fetch_current[port]; k < fetch_jobs.size(); k++)
      if (fetch_jobs[k].holds(addr)) begin
        owner = k;
        break;
      end
    if (owner < 0) return;
    fetch_current[port] = owner;
    text = fetch_jobs[owner].take(port, addr);
    if (text != "" && fetch_jobs[owner].violations <= 4) fail(fetch_jobs[owner].label, text);
  endfunction

  // Take the voxel reads seen so far into the fetch scoreboard
  function void check_fetches();
    if (loopback) return;
    foreach (vox[p])
    while (vox[p].fetch_log.size() != 0) place_fetch(p, vox[p].fetch_log.pop_front());
  endfunction

  function void write_prediction(mvr_ref_result r);
    record_t rec = '0;
    rec.job_id = r.desc.job_id;
    rec.status = r.allowed[0];
    if (rec.status == ST_REJ_DESC_ERR && r.first_beat_error) rec.job_id = 0;
    if (!is_rejection(rec.status)) begin
      rec.corrected   = r.need_corrected ? 1 : 0;
      rec.uncorrected = (r.need_uncorrected || rec.status == ST_ERROR) ? 1 : 0;
    end
    if (is_sized_rejection(rec.status, r)) begin
      rec.bp_width  = 16'(r.view.bw);
      rec.bp_height = 16'(r.view.bh);
    end
    if (rec.status == ST_OK || rec.status == ST_ERROR) begin
      rec.flags = {6'h0, r.poison_used, r.lut_loaded};
      rec.crc = r.crc;
      rec.bp_width = 16'(r.bw);
      rec.bp_height = 16'(r.bh);
      rec.cycles = 1;
      for (int v = 0; v < r.bh; v++)
      for (int u = 0; u < r.bw; u++)
      mem.wr(r.desc.bp_base + v * r.desc.bp_pitch + 8 * u, r.pixel[v*r.bw+u], 8);
      for (int j = 0; j < int'(r.warp.height); j++)
      for (int i = 0; i < int'(r.warp.width); i++)
      mem.wr(r.desc.img_base + j * r.desc.img_pitch + 4 * i, r.warp.pixel[j*r.warp.width+i], 4);
    end
    for (int i = 0; i < REC_BYTES; i++) mem.wr8(rec_base + REC_BYTES * r.slot + i, rec[8*i+:8]);
  endfunction

  // The cycle count runs from the descriptor's read address handshake to the first cycle
  // of the record's write address, both seen at the shared port. Each slot is read and
  // written once per pass, so the oldest mark of its addresses belongs to this job.
  function void check_cycle_count(mvr_ref_result r, record_t rec, string job);
    longint unsigned desc_addr = ring_base + DESC_BYTES * r.slot;
    longint unsigned rec_addr = rec_base + REC_BYTES * r.slot;
    longint unsigned read_at, write_at;
    longint unsigned marks[$];
    if (loopback) return;
    if (!shr.read_marks.exists(desc_addr) || shr.read_marks[desc_addr].size() == 0) begin
      fail(job, $sformatf("no descriptor read address handshake at %010h", desc_addr));
      return;
    end
    if (!shr.write_marks.exists(rec_addr) || shr.write_marks[rec_addr].size() == 0) begin
      fail(job, $sformatf("no record write address at %010h", rec_addr));
      return;
    end
    // Pop the oldest marks through a copy, because the coverage build cannot pop a queue
    // held in an associative array in place
    marks = shr.read_marks[desc_addr];
    read_at = marks.pop_front();
    shr.read_marks[desc_addr] = marks;
    marks = shr.write_marks[rec_addr];
    write_at = marks.pop_front();
    shr.write_marks[rec_addr] = marks;
    if (r.cycles_undefined) begin
      $display("[%s] job %04h cycle count not checked, its record queue entry was read uncorrectable",
               test_name, r.desc.job_id);
      return;
    end
    if (rec.cycles != write_at - read_at)
      fail(job, $sformatf(
           "record cycles expected %0d (descriptor read address handshake in cycle %0d, record write address valid from cycle %0d), actual %0d",
           write_at - read_at, read_at, write_at, rec.cycles));
  endfunction

  function bit [255:0] read_record(int unsigned slot);
    bit [255:0] bits;
    for (int i = 0; i < REC_BYTES; i++) bits[8*i+:8] = mem.rd8(rec_base + REC_BYTES * slot + i);
    return bits;
  endfunction

  static function bit is_rejection(status_e status);
    return status >= ST_REJ_DIMS;
  endfunction

  // Fit and range rejections after the view setup give the base-plane size
  static function bit is_sized_rejection(status_e status, mvr_ref_result r);
    return (status == ST_REJ_FIT || status == ST_REJ_RANGE) && r.after_setup;
  endfunction

  static function int dim_class(int unsigned n);
    if (n == 1) return 0;
    if (n < 4) return 1;
    return (n % 4 == 0) ? 3 : 2;
  endfunction

  static function int sign_of(longint signed value);
    return (value > 0) ? 1 : ((value < 0) ? -1 : 0);
  endfunction

  // Sample the job's coverage from its descriptor, view and outcome
  function void sample_coverage(mvr_ref_result r, status_e status);
    int outcome;
    int flip = 0;
    if (is_rejection(status)) outcome = 3;
    else if (status == ST_ABORTED || status == ST_WATCHDOG) outcome = 2;
    else if (status == ST_OK) outcome = 0;
    else outcome = 1;
    if (r.view != null && r.view.valid && !is_rejection(status)) begin
      if (previous_major >= 0) begin
        if (r.view.major != previous_major) flip = 2;
        else if (r.view.dir_neg != previous_dir_neg) flip = 1;
      end
      job_cg.sample(r.desc.format, r.desc.mode, r.desc.ss_log2, r.view.major, r.view.dir_neg,
                    sign_of(r.view.sx), sign_of(r.view.sy), flip, dim_class(r.desc.n[0]), dim_class(
                    r.desc.n[1]), dim_class(r.desc.n[2]), outcome);
      previous_major   = r.view.major;
      previous_dir_neg = r.view.dir_neg;
    end
  endfunction

  // Coverpoint figures are printed where the simulator gives them. A Verilator build keeps
  // them in its coverage database instead
  function void report_coverage();
`ifdef VERILATOR
    $display("[%s] coverage: see the coverage database", test_name);
`else
    $display(
        "[%s] coverage: jobs %0.1f%% (format %0.1f, mode %0.1f, SS %0.1f, major %0.1f, direction %0.1f, sx %0.1f, sy %0.1f, flip %0.1f, dims %0.1f/%0.1f/%0.1f, outcome %0.1f)",
        test_name, job_cg.get_coverage(), job_cg.cp_format.get_coverage(),
        job_cg.cp_mode.get_coverage(), job_cg.cp_ss.get_coverage(), job_cg.cp_major.get_coverage(),
        job_cg.cp_direction.get_coverage(), job_cg.cp_sx.get_coverage(),
        job_cg.cp_sy.get_coverage(), job_cg.cp_flip.get_coverage(), job_cg.cp_dim_x.get_coverage(),
        job_cg.cp_dim_y.get_coverage(), job_cg.cp_dim_z.get_coverage(),
        job_cg.cp_outcome.get_coverage());
`endif
  endfunction

  function void check_job(mvr_ref_result r);
    record_t rec;
    string job = $sformatf("job %04h", r.desc.job_id);
    bit [15:0] job_id = r.desc.job_id;
    bit [7:0] flags;
    rec = record_t'(read_record(r.slot));
    last_record = rec;
    records.push_back(rec);
    jobs_checked++;
    sample_coverage(r, rec.status);
    if (regress_cov != null) regress_cov.sample(r, rec.status);

    // Record fields every job has
    if (r.status == ST_REJ_DESC_ERR && r.first_beat_error) job_id = 0;
    if (rec.job_id != job_id)
      fail(job, $sformatf("record job_id expected %04h, actual %04h", job_id, rec.job_id));
    if (!r.allows(rec.status))
      fail(job, $sformatf("record status expected %s, actual %02h", r.allowed_text(), rec.status));
    if (rec.reserved != 0)
      fail(job, $sformatf("record word 7 expected 0, actual %08h", rec.reserved));
    check_cycle_count(r, rec, job);
    if (rec.corrected != 0 && !r.allow_corrected && !r.need_corrected)
      fail(job, $sformatf("record corrected expected 0, actual %0d", rec.corrected));
    if (r.need_corrected && rec.corrected == 0)
      fail(job, "record corrected expected nonzero, actual 0");
    if (rec.status == ST_OK && rec.uncorrected != 0)
      fail(job, $sformatf("record uncorrected expected 0, actual %0d", rec.uncorrected));
    if ((r.need_uncorrected || rec.status == ST_ERROR) && rec.uncorrected == 0)
      fail(job, "record uncorrected expected nonzero, actual 0");

    // Rejected jobs: nothing counted, nothing fetched
    if (is_rejection(rec.status) || is_rejection(r.status)) begin
      if (rec.crc != 0)
        fail(job, $sformatf("record crc of a rejected job expected 0, actual %08h", rec.crc));
      if (rec.uncorrected != 0 || rec.corrected != 0 || rec.flags != 0)
        fail(job, $sformatf(
             "rejected job expected zero counts and flags, actual %0d, %0d, %02h",
             rec.corrected,
             rec.uncorrected,
             rec.flags
             ));
      if (is_sized_rejection(rec.status, r) ?
              rec.bp_width != r.view.bw || rec.bp_height != r.view.bh :
              rec.bp_width != 0 || rec.bp_height != 0)
        fail(job, $sformatf(
             "rejected job's base plane expected %0dx%0d, actual %0dx%0d",
             is_sized_rejection(rec.status, r) ? r.view.bw : 0,
             is_sized_rejection(rec.status, r) ? r.view.bh : 0,
             rec.bp_width,
             rec.bp_height
             ));
      check_not_fetched(r, job);
      return;
    end

    // Aborted jobs: no CRC, the base plane is left partly written
    if (rec.status == ST_ABORTED || rec.status == ST_WATCHDOG) begin
      if (rec.crc != 0)
        fail(job, $sformatf("record crc of an aborted job expected 0, actual %08h", rec.crc));
      $display("[%s] job %04h checked: %s, uncorrected %0d", test_name, r.desc.job_id,
               rec.status.name(), rec.uncorrected);
      return;
    end

    if (rec.bp_width != r.bw || rec.bp_height != r.bh)
      fail(job, $sformatf(
           "record base plane expected %0dx%0d, actual %0dx%0d",
           r.bw,
           r.bh,
           rec.bp_width,
           rec.bp_height
           ));
    if (rec.cycles == 0) fail(job, "record cycle count expected nonzero, actual 0");

    // Flags, also where only the base plane is not defined. With term_skip, flag bit 1
    // follows the bricks that the job read.
    if (r.desc.term_skip && !loopback && fetch_of.exists(r.desc.job_id))
      model.poison_from_reads(r, fetch_of[r.desc.job_id].fetched);
    flags = {6'h0, r.poison_used, r.lut_loaded};
    if (r.loose_poison_flag && rec.status == ST_ERROR) flags[1] = rec.flags[1];
    if (rec.flags != flags)
      fail(job, $sformatf("record flags expected %02h, actual %02h", flags, rec.flags));
    if (!r.image_defined) begin
      $display("[%s] job %04h checked: %s, corrected %0d, uncorrected %0d, base plane not defined",
               test_name, r.desc.job_id, rec.status.name(), rec.corrected, rec.uncorrected);
      return;
    end
    if (rec.crc != r.crc)
      fail(job, $sformatf("record crc expected %08h, actual %08h", r.crc, rec.crc));

    check_image(r, rec, job);

    // Base plane, first wrong pixel
    for (int v = 0; v < r.bh; v++)
    for (int u = 0; u < r.bw; u++) begin
      bit [63:0] actual = mem.rd(r.desc.bp_base + v * r.desc.bp_pitch + 8 * u, 8);
      if (actual != r.pixel[v*r.bw+u]) begin
        fail(job, $sformatf(
             "pixel (u %0d, v %0d) expected %016h, actual %016h", u, v, r.pixel[v*r.bw+u], actual));
        return;
      end
    end
    if (dump_dir != "") dump_case($sformatf("%s_%04h", test_name, r.desc.job_id), r, 1);
    if (!loopback && fetch_of.exists(r.desc.job_id))
      $display("[%s] job %04h fetch: %s", test_name, r.desc.job_id,
               fetch_of[r.desc.job_id].summary());
    $display("[%s] job %04h checked: %s, %0dx%0d pixels, crc %08h, %0d cycles, corrected %0d",
             test_name, r.desc.job_id, rec.status.name(), r.bw, r.bh, rec.crc, rec.cycles,
             rec.corrected);
  endfunction

  // Keep the bytes beyond 4 * width of every image row. A job whose image an earlier
  // unchecked job can write keeps none, because those bytes may change before it runs.
  function void keep_image_gap(mvr_ref_result r);
    mvr_ref_desc d = r.desc;
    longint unsigned image_bytes = d.img_pitch * d.img_height;
    byte unsigned gap[$];
    if (is_rejection(r.status)) return;
    foreach (expected[k]) begin
      mvr_ref_desc earlier = expected[k].desc;
      if (is_rejection(expected[k].status)) continue;
      if (mvr_ref_model::overlaps(d.img_base, image_bytes, earlier.bp_base, earlier.bp_size) ||
          mvr_ref_model::overlaps(d.img_base, image_bytes, earlier.img_base,
                         earlier.img_pitch * earlier.img_height))
        return;
    end
    for (longint unsigned row = 0; row < d.img_height; row++)
    for (longint unsigned column = 4 * d.img_width; column < d.img_pitch; column++)
    gap.push_back(mem.rd8(d.img_base + row * d.img_pitch + column));
    image_gap[d.job_id] = gap;
  endfunction

  // Why a job's image is left open, or "" when the model defines it
  function string image_skip_reason(mvr_ref_result r, record_t rec);
    longint unsigned image_bytes = r.desc.img_pitch * r.desc.img_height;
    if (rec.status == ST_ERROR) return "an error in the job leaves it undefined";
    if (rec.status == ST_INTEGRITY) return "its base plane was changed in memory";
    if (rec.status != ST_OK) return $sformatf("status %02h", rec.status);
    if (r.warp == null || r.warp.pixel.size() == 0) return "the model has no image";

    // Later jobs that write over this image
    foreach (expected[k]) begin
      mvr_ref_desc later = expected[k].desc;
      if (is_rejection(expected[k].status)) continue;
      if (mvr_ref_model::overlaps(r.desc.img_base, image_bytes, later.bp_base, later.bp_size) ||
          mvr_ref_model::overlaps(r.desc.img_base, image_bytes, later.img_base,
                         later.img_pitch * later.img_height))
        return $sformatf("job %04h writes over it", later.job_id);
    end
    return "";
  endfunction

  static function string rgba_text(bit [31:0] pixel);
    return $sformatf("%02h %02h %02h %02h", pixel[7:0], pixel[15:8], pixel[23:16], pixel[31:24]);
  endfunction

  // Image, first wrong pixel and the count of wrong ones
  function void check_image(mvr_ref_result r, record_t rec, string job);
    mvr_ref_warp warp = r.warp;
    string reason = image_skip_reason(r, rec);
    int unsigned wrong = 0;
    int unsigned lit = 0;
    int first_x, first_y;
    bit [31:0] first_expected, first_actual;

    if (reason != "") begin
      $display("[%s] job %04h image not checked: %s", test_name, r.desc.job_id, reason);
      image_gap.delete(r.desc.job_id);
      return;
    end

    for (int j = 0; j < int'(warp.height); j++)
    for (int i = 0; i < int'(warp.width); i++) begin
      bit [31:0] actual = 32'(mem.rd(r.desc.img_base + j * r.desc.img_pitch + 4 * i, 4));
      if (warp.pixel[j*warp.width+i] != 0) lit++;
      if (actual != warp.pixel[j*warp.width+i]) begin
        if (wrong == 0) begin
          first_x = i;
          first_y = j;
          first_expected = warp.pixel[j*warp.width+i];
          first_actual = actual;
        end
        wrong++;
      end
    end

    // Bytes beyond the row, which the job must not write
    if (image_gap.exists(r.desc.job_id)) begin
      int unsigned index = 0;
      int unsigned changed = 0;
      string first_change;
      for (longint unsigned row = 0; row < r.desc.img_height; row++)
      for (longint unsigned column = 4 * r.desc.img_width; column < r.desc.img_pitch; column++) begin
        byte unsigned actual = mem.rd8(r.desc.img_base + row * r.desc.img_pitch + column);
        if (actual != image_gap[r.desc.job_id][index]) begin
          if (changed == 0)
            first_change = $sformatf(
                "image row %0d byte %0d beyond the row written, expected %02h, actual %02h",
                row, column, image_gap[r.desc.job_id][index], actual);
          changed++;
        end
        index++;
      end
      if (changed != 0)
        fail(job, $sformatf("%s, %0d of %0d bytes changed", first_change, changed, index));
      image_gap.delete(r.desc.job_id);
    end

    if (wrong != 0)
      fail(job, $sformatf(
           "image pixel (x %0d, y %0d) expected RGBA %s, actual %s, %0d of %0d pixels wrong",
           first_x,
           first_y,
           rgba_text(first_expected),
           rgba_text(first_actual),
           wrong,
           warp.width * warp.height
           ));
    else
      $display(
          "[%s] job %04h image checked: %0dx%0d pixels, %0d not zero, inverse %0d %0d %0d %0d, offset %0d %0d",
          test_name, r.desc.job_id, warp.width, warp.height, lit, warp.i00, warp.i01, warp.i10,
          warp.i11, warp.tx, warp.ty);
  endfunction

  // Reset the design and the memory system together, then set the registers up again.
  // Jobs in flight are forgotten, since a reset abandons them.
  task reset_dut(int unsigned hold_cycles = 4, bit reconfigure = 1);
    if (loopback || ctrl == null) return;
    #2 ctrl.rst_n = 0;
    repeat (hold_cycles) @(posedge ctrl.clk_i);
    @(negedge ctrl.clk_i) ctrl.rst_n <= 1;
    check_fetches();
    fetch_jobs.delete();
    fetch_current = '{0, 0};
    jobs_submitted -= expected.size();
    expected.delete();
    model.reset();
    head = 0;
    if (reconfigure) begin
      @(posedge ctrl.clk_i);
      configure();
    end
  endtask

  // Write a job's inputs and a base plane (read back from memory, or predicted)
  function void dump_case(string name, mvr_ref_result r, bit from_memory);
    int fd;
    longint unsigned bases[3];
    longint unsigned sizes[3];
    fd = $fopen({dump_dir, "/", name, ".hex"}, "w");
    if (fd == 0) begin
      fail(name, $sformatf("cannot write %s/%s.hex", dump_dir, name));
      return;
    end
    $fwrite(fd, "desc");
    foreach (r.desc.w[i]) $fwrite(fd, " %08x", r.desc.w[i]);
    $fwrite(fd, "\n");
    bases = '{r.desc.vol_base, r.desc.map_base, r.desc.lut_base};
    sizes = '{r.desc.volume_bytes(), (r.desc.bitmap_bytes() + 15) / 16 * 16, LUT_IMAGE_BYTES};
    foreach (bases[k]) begin
      $fwrite(fd, "region %010x %0d\n", bases[k], sizes[k]);
      for (longint unsigned a = 0; a < sizes[k]; a += 16) begin
        for (int b = 0; b < 16; b++) $fwrite(fd, "%02x", mem.rd8(bases[k] + a + b));
        $fwrite(fd, "\n");
      end
    end
    $fwrite(fd, "bp %0d %0d\n", r.bw, r.bh);
    for (int v = 0; v < r.bh; v++)
    for (int u = 0; u < r.bw; u++)
    $fwrite(
        fd,
        "%016x\n",
        from_memory ? mem.rd(
            r.desc.bp_base + v * r.desc.bp_pitch + 8 * u, 8
        ) : r.pixel[v*r.bw+u]
    );
    $fclose(fd);
  endfunction

  // A rejected job fetches nothing but its descriptor
  function void check_not_fetched(mvr_ref_result r, string job);
    mvr_ref_desc d = r.desc;
    for (int p = 0; p < 2; p++) begin
      if (vox[p].read_touched(d.vol_base, d.volume_bytes()))
        fail(job, $sformatf("rejected job read its volume on voxel port %0d", p));
      if (vox[p].read_touched(d.map_base, d.bitmap_bytes()))
        fail(job, $sformatf("rejected job read its bitmap on voxel port %0d", p));
    end
    if (shr.read_touched(d.lut_base, LUT_IMAGE_BYTES)) fail(job, "rejected job read its LUT image");
    $display("[%s] job %04h rejected as %s, no volume, bitmap or LUT request", test_name, d.job_id,
             r.allowed_text());
  endfunction

  // Build a job around a phantom; jobs naming one LUT set share its image
  function mvr_ref_desc make_job(string phantom, int unsigned nx, int unsigned ny, int unsigned nz,
                                 bit [1:0] format, bit [1:0] mode, int ss_log2, int signed m[3][4],
                                 bit [7:0] lut_set = 1, bit skip = 0, bit fill_base_plane = 1);
    mvr_ref_desc  d = new();
    mvr_tb_volume vol = new(nx, ny, nz, format);
    int unsigned  span = nx + ny + nz;
    case (phantom)
      "sphere": vol.sphere();
      "ramp":   vol.ramp();
      "point": begin
        vol.constant(0);
        vol.point(nx / 3, ny / 2, nz - 1, 16'hFFF0);
      end
      "bright": begin
        vol.constant(0);
        vol.point(nx / 3, ny / 2, nz / 2, 16'hFFF0);
      end
      default:  vol.noise(seed ^ (nx * 131 + ny * 17 + nz));
    endcase
    d.job_id = 16'(jobs_submitted + 16'h0100);
    d.format = format;
    d.mode = mode;
    d.ss_log2 = ss_log2;
    d.skip_en = skip;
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
    d.vol_base = mem.alloc(vol.footprint_bytes(), 128);
    d.map_base = mem.alloc((vol.bricks(0) * vol.bricks(1) * vol.bricks(2) + 7) / 8, 16);
    d.bp_pitch = (8 * 2 * span + 16 + 15) / 16 * 16;
    d.bp_size = d.bp_pitch * 2 * span;
    d.bp_base = mem.alloc(d.bp_size, 16);
    d.img_width = 2 * span;
    d.img_height = 2 * span;
    d.img_pitch = (4 * d.img_width + 15) / 16 * 16;
    d.img_base = mem.alloc(d.img_pitch * d.img_height, 16);
    d.lut_base = lut_image(lut_set);
    vol.write(mem, d.vol_base, seed + nx);
    vol.write_bitmap(mem, d.map_base, 16'h2000);
    if (fill_base_plane) mem.fill_junk(d.bp_base, d.bp_size, seed + 5);
    mem.fill_junk(d.img_base, d.img_pitch * d.img_height, seed + 6);
    return d;
  endfunction

  function longint unsigned lut_image(bit [7:0] lut_set);
    mvr_tb_lut_image lut = new();
    if (lut_base_of.exists(lut_set)) return lut_base_of[lut_set];
    lut_base_of[lut_set] = mem.alloc(LUT_IMAGE_BYTES, 16);
    lut.random(seed * 7 + lut_set);
    lut.write(mem, lut_base_of[lut_set]);
    return lut_base_of[lut_set];
  endfunction

  // Write a fresh table in place, as a host editing a loaded set does
  function void edit_lut(bit [7:0] lut_set, int unsigned variant);
    mvr_tb_lut_image lut = new();
    lut.random(seed * 7 + lut_set + 1000 * variant);
    lut.write(mem, lut_image(lut_set));
  endfunction

  // Traffic so far, for a run that stops early
  function void report_progress();
    $display("[%s] %0d jobs submitted, %0d checked, %0d waiting", test_name, jobs_submitted,
             jobs_checked, expected.size());
    foreach (vox[p])
    $display(
        "[%s] %s: %0d reads, %0d beats read",
        test_name,
        vox[p].name,
        vox[p].ar_log_addr.size(),
        vox[p].beats_read
    );
    $display("[%s] %s: %0d reads, %0d writes, %0d beats read, %0d beats written", test_name,
             shr.name, shr.ar_log_addr.size(), shr.aw_log_addr.size(), shr.beats_read,
             shr.beats_written);
  endfunction

  function bit passed();
    return errors == 0 && vox[0].errors == 0 && vox[1].errors == 0 && shr.errors == 0 &&
        host.errors == 0;
  endfunction
endclass
