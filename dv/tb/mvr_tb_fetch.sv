// Voxel fetch scoreboard

// Brick reads of one job, checked against the strips whose footprints reach each brick.
// The memory sees no strip boundaries, so every read is placed in the earliest strip that
// can hold it: not before the port's last strip, after the brick's last strip, and in a
// strip whose footprint window meets the brick. A read with no such strip is a brick read
// twice within one strip, or read by a strip that never reaches it.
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
  int last_strip[];
  int port_strip[2];

  int unsigned reads;
  int unsigned refetches;
  int unsigned violations;
  int unsigned strip_reads[];
  string first_violation;

  function new(mvr_ref_desc job, mvr_ref_view setup, int strip_width, mvr_tb_mem mem);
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
    last_strip = new[total];
    strip_reads = new[strips];
    foreach (last_strip[i]) last_strip[i] = -1;
    port_strip = '{0, 0};
    for (int b = 0; b < total; b++) begin
      byte unsigned bits = mem.rd8(desc.map_base + b / 8);
      empty[b] = desc.skip_en && !bits[b%8];
    end
    build_windows();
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

  // Earliest strip for a read of brick b on a port, or -1
  function int place(int port, int b, int brick[3]);
    int start = port_strip[port];
    if (last_strip[b] + 1 > start) start = last_strip[b] + 1;
    for (int s = start; s < strips; s++)
    if (meets[meets_index(s, brick[view.perm[0]], brick[view.perm[2]])]) return s;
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
            "brick (%0d, %0d, %0d) fetched twice in strip %0d (%0d strips), or again by a strip whose window does not reach it",
            brick[0], brick[1], brick[2], last_strip[b], strips);
      return $sformatf(
          "brick (%0d, %0d, %0d) fetched after port %0d had moved to strip %0d, and no later strip reaches it",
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
    return $sformatf("%0d brick reads, %0d by a second strip, per strip %s", reads, refetches,
                     text);
  endfunction
endclass
