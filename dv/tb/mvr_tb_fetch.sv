// Voxel fetch scoreboard

// Brick reads of one job, checked against the strips whose footprints reach each brick.
// The memory sees no strip boundaries, so every read is placed in the earliest strip that
// can hold it: not before the port's last strip, after the brick's last strip, and in a
// strip whose footprint window meets the brick. A read with no such strip is a brick read
// twice within one strip, or read by a strip that never reaches it. A tiled job walks its
// strips once per subvolume, so there each subvolume strip is a pass of its own, limited
// to the bricks of its tile and apron.
class mvr_tb_fetch_job;
  mvr_ref_desc desc;
  mvr_ref_view view;
  string label;
  int strip_w;
  int strips;
  int unsigned brick_count[3];
  int unsigned brick_row;

  // Strips reaching each brick, [strip][x brick][z brick] in permuted axes
  bit meets[];
  bit empty[];

  // Bricks read at least once by the job
  bit fetched[];

  // Passes in walk order: the strips of a plain job, or the subvolume strips of a tiled
  // one with their brick boxes in permuted axes. Placement counts in passes.
  int passes;
  int pass_strip[];
  int box_lo[][3];
  int box_hi[][3];
  int last_strip[];
  int port_strip[2];

  int unsigned reads;
  int unsigned refetches;
  int unsigned violations;
  int unsigned strip_reads[];
  string first_violation;

  function new(mvr_ref_desc job, mvr_ref_view setup, int strip_width, mvr_tb_mem mem,
               int max_dim = 0, bit short_tiles = 0);
    int total;
    desc = job;
    view = setup;
    label = $sformatf("job %04h", job.job_id);
    strip_w = strip_width;
    strips = (view.bw + strip_w - 1) / strip_w;
    for (int k = 0; k < 3; k++) brick_count[k] = desc.bricks(k);
    brick_row = desc.bricks_x_padded();
    total = brick_count[0] * brick_count[1] * brick_count[2];
    empty = new[total];
    fetched = new[total];
    last_strip = new[total];
    foreach (last_strip[i]) last_strip[i] = -1;
    port_strip = '{0, 0};
    for (int b = 0; b < total; b++) begin
      byte unsigned bits = mem.rd8(desc.map_base + b / 8);
      empty[b] = desc.skip_en && !bits[b%8];
    end
    build_windows();
    if (desc.supervolume && max_dim > 0) build_subvolume_passes(max_dim, short_tiles);
    else build_plain_passes();
    strip_reads = new[passes];
  endfunction

  function void add_pass(int strip, int lo[3], int hi[3]);
    passes++;
    pass_strip = new[passes](pass_strip);
    box_lo = new[passes](box_lo);
    box_hi = new[passes](box_hi);
    pass_strip[passes-1] = strip;
    box_lo[passes-1] = lo;
    box_hi[passes-1] = hi;
  endfunction

  // One pass per strip over the whole volume
  function void build_plain_passes();
    int lo[3] = '{0, 0, 0};
    int hi[3];
    for (int k = 0; k < 3; k++) hi[k] = brick_count[view.perm[k]] - 1;
    passes = 0;
    for (int s = 0; s < strips; s++) add_pass(s, lo, hi);
  endfunction

  static function longint signed ceil_q28(longint signed value);
    return -((-value) >>> POS_FRAC);
  endfunction

  static function int floor_div(longint signed value, int divisor);
    return int'((value >= 0) ? value / divisor : -((-value + divisor - 1) / divisor));
  endfunction

  // Subvolume strips in walk order: z tiles front to back, y and x tiles in the direction
  // of the shear's sign, and each subvolume's strips left to right. A pass reaches the
  // bricks of its tile and one brick past it on each side that lies in the volume.
  function void build_subvolume_passes(int max_dim, bit short_tiles);
    longint signed half = 64'sd1 <<< (POS_FRAC - 1);
    int cuts[3][$];
    int first[3];
    int order_y[$], order_x[$];
    passes = 0;

    // Tile starts per permuted axis, z in steps from the front slice
    first[0] = max_dim;
    first[1] = (short_tiles && view.p[1] > max_dim) ? max_dim - 4 : max_dim;
    first[2] = view.dir_neg ? (view.p[2] - 1) % max_dim + 1 : max_dim;
    if (short_tiles && view.p[2] > max_dim && first[2] == max_dim) first[2] = max_dim - 4;
    foreach (cuts[k]) begin
      cuts[k] = '{0};
      for (int c = first[k]; c < view.p[k]; c += max_dim) cuts[k].push_back(c);
      cuts[k].push_back(view.p[k]);
    end

    // Walk directions of the y and x tiles
    for (int t = 0; t + 1 < cuts[1].size(); t++)
      if (view.sy >= 0) order_y.push_back(t); else order_y.push_front(t);
    for (int t = 0; t + 1 < cuts[0].size(); t++)
      if (view.sx >= 0) order_x.push_back(t); else order_x.push_front(t);

    for (int tz = 0; tz + 1 < cuts[2].size(); tz++) begin
      int step_first = cuts[2][tz];
      int step_end = cuts[2][tz+1];
      int slice_first = view.dir_neg ? view.p[2] - step_end : step_first;
      int slice_last = view.dir_neg ? view.p[2] - 1 - step_first : step_end - 1;
      int m_lo = (step_first > 0) ? view.ss * step_first + view.ss / 2 : 0;
      int m_hi = (step_end < view.p[2]) ? view.ss * step_end + view.ss / 2 - 1 :
          view.planes() - 1;
      longint signed fx_a = view.x0 + view.shear_offset(view.sx, m_lo);
      longint signed fx_b = view.x0 + view.shear_offset(view.sx, m_hi);
      longint signed fx_min = (fx_a < fx_b) ? fx_a : fx_b;
      longint signed fx_max = (fx_a < fx_b) ? fx_b : fx_a;

      foreach (order_y[i])
        foreach (order_x[j]) begin
          int tx = order_x[j];
          int ty = order_y[i];
          int tile_first[3] = '{cuts[0][tx], cuts[1][ty], slice_first};
          int tile_last[3] = '{cuts[0][tx+1] - 1, cuts[1][ty+1] - 1, slice_last};
          int lo[3], hi[3];
          longint signed x_lo, x_hi;
          int u_lo, u_hi;

          // Rays the subvolume can reach
          x_lo = (tx == 0) ? -half : longint'(tile_first[0]) <<< POS_FRAC;
          x_hi = (tx + 2 == cuts[0].size()) ? (longint'(view.p[0]) <<< POS_FRAC) - half :
              longint'(tile_last[0] + 1) <<< POS_FRAC;
          u_lo = int'(ceil_q28(x_lo - fx_max));
          u_hi = int'(ceil_q28(x_hi - fx_min)) - 1;

          // Tile and apron bricks
          for (int k = 0; k < 3; k++) begin
            lo[k] = clamp(tile_first[k] / 4 - 1, 0, brick_count[view.perm[k]] - 1);
            hi[k] = clamp(tile_last[k] / 4 + 1, 0, brick_count[view.perm[k]] - 1);
          end
          for (int s = floor_div(u_lo, strip_w); s <= floor_div(u_hi, strip_w); s++)
            if (s >= 0 && s < strips) add_pass(s, lo, hi);
        end
    end
  endfunction

  function int meets_index(int strip, int bx, int bz);
    return (strip * brick_count[view.perm[0]] + bx) * brick_count[view.perm[2]] + bz;
  endfunction

  static function int clamp(int value, int lo, int hi);
    return (value < lo) ? lo : (value > hi) ? hi : value;
  endfunction

  // Mark the bricks that each strip's sample footprints reach, plane by plane. The rays run
  // to the strip's full width and every beam counts, so the window is never too narrow.
  function void build_windows();
    int nx = view.p[0];
    int nz = view.p[2];
    meets = new[strips * brick_count[view.perm[0]] * brick_count[view.perm[2]]];
    for (int m = 0; m < view.planes(); m++) begin
      longint signed fx = view.x0 + view.shear_offset(view.sx, m);
      int iw = int'(view.step_pos(m) >>> POS_FRAC);
      int a = view.object_slice(clamp(iw - 1, 0, nz - 1));
      int b = view.object_slice(clamp(iw + 2, 0, nz - 1));
      int z_lo = ((a < b) ? a : b) >> 2;
      int z_hi = ((a < b) ? b : a) >> 2;
      for (int s = 0; s < strips; s++) begin
        longint signed first = (longint'(s * strip_w) <<< POS_FRAC) + fx;
        longint signed last = (longint'(s * strip_w + strip_w - 1) <<< POS_FRAC) + fx;
        int x_lo = clamp(int'(first >>> POS_FRAC) - 1, 0, nx - 1) >> 2;
        int x_hi = clamp(int'(last >>> POS_FRAC) + 2, 0, nx - 1) >> 2;
        for (int bx = x_lo; bx <= x_hi; bx++)
        for (int bz = z_lo; bz <= z_hi; bz++) meets[meets_index(s, bx, bz)] = 1;
      end
    end
  endfunction

  function bit holds(longint unsigned addr);
    return addr >= desc.vol_base && addr < desc.vol_base + desc.volume_bytes();
  endfunction

  // Object brick of a burst address, or 0 for a padding slot
  function bit brick_of(longint unsigned addr, output int brick[3]);
    longint unsigned index = (addr - desc.vol_base) / desc.brick_bytes();
    int slot = int'(index % brick_row);
    int row = int'(index / brick_row);
    brick[1] = row % brick_count[1];
    brick[2] = row / brick_count[1];
    brick[0] = (slot & ~7) | (((slot & 7) - brick[1] - brick[2]) & 7);
    return brick[0] < brick_count[0];
  endfunction

  function bit pass_reaches(int pass, int brick[3]);
    for (int k = 0; k < 3; k++)
    if (brick[view.perm[k]] < box_lo[pass][k] || brick[view.perm[k]] > box_hi[pass][k]) return 0;
    return meets[meets_index(pass_strip[pass], brick[view.perm[0]], brick[view.perm[2]])];
  endfunction

  // Earliest pass for a read of brick b on a port, or -1
  function int place(int port, int b, int brick[3]);
    int start = port_strip[port];
    if (last_strip[b] + 1 > start) start = last_strip[b] + 1;
    for (int s = start; s < passes; s++) if (pass_reaches(s, brick)) return s;
    return -1;
  endfunction

  // Try a read without taking it
  function bit fits(int port, longint unsigned addr);
    int brick[3];
    if (!brick_of(addr, brick)) return 1;
    return place(port, brick[0] + brick_count[0] * (brick[1] + brick_count[1] * brick[2]),
                 brick) >= 0;
  endfunction

  // Take a read; returns the text of a violation, or an empty string
  function string take(int port, longint unsigned addr);
    int brick[3];
    int b, s;
    if (!brick_of(addr, brick)) return "";
    b = brick[0] + brick_count[0] * (brick[1] + brick_count[1] * brick[2]);
    reads++;
    fetched[b] = 1;
    if (empty[b]) begin
      violations++;
      return $sformatf("brick (%0d, %0d, %0d) is empty in the bitmap and was fetched", brick[0],
                       brick[1], brick[2]);
    end
    s = place(port, b, brick);
    if (s < 0) begin
      violations++;
      if (last_strip[b] >= port_strip[port])
        return $sformatf(
            "brick (%0d, %0d, %0d) fetched twice in pass %0d (strip %0d, %0d passes), or again by a strip whose window does not reach it",
            brick[0], brick[1], brick[2], last_strip[b], pass_strip[last_strip[b]], passes);
      return $sformatf(
          "brick (%0d, %0d, %0d) fetched after port %0d had moved to pass %0d, and no later pass reaches it",
          brick[0], brick[1], brick[2], port, port_strip[port]);
    end
    if (last_strip[b] >= 0) refetches++;
    last_strip[b] = s;
    port_strip[port] = s;
    strip_reads[s]++;
    return "";
  endfunction

  function string summary();
    string text = "";
    foreach (strip_reads[s]) text = {text, (s == 0) ? "" : " ", $sformatf("%0d", strip_reads[s])};
    return $sformatf("%0d brick reads, %0d by a second strip, per %s %s", reads, refetches,
                     desc.supervolume ? $sformatf("subvolume strip (%0d)", passes) : "strip",
                     text);
  endfunction
endclass
