// Warp stage unit test

module tb_warp;

  import mvr_pkg::*;

  localparam longint TimeoutCycles = 400_000;
  localparam int unsigned CrcPort = 0;
  localparam int unsigned TilePort = 1;
  localparam int unsigned ImagePort = 2;

  // Inverse map and image of one job; width 0 leaves the job without an image
  typedef struct {
    longint    a00;
    longint    a01;
    longint    a10;
    longint    a11;
    longint    tx;
    longint    ty;
    axi_addr_t base;
    int        width;
    int        height;
    int        pitch;
  } image_cfg_t;

  localparam image_cfg_t NoImage = '{0, 0, 0, 0, 0, 0, '0, 0, 0, 0};

  import "DPI-C" function int unsigned warp_ref_crc(
    input int unsigned crc,
    input int unsigned w0,
    input int unsigned w1,
    input int unsigned w2,
    input int unsigned w3,
    input int len
  );

  import "DPI-C" function int unsigned warp_ref_signature(
    input longint unsigned line,
    input int unsigned w0,
    input int unsigned w1,
    input int unsigned w2,
    input int unsigned w3
  );

  logic clk;
  logic rst_n;

  logic job_valid;
  logic job_ready;
  job_cfg_t job;
  logic bp_writes_done;
  logic [31:0] bp_signature;
  logic abort;
  logic [1:0] abort_policy;
  axi_req_t req[3];
  axi_rsp_t rsp[3];
  logic crc_valid;
  logic crc_ready;
  logic [31:0] crc;
  status_e crc_status;
  ecc_event_t evt;
  ecc_event_t wp_evt[WP_EVT_N];
  logic busy;

  longint cycle;
  int unsigned errors;
  int unsigned error_events;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  fe_axi_mem #(
      .PORTS  (3),
      .LATENCY(40)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (req),
      .rsp_o (rsp)
  );

  mvr_warp dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .job_i           (job),
      .bp_writes_done_i(bp_writes_done),
      .bp_signature_i  (bp_signature),
      .abort_i         (abort),
      .crc_req_o       (req[CrcPort]),
      .crc_rsp_i       (rsp[CrcPort]),
      .tile_req_o      (req[TilePort]),
      .tile_rsp_i      (rsp[TilePort]),
      .img_req_o       (req[ImagePort]),
      .img_rsp_i       (rsp[ImagePort]),
      .crc_valid_o     (crc_valid),
      .crc_ready_i     (crc_ready),
      .crc_o           (crc),
      .crc_status_o    (crc_status),
      .evt_o           (evt),
      .wp_evt_o        (wp_evt),
      .busy_o          (busy)
  );

  int unsigned tile_error_events;
  int unsigned corrected_events;
  longint job_cycles;
  int unsigned write_error_events;
  logic [31:0] write_error_index[$];
  axi_addr_t image_burst_first[$];
  int unsigned image_burst_beats[$];

  always @(posedge clk) begin
    if (rst_n && evt.uncorrected) error_events++;
    if (rst_n && wp_evt[0].uncorrected) tile_error_events++;
    if (rst_n && wp_evt[1].uncorrected) begin
      write_error_events++;
      write_error_index.push_back(wp_evt[1].index);
    end
    for (int k = 2; k < WP_EVT_N; k++) begin
      if (rst_n && wp_evt[k].corrected) corrected_events++;
      if (rst_n && wp_evt[k].uncorrected) begin
        $error("uncorrectable tile cache read");
        errors++;
      end
    end
  end

  // Fills whose beats arrive while the part before is not yet resampled. The fill of part k
  // runs after the fill of part k - 1, so that part's pixels are then running or next.
  int unsigned fills;
  int unsigned overlapped_fills;
  int unsigned overlapped_beats;
  int unsigned overlapped_error_beats;
  int unsigned fill_beats;
  int unsigned fill_part;
  int unsigned parts_resampled;
  logic fill_overlapped;

  always @(posedge clk) begin
    if (rst_n && rsp[TilePort].r_valid && req[TilePort].r_ready) begin
      fill_beats++;
      if (parts_resampled < fill_part) begin
        overlapped_beats++;
        fill_overlapped = 1'b1;
        if (rsp[TilePort].r.resp[1]) overlapped_error_beats++;
      end
    end
    if (rst_n && dut.fill_done) begin
      if (fill_beats != 0) fills++;
      if (fill_overlapped) overlapped_fills++;
      fill_overlapped = 1'b0;
      fill_beats = 0;
      fill_part++;
    end
    if (rst_n && dut.u_walk.part_done) parts_resampled++;
    if (rst_n && dut.start) begin
      fill_part = 0;
      parts_resampled = 0;
    end
  end

  task automatic clear_overlap();
    fills = 0;
    overlapped_fills = 0;
    overlapped_beats = 0;
    overlapped_error_beats = 0;
    fill_beats = 0;
    fill_overlapped = 1'b0;
  endtask

  // Every read must stay inside a row of the current base plane
  axi_addr_t plane_base;
  int unsigned plane_width;
  int unsigned plane_height;
  int unsigned plane_pitch;
  logic reads_allowed;

  always @(posedge clk) begin
    if (rst_n && req[0].ar_valid && rsp[0].ar_ready) begin
      axi_addr_t first;
      axi_addr_t last;
      longint offset;
      longint row;
      first = req[0].ar.addr;
      last = first + 16 * req[0].ar.len + 15;
      offset = longint'(first) - longint'(plane_base);
      row = offset / plane_pitch;
      if (!reads_allowed) begin
        $error("CRC read at %h before the base plane is complete", first);
        errors++;
      end
      if (first[11:4] + req[0].ar.len > 255 || req[0].ar.len > 15) begin
        $error("CRC burst at %h, length %0d crosses 4 KiB or exceeds 16 beats", first,
               req[0].ar.len + 1);
        errors++;
      end
      if (offset < 0 || row >= plane_height ||
          last >= plane_base + row * plane_pitch + 16 * ((plane_width + 1) / 2)) begin
        $error("CRC burst at %h leaves the rows of the base plane", first);
        errors++;
      end
    end
  end

  // Tile reads stay inside the base-plane rows, image writes inside the image rows
  image_cfg_t image_now;
  logic requests_allowed;

  always @(posedge clk) begin
    if (rst_n && req[TilePort].ar_valid && rsp[TilePort].ar_ready) begin
      axi_addr_t first;
      longint offset;
      longint row;
      first = req[TilePort].ar.addr;
      offset = longint'(first) - longint'(plane_base);
      row = offset / plane_pitch;
      if (!reads_allowed || !requests_allowed) begin
        $error("tile read at %h while not allowed", first);
        errors++;
      end
      if (first[11:4] + req[TilePort].ar.len > 255 || req[TilePort].ar.len > 15 ||
          first[3:0] != 0 || req[TilePort].ar.id != 4 || req[TilePort].ar.cache != 4'b0011) begin
        $error("tile burst at %h, length %0d breaks the burst rules", first,
               req[TilePort].ar.len + 1);
        errors++;
      end
      if (offset < 0 || row >= plane_height || offset - row * plane_pitch +
          16 * (req[TilePort].ar.len + 1) > 16 * ((plane_width + 1) / 2)) begin
        $error("tile burst at %h leaves the rows of the base plane", first);
        errors++;
      end
    end
    if (rst_n && req[ImagePort].aw_valid && rsp[ImagePort].aw_ready) begin
      axi_addr_t first;
      longint offset;
      longint row;
      first = req[ImagePort].aw.addr;
      image_burst_first.push_back(first);
      image_burst_beats.push_back(req[ImagePort].aw.len + 1);
      offset = longint'(first) - longint'(image_now.base);
      row = image_now.pitch == 0 ? -1 : offset / image_now.pitch;
      if (!reads_allowed || !requests_allowed) begin
        $error("image write at %h while not allowed", first);
        errors++;
      end
      if (first[11:4] + req[ImagePort].aw.len > 255 || req[ImagePort].aw.len > 15 ||
          first[3:0] != 0 || req[ImagePort].aw.id != 6 || req[ImagePort].aw.cache != 4'b0011) begin
        $error("image burst at %h, length %0d breaks the burst rules", first,
               req[ImagePort].aw.len + 1);
        errors++;
      end
      if (offset < 0 || row < 0 || row >= image_now.height || offset - row * image_now.pitch +
          16 * (req[ImagePort].aw.len + 1) > 16 * ((image_now.width + 3) / 4)) begin
        $error("image burst at %h leaves the rows of the image", first);
        errors++;
      end
    end
    if (rst_n && req[ImagePort].w_valid && rsp[ImagePort].w_ready) begin
      if (req[ImagePort].w.strb == '0) begin
        $error("image beat without strobes");
        errors++;
      end
    end
  end

  // Base-plane channel as the spec reads it, zero outside the plane or in a failed beat
  function automatic longint plane_channel(axi_addr_t base, int width, int height, int pitch,
                                           longint u, longint v, int channel);
    axi_addr_t addr;
    if (u < 0 || u >= width || v < 0 || v >= height) return 0;
    addr = base + axi_addr_t'(v * pitch + 8 * u + 2 * channel);
    if (u_mem.is_error({addr[39:4], 4'h0})) return 0;
    return longint'({u_mem.read_byte(addr + 1), u_mem.read_byte(addr)});
  endfunction

  // Independent warp model, straight from the formulas of the spec
  function automatic logic [31:0] model_pixel(image_cfg_t image, axi_addr_t base, int width,
                                              int height, int pitch, longint i, longint j);
    longint u_pos;
    longint v_pos;
    longint iu;
    longint iv;
    longint fu;
    longint fv;
    logic [31:0] pixel;
    u_pos = image.a00 * i + image.a01 * j + image.tx;
    v_pos = image.a10 * i + image.a11 * j + image.ty;
    iu = u_pos >>> 16;
    iv = v_pos >>> 16;
    fu = (u_pos >>> 8) & 255;
    fv = (v_pos >>> 8) & 255;
    for (int channel = 0; channel < 4; channel++) begin
      longint top;
      longint bottom;
      longint value;
      longint c8;
      top = plane_channel(base, width, height, pitch, iu, iv, channel) * (256 - fu) +
          plane_channel(base, width, height, pitch, iu + 1, iv, channel) * fu;
      bottom = plane_channel(base, width, height, pitch, iu, iv + 1, channel) * (256 - fu) +
          plane_channel(base, width, height, pitch, iu + 1, iv + 1, channel) * fu;
      value = (top * (256 - fv) + bottom * fv + 32768) >>> 16;
      c8 = (value + 128) >>> 8;
      if (c8 > 255) c8 = 255;
      pixel[8*channel+:8] = 8'(c8);
    end
    return pixel;
  endfunction

  // Reference CRC and write signature of a base plane in memory
  task automatic reference(input axi_addr_t base, input int unsigned width,
                           input int unsigned height, input int unsigned pitch,
                           output logic [31:0] frame_crc, output logic [31:0] signature);
    frame_crc = 0;
    signature = 0;
    for (int unsigned v = 0; v < height; v++) begin
      for (int unsigned beat = 0; beat < (width + 1) / 2; beat++) begin
        axi_addr_t addr;
        axi_data_t data;
        int len;
        addr = base + v * pitch + 16 * beat;
        data = u_mem.is_error(addr) ? '0 : u_mem.read_beat(addr);

        // The signature takes the whole beat, the padding after an odd row included
        signature += warp_ref_signature(
            64'(addr[39:4]), data[31:0], data[63:32], data[95:64], data[127:96]
        );
        len = (2 * beat + 1 == width) ? 8 : 16;
        if (len == 8) data[127:64] = '0;
        frame_crc =
            warp_ref_crc(frame_crc, data[31:0], data[63:32], data[95:64], data[127:96], len);
      end
    end
  endtask

  task automatic fill_plane(axi_addr_t base, int unsigned width, int unsigned height,
                            int unsigned pitch);
    for (int unsigned v = 0; v < height; v++) begin
      for (int unsigned i = 0; i < pitch; i += 4)
      u_mem.write_word(base + v * pitch + i, $urandom());
    end
  endtask

  // Fill the image rows with noise, so that unwritten bytes can be told apart
  task automatic fill_image(image_cfg_t image);
    for (int j = 0; j < image.height; j++) begin
      for (int i = 0; i < image.pitch; i += 4)
      u_mem.write_word(image.base + j * image.pitch + i, $urandom());
    end
  endtask

  // Run one base plane through the stage and check the result
  task automatic run_plane(
      string label, axi_addr_t base, int unsigned width, int unsigned height, int unsigned pitch,
      logic bad_signature = 1'b0, status_e expect_status = ST_OK, int unsigned done_delay = 0,
      int unsigned abort_after = 0, image_cfg_t image = NoImage, logic flip_cache = 1'b0);
    logic [31:0] frame_crc;
    logic [31:0] signature;
    longint start;
    int unsigned reads_before;
    logic [31:0] expect_image[];
    logic [7:0] before_image[];
    int unsigned corrected_before;
    $display("[%0d] %s: %0d x %0d pixels at %h, pitch %0d", cycle, label, width, height, base,
             pitch);
    fill_plane(base, width, height, pitch);
    reference(base, width, height, pitch, frame_crc, signature);

    // Expected image from the model, and the image bytes as they were
    if (image.width != 0) begin
      fill_image(image);
      expect_image = new[image.width * image.height];
      before_image = new[image.pitch * image.height];
      for (int j = 0; j < image.height; j++) begin
        for (int i = 0; i < image.width; i++) begin
          expect_image[j*image.width+i] = model_pixel(image, base, width, height, pitch, i, j);
        end
        for (int b = 0; b < image.pitch; b++) begin
          before_image[j*image.pitch+b] = u_mem.read_byte(image.base + j * image.pitch + b);
        end
      end
      $display("[%0d] %s: image %0d x %0d at %h, pitch %0d, map %0d %0d %0d %0d + (%0d, %0d)",
               cycle, label, image.width, image.height, image.base, image.pitch, image.a00,
               image.a01, image.a10, image.a11, image.tx, image.ty);
    end
    image_now = image;
    requests_allowed = 1'b1;
    corrected_before = corrected_events;
    plane_base = base;
    plane_width = width;
    plane_height = height;
    plane_pitch = pitch;
    reads_before = u_mem.ar_log[0].size();

    job = '0;
    job.desc.job_id = 16'(cycle);
    job.desc.bp_base = base;
    job.desc.bp_pitch = pitch;
    job.setup.bp_width = bp_coord_t'(width);
    job.setup.bp_height = bp_coord_t'(height);
    job.setup.warp_a00 = 32'(image.a00);
    job.setup.warp_a01 = 32'(image.a01);
    job.setup.warp_a10 = 32'(image.a10);
    job.setup.warp_a11 = 32'(image.a11);
    job.setup.warp_tx = 48'(image.tx);
    job.setup.warp_ty = 48'(image.ty);
    job.desc.img_base = image.base;
    job.desc.img_width = 16'(image.width);
    job.desc.img_height = 16'(image.height);
    job.desc.img_pitch = 32'(image.pitch);
    job_valid <= 1'b1;
    bp_writes_done <= done_delay == 0;
    bp_signature <= bad_signature ? signature ^ 32'h0000_0100 : signature;
    reads_allowed = done_delay == 0;
    @(posedge clk);
    while (!job_ready) @(posedge clk);
    job_valid <= 1'b0;
    job_cycles = cycle;

    // Hold the write-done flag low for a while
    if (done_delay != 0) begin
      repeat (done_delay) @(posedge clk);
      if (abort_after == 0) begin
        reads_allowed = 1'b1;
        bp_writes_done <= 1'b1;
      end
    end
    if (abort_after != 0) begin
      repeat (abort_after) @(posedge clk);
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;

      // Requests already presented may still be taken, then none
      @(posedge clk);
      requests_allowed = 1'b0;
    end

    // Flip one bit of every word of the cache while the first tile is read
    if (flip_cache) begin
      while (!dut.pix_valid) @(posedge clk);
      for (int addr = 0; addr < WP_BANK_DEPTH; addr++) begin
        dut.u_cache.g_bank[0].g_half[0].u_ram.flip_bit(addr, addr % 64);
        dut.u_cache.g_bank[1].g_half[0].u_ram.flip_bit(addr, 3);
        dut.u_cache.g_bank[2].g_half[0].u_ram.flip_bit(addr, 40);
        dut.u_cache.g_bank[3].g_half[0].u_ram.flip_bit(addr, 63);
        dut.u_cache.g_bank[0].g_half[1].u_ram.flip_bit(addr, 7);
        dut.u_cache.g_bank[1].g_half[1].u_ram.flip_bit(addr, addr % 64);
        dut.u_cache.g_bank[2].g_half[1].u_ram.flip_bit(addr, 0);
        dut.u_cache.g_bank[3].g_half[1].u_ram.flip_bit(addr, 50);
      end
    end

    start = cycle;
    crc_ready <= 1'b0;
    while (!crc_valid) begin
      @(posedge clk);
      if (cycle - start > TimeoutCycles) $fatal(1, "%s: no CRC result", label);
    end
    job_cycles = cycle - job_cycles;
    repeat ($urandom_range(3)) @(posedge clk);
    crc_ready <= 1'b1;
    @(posedge clk);
    crc_ready <= 1'b0;

    if (crc_status != expect_status) begin
      $error("%s: status %h, expected %h", label, crc_status, expect_status);
      errors++;
    end
    if (expect_status != ST_ABORTED && crc !== frame_crc) begin
      $error("%s: CRC %h, zlib gives %h", label, crc, frame_crc);
      errors++;
    end
    if (expect_status == ST_ABORTED && done_delay != 0 && u_mem.ar_log[0].size() != reads_before)
    begin
      $error("%s: aborted job read the base plane", label);
      errors++;
    end
    if (expect_status == ST_OK) begin
      int unsigned beats;
      beats = 0;
      for (int i = reads_before; i < u_mem.ar_log[0].size(); i++)
      beats += u_mem.ar_log[0][i].len + 1;
      if (beats != height * ((width + 1) / 2)) begin
        $error("%s: %0d beats read, expected %0d", label, beats, height * ((width + 1) / 2));
        errors++;
      end
    end
    // Every image byte against the model, and the bytes beyond each row untouched
    if (image.width != 0 && expect_status != ST_ABORTED) begin
      int unsigned mismatches;
      mismatches = 0;
      for (int j = 0; j < image.height; j++) begin
        for (int i = 0; i < image.width; i++) begin
          logic [31:0] pixel;
          pixel = u_mem.read_word(image.base + j * image.pitch + 4 * i);
          if (pixel !== expect_image[j*image.width+i]) begin
            if (mismatches < 10)
              $error(
                  "%s: pixel (%0d, %0d) is %h, the model gives %h",
                  label,
                  i,
                  j,
                  pixel,
                  expect_image[j*image.width+i]
              );
            mismatches++;
          end
        end
        for (int b = 4 * image.width; b < image.pitch; b++) begin
          if (u_mem.read_byte(
                  image.base + j * image.pitch + b
              ) !== before_image[j*image.pitch+b]) begin
            if (mismatches < 10) $error("%s: byte %0d of image row %0d written", label, b, j);
            mismatches++;
          end
        end
      end
      if (mismatches != 0) begin
        $error("%s: %0d image mismatches", label, mismatches);
        errors++;
      end else begin
        string fill_note;
        fill_note = dut.u_walk.pixel_mode_q ? ", a fill per pixel" : "";
        $display("[%0d] %s: all %0d image pixels match the model (tiles %0d x %0d%s)", cycle,
                 label, image.width * image.height, 1 << dut.u_walk.tile_w_log2_q,
                 1 << dut.u_walk.tile_h_log2_q, fill_note);
      end
    end

    // Every issued image write is complete
    if (u_mem.aw_queue[ImagePort].size() != 0 || u_mem.w_queue[ImagePort].size() != 0) begin
      $error("%s: image write left incomplete (%0d addresses, %0d beats)", label,
             u_mem.aw_queue[ImagePort].size(), u_mem.w_queue[ImagePort].size());
      errors++;
    end
    if (u_mem.ar_queue[TilePort].size() != 0) begin
      $error("%s: tile reads still outstanding after the result", label);
      errors++;
    end
    if (flip_cache && corrected_events == corrected_before) begin
      $error("%s: no corrected cache read", label);
      errors++;
    end

    // Leave a cycle between jobs, so the flags of two jobs never meet in one time step
    bp_writes_done <= 1'b0;
    reads_allowed = 1'b0;
    requests_allowed = 1'b0;
    @(posedge clk);
    $display("[%0d] %s: CRC %h status %h", cycle, label, crc, crc_status);
  endtask

  // Inverse map for rotation theta, scale (base-plane pixels per image pixel) and flips, with
  // image pixel (cx, cy) landing on base-plane position (px, py)
  function automatic image_cfg_t make_map(real theta, real scale_u, real scale_v, bit flip_u,
                                          bit flip_v, real cx, real cy, real px, real py,
                                          axi_addr_t base, int width, int height, int pitch);
    image_cfg_t image;
    real m00, m01, m10, m11;
    m00 = $cos(theta) * scale_u * (flip_u ? -1.0 : 1.0);
    m01 = -$sin(theta) * scale_u * (flip_u ? -1.0 : 1.0);
    m10 = $sin(theta) * scale_v * (flip_v ? -1.0 : 1.0);
    m11 = $cos(theta) * scale_v * (flip_v ? -1.0 : 1.0);
    image.a00 = longint'(m00 * 65536.0);
    image.a01 = longint'(m01 * 65536.0);
    image.a10 = longint'(m10 * 65536.0);
    image.a11 = longint'(m11 * 65536.0);
    image.tx = longint'(px * 65536.0) - longint'(m00 * cx * 65536.0) - longint'(m01 * cy * 65536.0);
    image.ty = longint'(py * 65536.0) - longint'(m10 * cx * 65536.0) - longint'(m11 * cy * 65536.0);
    image.base = base;
    image.width = width;
    image.height = height;
    image.pitch = pitch;
    return image;
  endfunction

  // Inverse warp of an oblique view of an n-cubed volume at SS = 1, by the rules of the
  // view setup, with the translation moved so that the base plane sits in the image centre
  function automatic image_cfg_t view_map(real yaw, real pitch, int n, axi_addr_t base, int width,
                                          int height, int pitch_bytes, output int bw,
                                          output int bh);
    real cy, sy, cp, sp;
    real r[3][3];
    longint m[3][3];
    longint d[3];
    longint dp[3];
    int perm[3];
    int major;
    longint sx, sy_shear, ax_last, ay_last, az;
    longint a00, a01, a10, a11, det;
    image_cfg_t image;
    cy   = $cos(yaw * 3.14159265358979 / 180.0);
    sy   = $sin(yaw * 3.14159265358979 / 180.0);
    cp   = $cos(pitch * 3.14159265358979 / 180.0);
    sp   = $sin(pitch * 3.14159265358979 / 180.0);
    r[0] = '{cy, 0.0, -sy};
    r[1] = '{sy * sp, cp, cy * sp};
    r[2] = '{sy * cp, -sp, cy * cp};
    foreach (r[i, j]) m[i][j] = longint'(int'(r[i][j] * 65536.0));

    // View direction, major axis and shear
    d[0] = m[0][1] * m[1][2] - m[0][2] * m[1][1];
    d[1] = m[0][2] * m[1][0] - m[0][0] * m[1][2];
    d[2] = m[0][0] * m[1][1] - m[0][1] * m[1][0];
    if (d[0] * m[2][0] + d[1] * m[2][1] + d[2] * m[2][2] < 0) foreach (d[k]) d[k] = -d[k];
    if ((d[2] < 0 ? -d[2] : d[2]) >= (d[0] < 0 ? -d[0] : d[0]) &&
        (d[2] < 0 ? -d[2] : d[2]) >= (d[1] < 0 ? -d[1] : d[1]))
      major = 2;
    else if ((d[1] < 0 ? -d[1] : d[1]) >= (d[0] < 0 ? -d[0] : d[0])) major = 1;
    else major = 0;
    perm = major == 0 ? '{1, 2, 0} : major == 1 ? '{2, 0, 1} : '{0, 1, 2};
    foreach (dp[k]) dp[k] = d[perm[k]];
    az = dp[2] < 0 ? -dp[2] : dp[2];
    sx = (dp[0] <<< 24) / az;
    sy_shear = (dp[1] <<< 24) / az;
    ax_last = 16 * sx * (n - 1);
    ay_last = 16 * sy_shear * (n - 1);
    bw = n + int'(((ax_last < 0 ? -ax_last : ax_last) + (64'sd1 << 28) - 1) >>> 28);
    bh = n + int'(((ay_last < 0 ? -ay_last : ay_last) + (64'sd1 << 28) - 1) >>> 28);

    // Inverse of the image map, Q.16
    a00 = m[0][perm[0]];
    a01 = m[0][perm[1]];
    a10 = m[1][perm[0]];
    a11 = m[1][perm[1]];
    det = a00 * a11 - a01 * a10;
    image.a00 = (a11 <<< 32) / det;
    image.a01 = (-a01 <<< 32) / det;
    image.a10 = (-a10 <<< 32) / det;
    image.a11 = (a00 <<< 32) / det;
    image.tx = (longint'(bw) <<< 15) - image.a00 * (width / 2) - image.a01 * (height / 2);
    image.ty = (longint'(bh) <<< 15) - image.a10 * (width / 2) - image.a11 * (height / 2);
    image.base = base;
    image.width = width;
    image.height = height;
    image.pitch = pitch_bytes;
    return image;
  endfunction

  task automatic run_warp_cases();
    image_cfg_t image;
    real pi;
    pi = 3.14159265358979;

    // Resampling rate: a 256x256 image of the base plane of a 128-cubed job at an oblique view
    begin
      int bw;
      int bh;
      image = view_map(25.0, -30.0, 128, 40'h00_5080_0000, 256, 256, 1024, bw, bh);
      clear_overlap();
      run_plane("warp rate 256x256", 40'h00_4080_0000, bw, bh, 16 * ((bw + 1) / 2), 1'b0, ST_OK, 0,
                0, image);
      $display("[%0d] warp rate 256x256: %0d x %0d base plane, %0d cycles, %0.3f cycles per pixel",
               cycle, bw, bh, job_cycles, real'(job_cycles) / 65536.0);
      $display("[%0d] warp rate 256x256: %0d of %0d fills overlap the part before", cycle,
               overlapped_fills, fills);
    end

    // Fills overlap the pixels of the part before at every tile boundary
    image = make_map(0.3, 1.0, 1.0, 0, 0, 40.0, 30.0, 45.0, 35.0, 40'h00_5180_0000, 80, 60, 320);
    clear_overlap();
    run_plane("overlapped fills", 40'h00_4180_0000, 90, 70, 720, 1'b0, ST_OK, 0, 0, image);
    $display("[%0d] overlapped fills: %0d of %0d fills overlap the part before, %0d beats", cycle,
             overlapped_fills, fills, overlapped_beats);
    if (fills < 10 || overlapped_fills + 1 < fills) begin
      $error("overlapped fills: only %0d of %0d fills overlap", overlapped_fills, fills);
      errors++;
    end

    // The same under back-pressure on every channel
    u_mem.stall_percent = 60;
    clear_overlap();
    run_plane("overlapped fills, back-pressure", 40'h00_4180_0000, 90, 70, 720, 1'b0, ST_OK, 0, 0,
              image);
    $display("[%0d] overlapped fills, back-pressure: %0d of %0d fills overlap, %0d beats", cycle,
             overlapped_fills, fills, overlapped_beats);
    if (overlapped_fills == 0) begin
      $error("overlapped fills, back-pressure: no fill overlaps");
      errors++;
    end
    u_mem.stall_percent = 0;

    // An error response on a beat of a fill that runs beside the pixels of the part before
    u_mem.add_error(40'h00_4180_0000 + 40'(50 * 720 + 16 * 20),
                    40'h00_4180_0000 + 40'(50 * 720 + 16 * 21));
    clear_overlap();
    tile_error_events = 0;
    run_plane("error in an overlapped fill", 40'h00_4180_0000, 90, 70, 720, 1'b0, ST_ERROR, 0, 0,
              image);
    $display("[%0d] error in an overlapped fill: %0d tile error events, %0d in overlapped fills",
             cycle, tile_error_events, overlapped_error_beats);
    if (tile_error_events == 0 || overlapped_error_beats == 0) begin
      $error("error in an overlapped fill: %0d tile error events, %0d in overlapped fills",
             tile_error_events, overlapped_error_beats);
      errors++;
    end
    u_mem.clear_errors();

    // Identity: every pixel copies its base-plane pixel
    image = '{65536, 0, 0, 65536, 0, 0, 40'h00_5000_0000, 40, 24, 160};
    run_plane("identity", 40'h00_4000_0000, 40, 24, 512, 1'b0, ST_OK, 0, 0, image);

    // Half-pixel shift, odd sizes, image wider than the base plane
    image = '{65536, 0, 0, 65536, -32768 - 3 * 65536, 32768 + 12345, 40'h00_5100_0FC0, 37, 9, 160};
    run_plane("shift, odd sizes", 40'h00_4100_0000, 31, 7, 256, 1'b0, ST_OK, 0, 0, image);

    // Flips and a quarter turn
    image = make_map(0.0, 1.0, 1.0, 1, 0, 0.0, 0.0, 32.6, 0.3, 40'h00_5200_0000, 33, 21, 144);
    run_plane("flip u", 40'h00_4200_0000, 33, 21, 272, 1'b0, ST_OK, 0, 0, image);
    image = make_map(0.0, 1.0, 1.0, 0, 1, 0.0, 0.0, 0.2, 20.9, 40'h00_5300_0000, 33, 21, 144);
    run_plane("flip v", 40'h00_4300_0000, 33, 21, 272, 1'b0, ST_OK, 0, 0, image);
    image =
        make_map(pi / 2.0, 1.0, 1.0, 0, 0, 10.0, 16.0, 16.5, 10.5, 40'h00_5400_0000, 21, 33, 96);
    run_plane("quarter turn", 40'h00_4400_0000, 33, 21, 272, 1'b0, ST_OK, 0, 0, image);

    // Base plane far too small: most taps lie outside and read 0
    image = make_map(0.3, 1.0, 1.0, 0, 0, 20.0, 15.0, 2.0, 1.0, 40'h00_5500_0000, 41, 31, 176);
    run_plane("small base plane", 40'h00_4500_0000, 5, 3, 48, 1'b0, ST_OK, 0, 0, image);

    // Minification that needs smaller tiles, and one that needs a fill per pixel
    image = make_map(0.2, 2.5, 2.5, 0, 0, 12.0, 10.0, 30.0, 25.0, 40'h00_5600_0000, 25, 21, 112);
    run_plane("scale 2.5", 40'h00_4600_0000, 61, 51, 496, 1'b0, ST_OK, 0, 0, image);
    image = make_map(0.0, 5.0, 4.5, 0, 1, 7.0, 5.0, 30.0, 20.0, 40'h00_5D00_0000, 19, 11, 80);
    run_plane("scale 5", 40'h00_4D00_0000, 71, 47, 576, 1'b0, ST_OK, 0, 0, image);
    image = make_map(-0.7, 12.0, 11.0, 1, 0, 6.0, 4.0, 60.0, 45.0, 40'h00_5700_0000, 13, 7, 64);
    run_plane("scale 12", 40'h00_4700_0000, 121, 91, 976, 1'b0, ST_OK, 0, 0, image);

    // Magnification
    image = make_map(1.1, 0.23, 0.31, 0, 1, 30.0, 20.0, 6.0, 5.0, 40'h00_5800_0000, 63, 45, 256);
    run_plane("magnify", 40'h00_4800_0000, 13, 11, 112, 1'b0, ST_OK, 0, 0, image);

    // Random maps under random ready
    u_mem.stall_percent = 30;
    for (int trial = 0; trial < 6; trial++) begin
      int  bw;
      int  bh;
      int  width;
      int  height;
      real scale;
      bw = $urandom_range(1, 70);
      bh = $urandom_range(1, 50);
      width = $urandom_range(1, 70);
      height = $urandom_range(1, 40);
      scale = 0.25 + 2.5 * real'($urandom_range(1000)) / 1000.0;
      image = make_map(
          2.0 * pi * real'($urandom_range(
              1000
          )) / 1000.0,
          scale,
          scale * (0.8 + 0.4 * real'($urandom_range(
              100
          )) / 100.0),
          1'($urandom_range(
              1
          )),
          1'($urandom_range(
              1
          )),
          width / 2.0,
          height / 2.0,
          bw / 2.0 + real'($urandom_range(
              200
          )) / 20.0 - 5.0,
          bh / 2.0 + real'($urandom_range(
              200
          )) / 20.0 - 5.0,
          40'h00_6000_0000 + 40'(trial) * 40'h10_0000 + 40'(16 * $urandom_range(
              255
          )),
          width,
          height,
          16 * ((width + 3) / 4 + $urandom_range(
              3))
      );
      run_plane($sformatf("random map %0d", trial), 40'h00_7000_0000 + 40'(trial) * 40'h10_0000, bw,
                bh, 16 * ((bw + 1) / 2 + $urandom_range(2)), 1'b0, ST_OK, 0, 0, image);
    end
    u_mem.stall_percent = 0;

    // A failed tile beat reads as zero; the same beat fails the read-back too
    u_mem.add_error(40'h00_4900_0210, 40'h00_4900_0220);
    image = make_map(0.4, 0.9, 0.9, 0, 0, 12.0, 8.0, 10.0, 6.0, 40'h00_5900_0000, 27, 17, 112);
    tile_error_events = 0;
    run_plane("tile read error", 40'h00_4900_0000, 24, 14, 256, 1'b0, ST_ERROR, 0, 0, image);
    if (tile_error_events == 0) begin
      $error("tile read error: no error event");
      errors++;
    end
    u_mem.clear_errors();

    // Abort while the image is written
    image = make_map(0.1, 1.0, 1.0, 0, 0, 30.0, 20.0, 30.0, 20.0, 40'h00_5A00_0000, 64, 40, 256);
    run_plane("abort while warping", 40'h00_4A00_0000, 64, 40, 512, 1'b0, ST_ABORTED, 0, 300,
              image);

    // Abort while the first tile is filled, and after the read-back has finished
    image = make_map(0.1, 1.0, 1.0, 0, 0, 30.0, 20.0, 30.0, 20.0, 40'h00_5E00_0000, 64, 40, 256);
    run_plane("abort during a fill", 40'h00_4E00_0000, 64, 40, 512, 1'b0, ST_ABORTED, 0, 20, image);
    image = make_map(0.0, 1.0, 1.0, 0, 0, 0.0, 0.0, 0.0, 0.0, 40'h00_5F00_0000, 64, 40, 256);
    run_plane("abort after the read-back", 40'h00_4F00_0000, 2, 2, 16, 1'b0, ST_ABORTED, 0, 400,
              image);

    // An image write that answers SLVERR leaves the job in error
    u_mem.add_error(40'h00_6F00_0120, 40'h00_6F00_0130);
    image = make_map(0.0, 1.0, 1.0, 0, 0, 0.0, 0.0, 0.0, 0.0, 40'h00_6F00_0000, 20, 10, 128);
    error_events = 0;
    tile_error_events = 0;
    write_error_events = 0;
    write_error_index.delete();
    image_burst_first.delete();
    image_burst_beats.delete();
    run_plane("image write error", 40'h00_4F10_0000, 20, 10, 160, 1'b0, ST_ERROR, 0, 0, image);
    if (error_events != 0 || tile_error_events != 0 || write_error_events != 1) begin
      $error("image write error: %0d write error events, %0d others", write_error_events,
             error_events + tile_error_events);
      errors++;
    end

    // The event carries the first beat address of the burst that covers the erroring beat
    foreach (image_burst_first[i]) begin
      if (40'h00_6F00_0120 >= image_burst_first[i] &&
          40'h00_6F00_0120 < image_burst_first[i] + 16 * image_burst_beats[i]) begin
        $display("[%0d] image write error: burst at %h, event index %h", cycle,
                 image_burst_first[i], write_error_index.size() != 0 ? write_error_index[0] : 0);
        if (write_error_index.size() == 0 || write_error_index[0] !== image_burst_first[i][35:4])
        begin
          $error("image write error: event index %h, expected %h",
                 write_error_index.size() != 0 ? write_error_index[0] : 0,
                 image_burst_first[i][35:4]);
          errors++;
        end
      end
    end
    u_mem.clear_errors();

    // Single-bit errors in the cache are corrected
    image = make_map(0.0, 1.0, 1.0, 0, 0, 0.0, 0.0, 0.0, 0.0, 40'h00_5B00_0000, 32, 32, 128);
    run_plane("corrected cache reads", 40'h00_4B00_0000, 40, 40, 512, 1'b0, ST_OK, 0, 0, image,
              1'b1);

    // A clean job after all that
    image = make_map(0.9, 1.3, 1.3, 1, 1, 20.0, 20.0, 25.0, 20.0, 40'h00_5C00_0000, 45, 39, 192);
    run_plane("after errors", 40'h00_4C00_0000, 50, 40, 512, 1'b0, ST_OK, 0, 0, image);
  endtask

  initial begin
    #(64'd10 * TimeoutCycles * 40);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    cycle = 0;
    errors = 0;
    error_events = 0;
    rst_n = 1'b0;
    job_valid = 1'b0;
    job = '0;
    bp_writes_done = 1'b0;
    bp_signature = '0;
    abort = 1'b0;
    abort_policy = 2'b00;
    crc_ready = 1'b0;
    reads_allowed = 1'b0;
    requests_allowed = 1'b0;
    image_now = NoImage;
    tile_error_events = 0;
    corrected_events = 0;
    write_error_events = 0;
    clear_overlap();
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_plane("even width across 4 KiB", 40'h00_3000_0F40, 40, 24, 512);
    run_plane("odd width", 40'h00_3100_0000, 41, 7, 336);
    run_plane("one pixel", 40'h00_3200_0FF0, 1, 1, 16);
    run_plane("wide rows", 40'h00_3300_0010, 301, 5, 4096);
    u_mem.stall_percent = 40;
    run_plane("random ready", 40'h00_3400_0C00, 77, 19, 1024);
    u_mem.stall_percent = 0;
    run_plane("writes still pending", 40'h00_3500_0000, 20, 4, 160, 1'b0, ST_OK, 300);
    run_plane("signature mismatch", 40'h00_3600_0000, 40, 24, 512, 1'b1, ST_INTEGRITY);
    run_plane("abort while waiting", 40'h00_3700_0000, 40, 24, 512, 1'b0, ST_ABORTED, 50, 20);

    // Read error without and with the abort policy, under random ready
    u_mem.stall_percent = 40;
    u_mem.add_error(40'h00_3800_0400, 40'h00_3800_0410);
    run_plane("read error", 40'h00_3800_0000, 40, 24, 512, 1'b0, ST_ERROR);
    if (error_events != 1) begin
      $error("read error: %0d error events, expected 1", error_events);
      errors++;
    end
    abort_policy = 2'b10;
    run_plane("read error, abort policy", 40'h00_3800_0000, 40, 24, 512, 1'b0, ST_ERROR);
    abort_policy = 2'b00;
    u_mem.clear_errors();
    u_mem.stall_percent = 0;

    // The stage must be clean after the abort
    run_plane("after abort", 40'h00_3900_0000, 64, 9, 512);

    run_warp_cases();

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
