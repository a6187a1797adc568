// Volume, bitmap, LUT and view builders

class mvr_tb_rng;
  int unsigned state;

  function new(int unsigned seed);
    state = seed ^ 32'h9E37_79B9;
  endfunction

  function int unsigned next();
    state = state * 1664525 + 1013904223;
    return state;
  endfunction

  function int unsigned below(int unsigned limit);
    return (next() >> 8) % limit;
  endfunction
endclass

class mvr_tb_volume;
  int unsigned n[3];
  bit [1:0] format;
  // Normalised 16-bit values, object order x fastest
  int unsigned value[];

  function new(int unsigned nx, int unsigned ny, int unsigned nz, bit [1:0] fmt);
    n = '{nx, ny, nz};
    format = fmt;
    value = new[nx * ny * nz];
  endfunction

  function int index(int x, int y, int z);
    return x + n[0] * (y + n[1] * z);
  endfunction

  // Quantise to the storage format so that stored and normalised values agree
  function int unsigned quantise(real level);
    int unsigned full;
    if (level < 0.0) level = 0.0;
    if (level > 1.0) level = 1.0;
    full = int'(level * 65535.0);
    case (format)
      FMT_U8:  return full & 16'hFF00;
      FMT_U12: return full & 16'hFFF0;
      default: return full;
    endcase
  endfunction

  // Soft ball, off centre, with a denser core
  function void sphere(real offset = 0.15);
    real c[3], r, distance;
    r = 0.38 * ((n[0] < n[1]) ? ((n[0] < n[2]) ? n[0] : n[2]) : ((n[1] < n[2]) ? n[1] : n[2]));
    for (int k = 0; k < 3; k++) c[k] = (n[k] - 1) * (0.5 + offset * (k + 1) / 3.0);
    for (int z = 0; z < n[2]; z++)
    for (int y = 0; y < n[1]; y++)
    for (int x = 0; x < n[0]; x++) begin
      distance = $sqrt((x - c[0]) ** 2 + (y - c[1]) ** 2 + (z - c[2]) ** 2);
      value[index(x, y, z)] = quantise((r - distance) / 2.5 + 0.5 - 0.15 * distance / (r + 1.0));
    end
  endfunction

  function void ramp();
    real span = (n[0] - 1) + 2.0 * (n[1] - 1) + 3.0 * (n[2] - 1) + 1.0;
    for (int z = 0; z < n[2]; z++)
    for (int y = 0; y < n[1]; y++)
    for (int x = 0; x < n[0]; x++) value[index(x, y, z)] = quantise((x + 2.0 * y + 3.0 * z) / span);
  endfunction

  function void noise(int unsigned seed);
    mvr_tb_rng rng = new(seed);
    foreach (value[i]) value[i] = quantise((rng.next() >> 16) / 65535.0);
  endfunction

  function void constant(int unsigned level);
    foreach (value[i]) value[i] = level;
  endfunction

  function void point(int x, int y, int z, int unsigned level);
    value[index(x, y, z)] = level;
  endfunction

  function int unsigned bricks(int axis);
    return (n[axis] + 3) / 4;
  endfunction

  function int unsigned bytes_per_voxel();
    return (format == FMT_U8) ? 1 : 2;
  endfunction

  function longint unsigned footprint_bytes();
    return longint'(bricks(2)) * bricks(1) * ((bricks(0) + 7) / 8 * 8) * 64 * bytes_per_voxel();
  endfunction

  // Store as skewed 4x4x4 bricks; padding and the upper bits of 12-bit containers hold junk
  function void write(mvr_tb_mem mem, longint unsigned base, int unsigned seed);
    mvr_tb_rng   rng = new(seed);
    int unsigned row = (bricks(0) + 7) / 8 * 8;
    int unsigned bytes = bytes_per_voxel();
    mem.fill_junk(base, footprint_bytes(), seed);
    for (int z = 0; z < n[2]; z++)
    for (int y = 0; y < n[1]; y++)
    for (int x = 0; x < n[0]; x++) begin
      int bx = x / 4, by = y / 4, bz = z / 4;
      int slot = (bx / 8) * 8 + (bx + by + bz) % 8;
      longint unsigned addr = base + ((longint'(bz) * bricks(1) + by) * row + slot) * 64 * bytes;
      int unsigned stored;
      addr += ((x % 4) + 4 * (y % 4) + 16 * (z % 4)) * bytes;
      case (format)
        FMT_U8:  stored = value[index(x, y, z)] >> 8;
        FMT_U12: stored = (value[index(x, y, z)] >> 4) | ((rng.next() >> 20) & 16'hF000);
        default: stored = value[index(x, y, z)];
      endcase
      mem.wr(addr, stored, bytes);
    end
  endfunction

  // One bit per brick, set where any voxel is at least the level, then dilated by one brick
  function void write_bitmap(mvr_tb_mem mem, longint unsigned base, int unsigned level);
    bit occupied[];
    int nb0 = bricks(0), nb1 = bricks(1), nb2 = bricks(2);
    occupied = new[nb0 * nb1 * nb2];
    for (int z = 0; z < n[2]; z++)
    for (int y = 0; y < n[1]; y++)
    for (int x = 0; x < n[0]; x++)
    if (value[index(x, y, z)] >= level) occupied[x/4+nb0*(y/4+nb1*(z/4))] = 1;
    for (int i = 0; i < (nb0 * nb1 * nb2 + 7) / 8; i++) mem.wr8(base + i, 0);
    for (int bz = 0; bz < nb2; bz++)
    for (int by = 0; by < nb1; by++)
    for (int bx = 0; bx < nb0; bx++) begin
      bit set = 0;
      for (int dz = -1; dz <= 1; dz++)
      for (int dy = -1; dy <= 1; dy++)
      for (int dx = -1; dx <= 1; dx++) begin
        int x = bx + dx, y = by + dy, z = bz + dz;
        if (x >= 0 && x < nb0 && y >= 0 && y < nb1 && z >= 0 && z < nb2)
          if (occupied[x+nb0*(y+nb1*z)]) set = 1;
      end
      if (set) begin
        int b = bx + nb0 * (by + nb1 * bz);
        mem.wr8(base + b / 8, mem.rd8(base + b / 8) | (8'h1 << (b % 8)));
      end
    end
  endfunction
endclass

class mvr_tb_lut_image;
  bit [35:0] color[COLOR_LUT_ENTRIES];
  bit [35:0] gm[GM_LUT_ENTRIES];
  bit [23:0] refl[REFL_LUT_ENTRIES];

  // Smooth tables; opacity sets the alpha ramp's top in 1/4096 steps. With modulate, diffuse and
  // specular factors rise from zero with the gradient magnitude, so flat regions are unlit.
  function void smooth(int unsigned opacity = 1200, int unsigned hue = 0, bit modulate = 0);
    real light[3], half_vec[3], norm, nd, hd;
    for (int i = 0; i < COLOR_LUT_ENTRIES; i++) begin
      int unsigned level = i >> 4;
      int unsigned alpha = (i < 600) ? 0 : ((i - 600) * opacity) / 3495;
      color[i] = {12'(alpha), 8'((level + hue) % 256), 8'(255 - level / 2), 8'(level)};
    end
    for (int i = 0; i < GM_LUT_ENTRIES; i++)
    if (modulate)
      gm[i] = {
        12'(1024 + 3071 * i / 255), 12'((i < 64) ? 64 * i : 4095), 12'((i < 32) ? 128 * i : 4095)
      };
    else gm[i] = {12'(1024 + 3071 * i / 255), 12'(2048 + 8 * i), 12'(4095 - 4 * i)};
    light = '{0.36, 0.48, 0.8};
    half_vec = '{0.18, 0.24, 0.9};
    norm = $sqrt(half_vec[0] ** 2 + half_vec[1] ** 2 + half_vec[2] ** 2);
    for (int k = 0; k < 3; k++) half_vec[k] = half_vec[k] / norm;
    for (int f = 0; f < 6; f++)
    for (int i = 0; i < CUBE_FACE_N; i++)
    for (int j = 0; j < CUBE_FACE_N; j++) begin
      real dir[3];
      int axis = f / 2;
      dir[axis] = (f % 2) ? -1.0 : 1.0;
      dir[(axis+1)%3] = i / 8.0 - 1.0;
      dir[(axis+2)%3] = j / 8.0 - 1.0;
      norm = $sqrt(dir[0] ** 2 + dir[1] ** 2 + dir[2] ** 2);
      nd = (dir[0] * light[0] + dir[1] * light[1] + dir[2] * light[2]) / norm;
      hd = (dir[0] * half_vec[0] + dir[1] * half_vec[1] + dir[2] * half_vec[2]) / norm;
      if (nd < 0.0) nd = 0.0;
      if (hd < 0.0) hd = 0.0;
      refl[f*289+i*17+j] = {12'(int'(4095.0 * hd ** 8)), 12'(int'(4095.0 * nd))};
    end
  endfunction

  // Random entries, for tests that must catch a wrong index
  function void random(int unsigned seed);
    mvr_tb_rng rng = new(seed);
    foreach (color[i]) color[i] = {12'(rng.next() >> 8), 24'(rng.next())};
    foreach (gm[i]) gm[i] = {12'(rng.next() >> 4), 12'(rng.next() >> 8), 12'(rng.next() >> 12)};
    foreach (refl[i]) refl[i] = {12'(rng.next() >> 8), 12'(rng.next() >> 12)};
  endfunction

  function void write(mvr_tb_mem mem, longint unsigned base);
    for (int i = 0; i < COLOR_LUT_ENTRIES; i++)
    mem.wr(base + LUT_COLOR_OFFSET + 8 * i, color[i], 8);
    for (int i = 0; i < GM_LUT_ENTRIES; i++) mem.wr(base + LUT_GM_OFFSET + 8 * i, gm[i], 8);
    for (int i = 0; i < REFL_LUT_ENTRIES; i++)
    mem.wr(base + LUT_REFL_OFFSET + 4 * i, {4'h0, refl[i][23:12], 4'h0, refl[i][11:0]}, 4);
  endfunction
endclass

class mvr_tb_views;
  static function int fixed(real value);
    return int'(value * 65536.0);
  endfunction

  // Rotation about y by yaw, then about x by pitch (degrees), rows are image x, image y, depth
  static function void oblique(real yaw, real pitch, output int signed m[3][4]);
    real cy, sy_, cp, sp, r[3][3];
    cy   = $cos(yaw * 3.14159265358979 / 180.0);
    sy_  = $sin(yaw * 3.14159265358979 / 180.0);
    cp   = $cos(pitch * 3.14159265358979 / 180.0);
    sp   = $sin(pitch * 3.14159265358979 / 180.0);
    r[0] = '{cy, 0.0, -sy_};
    r[1] = '{sy_ * sp, cp, cy * sp};
    r[2] = '{sy_ * cp, -sp, cy * cp};
    for (int i = 0; i < 3; i++) begin
      for (int j = 0; j < 3; j++) m[i][j] = fixed(r[i][j]);
      m[i][3] = fixed(10.5 * (i + 1));
    end
  endfunction

  // View along object axis (0, 1, 2), from the low (sign 1) or high (sign -1) side
  static function void axis(int view_axis, int sign, output int signed m[3][4]);
    int a = (view_axis + 1) % 3, b = (view_axis + 2) % 3;
    foreach (m[i, j]) m[i][j] = 0;
    m[0][a] = 65536 * sign;
    m[1][b] = 65536;
    m[2][view_axis] = 65536 * sign;
    m[0][3] = fixed(3.25);
    m[1][3] = fixed(-1.5);
  endfunction

  // Exactly 45 degrees between the view axis and the next axis, both components equal
  static function void diagonal(int view_axis, int sign, output int signed m[3][4]);
    int a = (view_axis + 1) % 3, b = (view_axis + 2) % 3;
    foreach (m[i, j]) m[i][j] = 0;
    m[2][view_axis] = 46341 * sign;
    m[2][a] = 46341;
    m[0][view_axis] = -46341;
    m[0][a] = 46341 * sign;
    m[1][b] = 65536;
    m[0][3] = fixed(7.0);
  endfunction
endclass
