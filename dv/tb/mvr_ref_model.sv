// Job-level reference model

class mvr_ref_result;
  mvr_ref_desc desc;
  mvr_ref_view view;
  int unsigned slot;
  bit first_beat_error;
  status_e status;
  // Every status the specification allows when checks overlap or are loosely defined
  status_e allowed[$];
  bit lut_loaded;
  bit poison_used;
  int unsigned poisoned_bricks;
  // Bricks with an error response, bricks that a taken footprint meets, and poison from
  // the LUT set alone, for flag bit 1 once the job's brick reads are known
  bit brick_poison[];
  bit brick_met[];
  bit lut_poison_used;
  bit [31:0] crc;
  int unsigned bw;
  int unsigned bh;
  bit [63:0] pixel[];
  mvr_ref_warp warp;
  // The checks before the view setup passed, so a fit or range rejection gives BW and BH
  bit after_setup;

  // Scoreboard expectations beyond the status: the base plane is not defined after an
  // uncorrectable on-chip error, and a job that meets a flipped bit must count it
  bit image_defined = 1;
  // A double-bit flip in the job's record queue entry can hit its start cycle
  bit cycles_undefined = 0;
  bit need_corrected;
  bit need_uncorrected;
  bit allow_corrected;
  // Flag bit 1 is not defined after an uncorrectable error in an on-chip RAM, because the
  // model does not know which samples read the word
  bit loose_poison_flag;

  function bit allows(status_e value);
    foreach (allowed[i]) if (allowed[i] == value) return 1;
    return 0;
  endfunction

  function string allowed_text();
    string text = "";
    foreach (allowed[i])
      text = {text, (i == 0) ? "" : "/",
              allowed[i].name() != "" ? allowed[i].name() : $sformatf("status %02h", allowed[i])};
    return text;
  endfunction
endclass

class mvr_ref_model;
  mvr_ref_lut_state luts;
  int unsigned max_dim;
  int unsigned ring_rows;
  longint unsigned win_base;
  longint unsigned win_limit;

  // Rings, for the overlap check
  longint unsigned ring_base;
  int unsigned ring_size = 1;
  longint unsigned rec_base;

  function new(int unsigned max_dim_value = MAX_DIM_MAX);
    luts = new();
    max_dim = max_dim_value;
    ring_rows = 2 * max_dim_value;
    win_base = 0;
    win_limit = 64'd1 << AXI_ADDR_W;
  endfunction

  function void reset();
    luts.reset();
  endfunction

  static function bit in_range(longint unsigned base, longint unsigned bytes, longint unsigned lo,
                               longint unsigned hi);
    return base >= lo && base + bytes <= hi && base + bytes >= base;
  endfunction

  // [a, a + n) and [b, b + m) share a byte; touching ranges do not
  static function bit overlaps(longint unsigned a, longint unsigned n, longint unsigned b,
                               longint unsigned m);
    return a < b + m && b < a + n;
  endfunction

  // Overlap of the image and the base-plane buffer with every other region of the job and
  // with both rings
  function bit overlap_fault(mvr_ref_desc d);
    longint unsigned base[$], bytes[$];
    longint unsigned image_bytes = d.img_pitch * d.img_height;
    base = '{d.vol_base, d.lut_base, ring_base, rec_base};
    bytes = '{d.volume_bytes(), LUT_IMAGE_BYTES, longint'(ring_size) * DESC_BYTES,
              longint'(ring_size) * REC_BYTES};
    if (d.skip_en) begin
      base.push_back(d.map_base);
      bytes.push_back(d.bitmap_region_bytes());
    end
    if (overlaps(d.img_base, image_bytes, d.bp_base, d.bp_size)) return 1;
    foreach (base[i]) begin
      if (overlaps(d.img_base, image_bytes, base[i], bytes[i])) return 1;
      if (overlaps(d.bp_base, d.bp_size, base[i], bytes[i])) return 1;
    end
    return 0;
  endfunction

  // Tile starts along an axis of n cells or steps whose first tile ends at first, then n
  function void tile_cuts(int n, int first, ref int cuts[$]);
    cuts.delete();
    cuts.push_back(0);
    for (int c = first; c < n; c += max_dim) cuts.push_back(c);
    cuts.push_back(n);
  endfunction

  // Most rows v_first .. v_last of any pair of a y tile and a z tile, in full or short tiles.
  // Short tiles cut the y tiles 4 cells earlier when Ny exceeds MAX_DIM, and move the z cuts
  // 4 steps toward the front slice when the front z tile would hold MAX_DIM steps and is not
  // the only one.
  function int ring_rows_needed(mvr_ref_view v, bit short_tiles);
    longint signed half = 64'sd1 << (POS_FRAC - 1);
    int y_cuts[$], z_cuts[$];
    int y_first, z_front;
    int widest = 0;
    y_first = (short_tiles && v.p[1] > max_dim) ? max_dim - 4 : max_dim;
    z_front = v.dir_neg ? (v.p[2] - 1) % max_dim + 1 : ((v.p[2] < max_dim) ? v.p[2] : max_dim);
    if (short_tiles && v.p[2] > max_dim && z_front == max_dim) z_front = max_dim - 4;
    tile_cuts(v.p[1], y_first, y_cuts);
    tile_cuts(v.p[2], z_front, z_cuts);
    for (int tz = 0; tz + 1 < z_cuts.size(); tz++) begin
      int m_lo, m_hi;
      longint signed fy_lo, fy_hi, fy_min, fy_max;
      m_lo = (z_cuts[tz] > 0) ? v.ss * z_cuts[tz] + v.ss / 2 : 0;
      m_hi = (z_cuts[tz+1] < v.p[2]) ? v.ss * z_cuts[tz+1] + v.ss / 2 - 1 : v.planes() - 1;
      fy_lo = v.y0 + v.shear_offset(v.sy, m_lo);
      fy_hi = v.y0 + v.shear_offset(v.sy, m_hi);
      fy_min = (fy_lo < fy_hi) ? fy_lo : fy_hi;
      fy_max = (fy_lo < fy_hi) ? fy_hi : fy_lo;
      for (int ty = 0; ty + 1 < y_cuts.size(); ty++) begin
        longint signed y_lo, y_hi, v_first, v_last;
        y_lo = (ty == 0) ? -half : longint'(y_cuts[ty]) <<< POS_FRAC;
        y_hi = (y_cuts[ty+1] == v.p[1]) ? (longint'(v.p[1]) <<< POS_FRAC) - half :
            longint'(y_cuts[ty+1]) <<< POS_FRAC;
        v_first = -((fy_max - y_lo) >>> POS_FRAC);
        v_last = -((fy_min - y_hi) >>> POS_FRAC) - 1;
        if (v_last - v_first + 1 > widest) widest = int'(v_last - v_first + 1);
      end
    end
    return widest;
  endfunction

  // Full tiles fit when every pair of a y tile and a z tile fits its rows in the ring. A
  // supervolume job whose full tiles do not fit is cut into short tiles, and a job whose
  // short tiles do not fit either is rejected with ST_REJ_FIT.
  function bit tiles_fit(mvr_ref_view v, bit short_tiles);
    return ring_rows_needed(v, short_tiles) <= int'(ring_rows);
  endfunction

  function bit full_tiles_fit(mvr_ref_view v);
    return tiles_fit(v, 1'b0);
  endfunction

  static function void note(ref status_e list[$], input status_e value);
    foreach (list[i]) if (list[i] == value) return;
    list.push_back(value);
  endfunction

  // Run every check in the order of the specification. The first definite fault gives the
  // status, and looser readings only allow a code.
  function void check(mvr_ref_result r, bit desc_error, bit loads_lut);
    mvr_ref_desc d = r.desc;
    mvr_ref_view v = r.view;
    status_e definite[$];
    status_e possible[$];
    int unsigned dim_max = d.supervolume ? 2048 : max_dim;
    longint unsigned bp_used;
    bit view_fault = 0;

    if (desc_error) note(definite, ST_REJ_DESC_ERR);
    if (d.reserved0 != 0 || d.reserved1 != 0) note(definite, ST_REJ_RESERVED);
    if (d.mode == 2'd3 || d.crop == 2'd3 || d.cut == 2'd3) begin
      note(definite, ST_REJ_RESERVED);
      note(possible, ST_REJ_FORMAT);
    end
    if (d.format == 2'd3) note(definite, ST_REJ_FORMAT);
    if (d.ss_log2 == 2'd3) note(definite, ST_REJ_SS);
    for (int k = 0; k < 3; k++) if (d.n[k] < 1 || d.n[k] > dim_max) note(definite, ST_REJ_DIMS);

    if (d.vol_base % ((d.format == FMT_U8) ? 64 : 128) != 0 || d.map_base % 16 != 0 ||
        d.lut_base % 16 != 0 || d.bp_base % 16 != 0 || d.bp_pitch % 16 != 0 ||
        d.img_base % 16 != 0 || d.img_pitch % 16 != 0)
      note(definite, ST_REJ_ALIGN);

    // Address window
    if (!in_range(d.vol_base, d.volume_bytes(), win_base, win_limit)) note(definite, ST_REJ_RANGE);
    if (!in_range(d.map_base, d.bitmap_region_bytes(), win_base, win_limit)) begin
      if (d.skip_en) note(definite, ST_REJ_RANGE);
      else note(possible, ST_REJ_RANGE);
    end
    if (!in_range(d.lut_base, LUT_IMAGE_BYTES, win_base, win_limit)) begin
      if (loads_lut) note(definite, ST_REJ_RANGE);
      else note(possible, ST_REJ_RANGE);
    end
    if (!in_range(d.bp_base, d.bp_size, win_base, win_limit)) note(possible, ST_REJ_RANGE);

    // View setup, the inverse warp included
    for (int r = 0; r < 3; r++)
    for (int c = 0; c < 3; c++)
    if (d.m[r][c] >= (1 << 23) || d.m[r][c] < -(1 << 23)) view_fault = 1;
    if (v.valid && !v.warp_fits) view_fault = 1;
    if (view_fault || !v.valid) note(definite, ST_REJ_VIEW);
    r.warp = new();
    r.warp.setup(d, v);

    // Checks 1 to 8, with the regions of check 7 as listed
    r.after_setup = definite.size() == 0 && v.valid && !view_fault &&
        in_range(d.vol_base, d.volume_bytes(), win_base, win_limit) &&
        (!d.skip_en || in_range(d.map_base, d.bitmap_region_bytes(), win_base, win_limit)) &&
        in_range(d.lut_base, LUT_IMAGE_BYTES, win_base, win_limit) &&
        in_range(d.bp_base, d.bp_size, win_base, win_limit);

    // Fit of the base plane and image
    if (v.valid && !view_fault) begin
      bp_used = d.bp_pitch * (v.bh - 1) + 8 * v.bw;
      if (!in_range(d.bp_base, bp_used, win_base, win_limit)) note(definite, ST_REJ_RANGE);
      if (d.bp_pitch < 8 * v.bw || bp_used > d.bp_size) note(definite, ST_REJ_FIT);
      if (d.bp_pitch * v.bh > d.bp_size) note(possible, ST_REJ_FIT);
      if (d.supervolume && !tiles_fit(v, 1'b0) && !tiles_fit(v, 1'b1)) note(definite, ST_REJ_FIT);
    end
    if (d.img_width == 0 || d.img_height == 0) note(definite, ST_REJ_DIMS);
    if (d.img_pitch < 4 * d.img_width) note(definite, ST_REJ_FIT);
    if (!in_range(d.img_base, d.img_pitch * d.img_height, win_base, win_limit))
      note(definite, ST_REJ_RANGE);

    // Overlap, checked last
    if (overlap_fault(d)) note(definite, STATUS_REJ_OVERLAP);

    r.allowed.delete();
    if (definite.size() == 0) begin
      r.status = ST_OK;
      r.allowed.push_back(ST_OK);
    end else begin
      r.status = definite[0];
      r.allowed.push_back(definite[0]);
    end
    foreach (possible[i]) note(r.allowed, possible[i]);
  endfunction

  // Predict one job read from a ring slot
  function mvr_ref_result run_job(mvr_tb_mem mem, longint unsigned desc_addr,
                                  int unsigned slot = 0);
    mvr_ref_result r = new();
    bit desc_error;
    bit loads;

    r.slot = slot;
    r.desc = new();
    r.desc.read_from(mem, desc_addr);
    desc_error = mem.error_for(desc_addr, DESC_BYTES) != 2'b00;
    r.first_beat_error = mem.beat_error(desc_addr, DESC_BYTES, desc_addr) != 2'b00;
    r.view = new();
    r.view.compute(r.desc);
    loads = r.desc.reload || !((luts.bank[0].valid && luts.bank[0].tag == r.desc.lut_set) ||
                               (luts.bank[1].valid && luts.bank[1].tag == r.desc.lut_set));
    check(r, desc_error, loads);
    if (r.status != ST_OK) begin
      r.crc = 0;
      r.bw  = 0;
      r.bh  = 0;
      return r;
    end

    r.lut_loaded = luts.select(mem, r.desc.lut_set, r.desc.reload, r.desc.lut_base);
    render_job(mem, r);
    return r;
  endfunction

  // Render a checked job and take its status from the poisoned data
  function void render_job(mvr_tb_mem mem, mvr_ref_result r);
    mvr_ref_render render = new();
    render.run(mem, r.desc, r.view, luts.current());
    r.bw = r.view.bw;
    r.bh = r.view.bh;
    r.pixel = render.pixel;
    r.crc = render.crc();
    r.poison_used = render.poison_used;
    r.poisoned_bricks = render.poisoned_bricks;
    r.brick_poison = render.brick_poison;
    r.brick_met = render.brick_met;
    r.lut_poison_used = render.lut_poison_used;
    if (r.warp == null) begin
      r.warp = new();
      r.warp.setup(r.desc, r.view);
    end
    r.warp.run(r.pixel, r.bw, r.bh, r.desc.img_width, r.desc.img_height);
    r.status = (render.poisoned_bricks != 0 || luts.current().poisoned ||
                output_error(mem, r)) ? ST_ERROR : ST_OK;
    r.allowed.delete();
    r.allowed.push_back(r.status);

    // Opacity skipping may drop the read of a poisoned brick, and its error with it
    if (r.desc.term_skip && r.status == ST_ERROR && !luts.current().poisoned)
      r.allowed.push_back(ST_OK);
  endfunction

  // Take flag bit 1 from the bricks that the job read. A brick is poisoned only by the
  // response to its own read, and with term_skip opacity skipping and the early strip
  // stop leave out the reads of some bricks that a taken footprint meets.
  function void poison_from_reads(mvr_ref_result r, bit fetched[]);
    r.poison_used = r.lut_poison_used;
    r.poisoned_bricks = 0;
    foreach (r.brick_poison[b])
    if (r.brick_poison[b] && b < fetched.size() && fetched[b]) begin
      r.poisoned_bricks++;
      if (r.brick_met[b]) r.poison_used = 1;
    end
  endfunction

  // True when an error response meets the job's base-plane writes and read-backs or its
  // image writes, each of which makes the job ST_ERROR ahead of ST_INTEGRITY
  function bit output_error(mvr_tb_mem mem, mvr_ref_result r);
    mvr_ref_desc d = r.desc;
    longint unsigned bp_row = 16 * ((r.view.bw + 1) / 2);
    longint unsigned image_row = (4 * d.img_width + 15) / 16 * 16;
    for (int v = 0; v < r.view.bh; v++)
    if (mem.error_for(d.bp_base + v * d.bp_pitch, bp_row) != 2'b00) return 1;
    for (int j = 0; j < d.img_height; j++)
    if (mem.write_error_for(d.img_base + j * d.img_pitch, image_row) != 2'b00) return 1;
    return 0;
  endfunction

  // Predict the last submitted job again after its LUT load, from the error windows the
  // memory holds now. A test uses it once the beats that erred are known.
  function void redo_load(mvr_tb_mem mem, mvr_ref_result r);
    luts.current().load(mem, r.desc.lut_base, r.desc.lut_set);
    render_job(mem, r);
  endfunction

  // Predict a byte flipped in the base plane after its write and before its read-back.
  // A flip inside the read-back beats breaks the signature, and a flip inside a pixel
  // also enters the CRC.
  function void flip_base_plane(mvr_ref_result r, longint unsigned addr, byte unsigned mask);
    longint unsigned offset = addr - r.desc.bp_base;
    longint unsigned row = offset / r.desc.bp_pitch;
    longint unsigned column = offset % r.desc.bp_pitch;
    byte unsigned bytes[$];
    if (addr < r.desc.bp_base || row >= r.bh || column >= 16 * ((r.bw + 1) / 2)) return;
    if (column < 8 * r.bw) begin
      r.pixel[row*r.bw+column/8][8*(column%8)+:8] ^= mask;
      foreach (r.pixel[i]) for (int b = 0; b < 8; b++) bytes.push_back(r.pixel[i][8*b+:8]);
      r.crc = mvr_ref_crc::update(0, bytes);
    end
    if (r.status == ST_OK) begin
      r.status = ST_INTEGRITY;
      r.allowed.delete();
      r.allowed.push_back(r.status);
    end
  endfunction
endclass
