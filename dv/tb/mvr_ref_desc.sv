// Render descriptor fields

class mvr_ref_desc;
  bit [31:0] w[DESC_WORDS];

  bit [15:0] job_id;
  bit [1:0] format;
  bit [1:0] mode;
  bit [1:0] ss_log2;
  bit reload;
  bit skip_en;
  bit term_skip;
  bit [1:0] crop;
  bit [1:0] cut;
  bit supervolume;
  bit [1:0] reserved0;
  bit [7:0] lut_set;
  bit [11:0] threshold;
  bit [3:0] gm_shift;
  bit [7:0] reserved1;
  int unsigned n[3];
  bit [15:0] win_lo;
  bit [15:0] win_scale;
  bit [4:0] win_shift;
  longint unsigned vol_base;
  longint unsigned map_base;
  longint unsigned lut_base;
  longint unsigned bp_base;
  longint unsigned bp_pitch;
  longint unsigned bp_size;
  longint unsigned img_base;
  int unsigned img_width;
  int unsigned img_height;
  longint unsigned img_pitch;
  int signed m[3][4];
  int unsigned ke;
  int unsigned kd;
  int unsigned ks;
  byte unsigned spec[3];
  shortint signed crop_lo[3];
  shortint signed crop_hi[3];
  shortint signed cut_a;
  shortint signed cut_b;
  shortint signed cut_c;
  int signed cut_near;
  int signed cut_far;

  function void encode();
    foreach (w[i]) w[i] = '0;
    w[DW_CTRL] = {
      reserved0, supervolume, cut, crop, term_skip, skip_en, reload, ss_log2, mode, format, job_id
    };
    w[DW_LUT] = {reserved1, gm_shift, threshold, lut_set};
    w[DW_DIM_XY] = {4'h0, 12'(n[1]), 4'h0, 12'(n[0])};
    w[DW_DIM_Z] = {20'h0, 12'(n[2])};
    w[DW_WINDOW] = {win_scale, win_lo};
    w[DW_WIN_SHIFT] = {27'h0, win_shift};
    {w[DW_VOL_HI], w[DW_VOL_LO]} = vol_base;
    {w[DW_MAP_HI], w[DW_MAP_LO]} = map_base;
    {w[DW_LUTA_HI], w[DW_LUTA_LO]} = lut_base;
    {w[DW_BP_HI], w[DW_BP_LO]} = bp_base;
    w[DW_BP_PITCH] = 32'(bp_pitch);
    w[DW_BP_SIZE] = 32'(bp_size);
    {w[DW_IMG_HI], w[DW_IMG_LO]} = img_base;
    w[DW_IMG_DIM] = {16'(img_height), 16'(img_width)};
    w[DW_IMG_PITCH] = 32'(img_pitch);
    for (int r = 0; r < 3; r++) for (int c = 0; c < 4; c++) w[DW_MATRIX+4*r+c] = m[r][c];
    w[DW_LIGHT_K]  = {4'h0, 12'(kd), 4'h0, 12'(ke)};
    w[DW_LIGHT_S]  = {20'h0, 12'(ks)};
    w[DW_SPEC_RGB] = {8'h0, spec[2], spec[1], spec[0]};
    for (int k = 0; k < 3; k++) w[DW_CROP_X+k] = {crop_hi[k], crop_lo[k]};
    w[DW_CUT_AB] = {cut_b, cut_a};
    w[DW_CUT_C] = {16'h0, cut_c};
    w[DW_CUT_NEAR] = cut_near;
    w[DW_CUT_FAR] = cut_far;
  endfunction

  function void decode();
    job_id = w[DW_CTRL][15:0];
    format = w[DW_CTRL][17:16];
    mode = w[DW_CTRL][19:18];
    ss_log2 = w[DW_CTRL][21:20];
    reload = w[DW_CTRL][D0_RELOAD];
    skip_en = w[DW_CTRL][D0_SKIP_EN];
    term_skip = w[DW_CTRL][D0_TERM_SKIP];
    crop = w[DW_CTRL][26:25];
    cut = w[DW_CTRL][28:27];
    supervolume = w[DW_CTRL][D0_SUPER];
    reserved0 = w[DW_CTRL][31:30];
    lut_set = w[DW_LUT][7:0];
    threshold = w[DW_LUT][19:8];
    gm_shift = w[DW_LUT][23:20];
    reserved1 = w[DW_LUT][31:24];
    n[0] = w[DW_DIM_XY][11:0];
    n[1] = w[DW_DIM_XY][27:16];
    n[2] = w[DW_DIM_Z][11:0];
    win_lo = w[DW_WINDOW][15:0];
    win_scale = w[DW_WINDOW][31:16];
    win_shift = w[DW_WIN_SHIFT][4:0];
    vol_base = {w[DW_VOL_HI][7:0], w[DW_VOL_LO]};
    map_base = {w[DW_MAP_HI][7:0], w[DW_MAP_LO]};
    lut_base = {w[DW_LUTA_HI][7:0], w[DW_LUTA_LO]};
    bp_base = {w[DW_BP_HI][7:0], w[DW_BP_LO]};
    bp_pitch = w[DW_BP_PITCH];
    bp_size = w[DW_BP_SIZE];
    img_base = {w[DW_IMG_HI][7:0], w[DW_IMG_LO]};
    img_width = w[DW_IMG_DIM][15:0];
    img_height = w[DW_IMG_DIM][31:16];
    img_pitch = w[DW_IMG_PITCH];
    for (int r = 0; r < 3; r++) for (int c = 0; c < 4; c++) m[r][c] = w[DW_MATRIX+4*r+c];
    ke = w[DW_LIGHT_K][11:0];
    kd = w[DW_LIGHT_K][27:16];
    ks = w[DW_LIGHT_S][11:0];
    for (int k = 0; k < 3; k++) spec[k] = w[DW_SPEC_RGB][8*k+:8];
    for (int k = 0; k < 3; k++) begin
      crop_lo[k] = w[DW_CROP_X+k][15:0];
      crop_hi[k] = w[DW_CROP_X+k][31:16];
    end
    cut_a = w[DW_CUT_AB][15:0];
    cut_b = w[DW_CUT_AB][31:16];
    cut_c = w[DW_CUT_C][15:0];
    cut_near = w[DW_CUT_NEAR];
    cut_far = w[DW_CUT_FAR];
  endfunction

  function void write_to(mvr_tb_mem mem, longint unsigned addr);
    encode();
    foreach (w[i]) mem.wr(addr + 4 * i, w[i], 4);
  endfunction

  function void read_from(mvr_tb_mem mem, longint unsigned addr);
    foreach (w[i]) w[i] = 32'(mem.rd(addr + 4 * i, 4));
    decode();
  endfunction

  function int unsigned voxel_bytes();
    return (format == FMT_U8) ? 1 : 2;
  endfunction

  function int unsigned brick_bytes();
    return 64 * voxel_bytes();
  endfunction

  // Brick grid in object axes, x padded to a multiple of 8
  function int unsigned bricks(int axis);
    return (n[axis] + 3) / 4;
  endfunction

  function int unsigned bricks_x_padded();
    return (bricks(0) + 7) / 8 * 8;
  endfunction

  function longint unsigned volume_bytes();
    return longint'(bricks(2)) * bricks(1) * bricks_x_padded() * brick_bytes();
  endfunction

  function longint unsigned bitmap_bytes();
    return (longint'(bricks(0)) * bricks(1) * bricks(2) + 7) / 8;
  endfunction

  // Bitmap region of the window and overlap checks, in whole 16-byte beats
  function longint unsigned bitmap_region_bytes();
    return 16 * ((longint'(bricks(0)) * bricks(1) * bricks(2) + 127) / 128);
  endfunction

  function longint unsigned brick_addr(int bx, int by, int bz);
    int unsigned slot = (bx & ~7) | ((bx + by + bz) & 7);
    return vol_base + ((longint'(bz) * bricks(1) + by) * bricks_x_padded() + slot) * brick_bytes();
  endfunction

  function longint unsigned voxel_addr(int x, int y, int z);
    int unsigned offset = (x & 3) + 4 * (y & 3) + 16 * (z & 3);
    return brick_addr(x >> 2, y >> 2, z >> 2) + offset * voxel_bytes();
  endfunction

  function mvr_ref_desc copy();
    mvr_ref_desc other = new();
    encode();
    other.w = w;
    other.decode();
    return other;
  endfunction
endclass
