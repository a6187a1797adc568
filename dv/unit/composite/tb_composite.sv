// Compositor unit test

module tb_composite;

  import mvr_pkg::*;

`ifdef TB_CFG
  localparam cfg_t CFG = `TB_CFG;
`else
  localparam cfg_t CFG = CFG_SMALL;
`endif

  localparam int Npipe = CFG.npipe;
  localparam int StripW = CFG.strip_w;
  localparam int Groups = StripW / Npipe;

  // Row state of the partial-result loader (LdRow of mvr_co_load)
  // The value is given here because Verilator's coverage build broke on a hierarchical
  // reference to the enum item.
  localparam logic [2:0] LoadRowState = 3'd4;
  localparam int RingRows = 2 * CFG.max_dim;
  localparam int Parts = Groups % 2 == 0 ? 2 : 1;
  localparam int Jobs = 8;
  localparam int WatchdogCycles = 300000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  job_cfg_t job;
  logic job_start = 1'b0;
  logic abort = 1'b0;
  logic in_valid = 1'b0;
  lane_meta_t in_meta = '0;
  lane_shade_t in_shade[Npipe];
  logic [ACC_ROW_W-1:0] rows_ready;
  logic [ACC_ROW_W-1:0] free_row;
  logic query_valid = 1'b0;
  bp_coord_t query_beam = '0;
  logic [STRIP_SEQ_W-1:0] query_seq = '0;
  logic opq_rsp_valid;
  logic [StripW-1:0] opq_rsp_rays;
  logic strip_done;
  logic [STRIP_SEQ_W-1:0] strip_done_seq;
  axi_req_t bp_req;
  axi_rsp_t bp_rsp;
  logic writes_done;
  logic [31:0] signature;
  logic axi_error;
  logic abort_done;
  logic poison_used;
  ecc_event_t ecc_acc[2*Npipe];
  ecc_event_t ecc_opq;
  ecc_event_t ecc_need_map;
  logic strip_desc_valid = 1'b0;
  logic strip_desc_ready;
  strip_desc_t strip_desc = '0;
  axi_req_t part_req;
  axi_rsp_t part_rsp;
  ecc_event_t part_evt;

  // Count rows given back as the ring size less than the rows ready, as the tests expect
  assign free_row = rows_ready - ACC_ROW_W'(RingRows);

  mvr_composite #(
      .CFG(CFG)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .job_i               (job),
      .job_start_i         (job_start),
      .abort_i             (abort),
      .in_valid_i          (in_valid),
      .in_meta_i           (in_meta),
      .in_shade_i          (in_shade),
      .strip_desc_valid_i  (strip_desc_valid),
      .strip_desc_ready_o  (strip_desc_ready),
      .strip_desc_i        (strip_desc),
      .rows_ready_o        (rows_ready),
      .opq_query_valid_i   (query_valid),
      .opq_query_ready_o   (),
      .opq_query_v_i       (query_beam),
      .opq_query_seq_i     (query_seq),
      .opq_rsp_valid_o     (opq_rsp_valid),
      .opq_rsp_rays_o      (opq_rsp_rays),
      .opq_strip_done_o    (strip_done),
      .opq_strip_done_seq_o(strip_done_seq),
      .drop_query_valid_i  (1'b0),
      .drop_query_refresh_i(1'b0),
      .drop_query_v_i      ('0),
      .drop_query_seq_i    ('0),
      .drop_query_ready_o  (),
      .drop_rsp_valid_o    (),
      .bp_req_o            (bp_req),
      .bp_rsp_i            (bp_rsp),
      .bp_writes_done_o    (writes_done),
      .bp_signature_o      (signature),
      .bp_axi_error_o      (axi_error),
      .part_req_o          (part_req),
      .part_rsp_i          (part_rsp),
      .part_evt_o          (part_evt),
      .abort_done_o        (abort_done),
      .poison_used_o       (poison_used),
      .ecc_acc_o           (ecc_acc),
      .ecc_opq_o           (ecc_opq),
      .ecc_need_map_o      (ecc_need_map)
  );

  int errors = 0;
  longint unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // Stop a hung job
  longint unsigned job_started = 0;

  always @(posedge clk) begin
    if (cycle - job_started > WatchdogCycles) begin
      $fatal(1, "watchdog: job did not finish in %0d cycles", WatchdogCycles);
    end
  end

  // ---------------------------------------------------------------------
  // Reference CRC-32 and signature
  // ---------------------------------------------------------------------

  function automatic logic [31:0] crc32(input byte unsigned data[$]);
    logic [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (data[index]) begin
      crc = crc ^ 32'(data[index]);
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return ~crc;
  endfunction

  // ---------------------------------------------------------------------
  // AXI subordinate with random ready and response delay
  // ---------------------------------------------------------------------

  typedef struct {
    longint unsigned addr;
    int beats;
  } burst_t;

  byte unsigned memory[longint unsigned];
  burst_t aw_queue[$];
  axi_w_t w_queue[$];
  longint unsigned b_due[$];
  int beat_index = 0;
  logic [31:0] model_signature = '0;
  longint unsigned check_base;
  longint unsigned check_pitch;
  int check_width;
  int check_height;
  int outstanding = 0;
  int b_delay_max = 30;

  // Written beats become visible in memory only with their burst's write response
  typedef struct {
    longint unsigned addr;
    logic [127:0] data;
  } write_beat_t;

  write_beat_t written_beats[$];
  int burst_beats[$];

  function automatic void commit_burst();
    int count;
    write_beat_t beat;
    count = burst_beats.pop_front();
    repeat (count) begin
      beat = written_beats.pop_front();
      for (int index = 0; index < 16; index++) memory[beat.addr+index] = beat.data[8*index+:8];
    end
  endfunction

  function automatic void store_beat(longint unsigned addr, axi_w_t beat);
    byte unsigned message[$];
    longint unsigned offset;
    for (int index = 0; index < 5; index++) message.push_back(8'(addr >> (4 + 8 * index)));
    for (int index = 0; index < 16; index++) message.push_back(beat.data[8*index+:8]);
    model_signature = model_signature + crc32(message);
    if (beat.strb != '1) begin
      $error("base-plane beat at 0x%0h with strobes %h", addr, beat.strb);
      errors++;
    end

    // Rows take whole beats, and the half beat after an odd row's last pixel is zero
    for (int index = 0; index < 16; index++) begin
      offset = addr + longint'(index) - check_base;
      if (addr + longint'(index) < check_base || offset / check_pitch >= longint'(check_height) ||
          offset % check_pitch >= longint'(16 * ((check_width + 1) / 2))) begin
        $error("write outside the base plane at 0x%0h", addr + longint'(index));
        errors++;
      end else if (offset % check_pitch >= longint'(check_width * 8) &&
                   beat.data[8*index+:8] != 8'h00) begin
        $error("padding byte at 0x%0h written as %h", addr + longint'(index),
               beat.data[8*index+:8]);
        errors++;
      end
    end
    written_beats.push_back('{addr: addr, data: beat.data});
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bp_rsp <= '0;
      aw_queue.delete();
      w_queue.delete();
      b_due.delete();
      written_beats.delete();
      burst_beats.delete();
      beat_index  = 0;
      outstanding = 0;
    end else begin
      if (bp_req.ar_valid) begin
        $error("read request on the base-plane port");
        errors++;
      end
      if (bp_req.aw_valid && bp_rsp.aw_ready) begin
        if (bp_req.aw.id != AXI_ID_W'(2) || bp_req.aw.size != 3'd4 ||
            bp_req.aw.burst != AXI_BURST_INCR) begin
          $error("bad write burst id %0d size %0d burst %0d", bp_req.aw.id, bp_req.aw.size,
                 bp_req.aw.burst);
          errors++;
        end
        if ((bp_req.aw.addr & 40'hFFF) + (longint'(bp_req.aw.len) + 1) * 16 > 4096) begin
          $error("burst at 0x%0h crosses 4 KB", bp_req.aw.addr);
          errors++;
        end
        aw_queue.push_back('{addr: bp_req.aw.addr, beats: int'(bp_req.aw.len) + 1});
        write_beats += int'(bp_req.aw.len) + 1;
        outstanding++;
      end
      if (bp_req.w_valid && bp_rsp.w_ready) w_queue.push_back(bp_req.w);
      while (aw_queue.size() > 0 && w_queue.size() > 0) begin
        axi_w_t beat;
        beat = w_queue.pop_front();
        store_beat(aw_queue[0].addr + 16 * longint'(beat_index), beat);
        if (beat.last != (beat_index == aw_queue[0].beats - 1)) begin
          $error("WLAST wrong on beat %0d of %0d", beat_index, aw_queue[0].beats);
          errors++;
        end
        beat_index++;
        if (beat_index == aw_queue[0].beats) begin
          beat_index = 0;
          burst_beats.push_back(aw_queue[0].beats);
          void'(aw_queue.pop_front());
          b_due.push_back(cycle + longint'($urandom_range(1, b_delay_max)));
        end
      end
      if (bp_rsp.b_valid && bp_req.b_ready) begin
        bp_rsp.b_valid <= 1'b0;
        outstanding--;
        commit_burst();
      end else if (!bp_rsp.b_valid && b_due.size() > 0 && b_due[0] <= cycle) begin
        void'(b_due.pop_front());
        bp_rsp.b_valid <= 1'b1;
        bp_rsp.b.id <= AXI_ID_W'(2);
        bp_rsp.b.resp <= AXI_RESP_OKAY;
      end
      bp_rsp.aw_ready <= $urandom_range(0, 3) != 0;
      bp_rsp.w_ready  <= $urandom_range(0, 4) != 0;
    end
  end

  // ---------------------------------------------------------------------
  // Partial-result reads, in order, with random delays and error responses
  // ---------------------------------------------------------------------

  typedef struct {
    longint unsigned addr;
    int beats;
    longint unsigned due;
  } read_t;

  read_t ar_queue[$];
  int read_beat = 0;
  int read_error_rate = 0;
  int read_errors = 0;
  int read_bursts = 0;
  int read_beats = 0;
  int write_beats = 0;
  int part_events = 0;
  int overtakes = 0;
  int order_waits = 0;
  int drain_holds = 0;
  longint unsigned event_index_due[$];

  function automatic logic [31:0] beat_hash(longint unsigned addr, logic [127:0] data);
    byte unsigned message[$];
    for (int index = 0; index < 5; index++) message.push_back(8'(addr >> (4 + 8 * index)));
    for (int index = 0; index < 16; index++) message.push_back(data[8*index+:8]);
    return crc32(message);
  endfunction

  function automatic logic [127:0] memory_beat(longint unsigned addr);
    logic [127:0] data;
    for (int index = 0; index < 16; index++) begin
      data[8*index+:8] = memory.exists(addr + index) ? memory[addr+index] : 8'hA5;
    end
    return data;
  endfunction

  // Resume the two rays of an erroring beat from zero
  function automatic void lose_beat(longint unsigned addr);
    longint unsigned offset;
    int u;
    int v;
    offset = addr - check_base;
    v = int'(offset / check_pitch);
    u = int'((offset % check_pitch) / 8);
    for (int pixel = 0; pixel < 2; pixel++) rays.delete(ray_key(u + pixel, v));
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_rsp <= '0;
      ar_queue.delete();
      read_beat = 0;
    end else begin
      if (part_req.aw_valid || part_req.w_valid) begin
        $error("write request on the partial-result port");
        errors++;
      end
      if (part_req.ar_valid && part_rsp.ar_ready) begin
        if (part_req.ar.id != AXI_ID_W'(3) || part_req.ar.size != 3'd4 ||
            part_req.ar.burst != AXI_BURST_INCR) begin
          $error("bad read burst id %0d size %0d burst %0d", part_req.ar.id, part_req.ar.size,
                 part_req.ar.burst);
          errors++;
        end
        if ((part_req.ar.addr & 40'hFFF) + (longint'(part_req.ar.len) + 1) * 16 > 4096) begin
          $error("read burst at 0x%0h crosses 4 KB", part_req.ar.addr);
          errors++;
        end
        if (outstanding != 0 || aw_queue.size() != 0) begin
          $error("partial read at 0x%0h overtakes %0d unanswered writes", part_req.ar.addr,
                 outstanding);
          errors++;
          overtakes++;
        end
        ar_queue.push_back('{addr: part_req.ar.addr, beats: int'(part_req.ar.len) + 1,
                             due: cycle + longint'($urandom_range(2, 40))});
        read_bursts++;
        read_beats += int'(part_req.ar.len) + 1;
      end
      if (part_rsp.r_valid && part_req.r_ready) begin
        longint unsigned addr;
        addr = ar_queue[0].addr + 16 * longint'(read_beat);
        if (part_rsp.r.resp != AXI_RESP_OKAY) begin
          read_errors++;
          event_index_due.push_back(ar_queue[0].addr);
          model_signature = model_signature - beat_hash(addr, '0);
          lose_beat(addr);
        end else begin
          model_signature = model_signature - beat_hash(addr, part_rsp.r.data);
        end
        read_beat++;
        if (read_beat == ar_queue[0].beats) begin
          void'(ar_queue.pop_front());
          read_beat = 0;
        end
      end
      if (!(part_rsp.r_valid && !part_req.r_ready)) begin
        part_rsp.r_valid <= 1'b0;
        if (ar_queue.size() > 0 && ar_queue[0].due <= cycle && $urandom_range(0, 3) != 0) begin
          int next;
          next = read_beat;
          if (next < ar_queue[0].beats) begin
            part_rsp.r_valid <= 1'b1;
            part_rsp.r.id <= AXI_ID_W'(3);
            part_rsp.r.data <= memory_beat(ar_queue[0].addr + 16 * longint'(next));
            part_rsp.r.last <= next == ar_queue[0].beats - 1;
            part_rsp.r.resp <= $urandom_range(0, 999) < read_error_rate ? AXI_RESP_SLVERR :
                AXI_RESP_OKAY;
          end
        end
      end
      part_rsp.ar_ready <= $urandom_range(0, 3) != 0;
    end
  end

  // ---------------------------------------------------------------------
  // Reference compositor
  // ---------------------------------------------------------------------

  typedef struct {
    int unsigned red;
    int unsigned green;
    int unsigned blue;
    int unsigned alpha;
  } ray_t;

  ray_t rays[longint];

  function automatic longint ray_key(int u, int v);
    return longint'(u) * 65536 + longint'(v);
  endfunction

  function automatic void model_sample(int u, int v, lane_shade_t shade, render_mode_e mode,
                                       int unsigned threshold);
    ray_t ray;
    int unsigned transparency;
    int unsigned weight;
    ray = rays.exists(ray_key(u, v)) ? rays[ray_key(u, v)] : '{0, 0, 0, 0};
    if (!shade.take) return;
    if (mode == MODE_COMPOSITE) begin
      if ((ray.alpha >> 4) >= threshold) return;
      transparency = 32'hFFF0 - ray.alpha;
      weight = (transparency * shade.alpha + 2048) >> 12;
      ray.red += (weight * shade.red + 2048) >> 12;
      ray.green += (weight * shade.green + 2048) >> 12;
      ray.blue += (weight * shade.blue + 2048) >> 12;
      ray.alpha += weight;
    end else begin
      if (ray.alpha != 0 && (mode == MODE_MIP ? shade.index <= (ray.red >> 4) :
                             shade.index >= (ray.red >> 4)))
        return;
      ray.red   = shade.index << 4;
      ray.green = shade.index << 4;
      ray.blue  = shade.index << 4;
      ray.alpha = 32'hFFF0;
    end
    rays[ray_key(u, v)] = ray;
  endfunction

  // ---------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------

  int unsigned alloc_count = 0;
  int unsigned strip_seq = 0;
  longint unsigned strip_ends[$];
  longint unsigned last_slot[int][int];
  longint unsigned slot = 0;
  int samples = 0;
  int report_slots = 0;

  task automatic send_idle();
    @(posedge clk);
    #1;
    in_valid = 1'b0;
    slot++;
  endtask

  lane_shade_t next_shade[Npipe];

  task automatic send_token(lane_meta_t meta);
    @(posedge clk);
    #1;
    in_valid = 1'b1;
    in_meta  = meta;
    for (int lane = 0; lane < Npipe; lane++) in_shade[lane] = next_shade[lane];
    slot++;
  endtask

  // Send a bubble: idle, a scrub token, or a report slot of poisoned bricks that no sample
  // needs, with its other fields drawn at random, which the compositor must ignore
  task automatic send_scrub_or_idle();
    lane_meta_t meta;
    case ($urandom_range(0, 2))
      0: send_idle();
      1: begin
        meta = '0;
        meta.kind = TOK_SCRUB;
        send_token(meta);
      end
      default: begin
        meta = lane_meta_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom,
                             $urandom, $urandom, $urandom, $urandom});
        meta.kind = TOK_REPORT;
        meta.strip_seq = STRIP_SEQ_W'(strip_seq);
        meta.block_poison = '0;
        meta.block_poison.valid = 1'b1;
        meta.block_poison.bz = BRICK_IDX_W'($urandom_range(0, 15));
        meta.block_poison.by = BRICK_IDX_W'($urandom_range(0, 3));
        meta.block_poison.bx = BRICK_IDX_W'($urandom_range(0, 15));
        meta.block_poison.mask = WINDOW_BRICKS'($urandom_range(1, (1 << ((StripW + 14) / 4)) - 1));
        report_slots++;
        send_token(meta);
      end
    endcase
  endtask

  bit dense = 1'b0;
  bit narrow = 1'b0;
  bit hollow = 1'b0;
  bit poison = 1'b0;
  bit directed = 1'b0;
  bit drain_abort = 1'b0;
  int row_strip[RingRows];
  int row_v[RingRows];
  bit poisoned_rays[longint];
  int poison_reads = 0;
  int poison_events = 0;
  int poison_pass_reads = 0;
  longint unsigned start_slot = 0;
  int start_row = -1;
  longint unsigned group_slot = 0;
  int group_row = -1;
  int group_plane = -1;

  // Shear the volume across the base plane, as the view setup does at SS 1
  // Samples exist only inside the sheared footprint, so the compositor's trailing-edge
  // rules of the early strip stop see a consistent geometry.
  longint geo_x0 = 0;
  longint geo_y0 = 0;
  longint geo_dax = 0;
  longint geo_day = 0;
  int geo_nx = 1;
  int geo_ny = 1;

  // Owned box of the subvolume a partial pass renders: cells x0 to x1 - 1, y0 to y1 - 1 and
  // planes z0 to z1 - 1 (SS 1)
  bit box_on = 1'b0;
  int box_x0 = 0;
  int box_x1 = 1;
  int box_y0 = 0;
  int box_y1 = 1;
  int box_z0 = 0;
  int box_z1 = 1;

  function automatic void shear_axis(int size, int planes, output longint step,
                                     output int extent, output longint origin);
    longint drift;
    step = $urandom_range(0, 3) == 0 ? 0 : longint'($urandom_range(0, 1 << 28));
    if ($urandom_range(0, 1) == 0) step = -step;
    drift = ((step < 0 ? -step : step) * (planes - 1) + (1 << 28) - 1) >>> 28;
    extent = size - int'(drift);
    if (extent < 1) begin
      step = 0;
      extent = size;
    end
    origin = -(longint'(1) << 27) - (step > 0 ? step * (planes - 1) : 0);
  endfunction

  function automatic void set_geometry(int width, int height, int planes);
    shear_axis(width, planes, geo_dax, geo_nx, geo_x0);
    shear_axis(height, planes, geo_day, geo_ny, geo_y0);
    job.desc.ss_log2 = 2'd0;
    job.setup.px = DIM_W'(geo_nx);
    job.setup.py = DIM_W'(geo_ny);
    job.setup.pz = DIM_W'(planes);
    job.setup.dax = pos_t'(geo_dax);
    job.setup.day = pos_t'(geo_day);
    job.setup.sx = shear_t'(geo_dax >>> 4);
    job.setup.sy = shear_t'(geo_day >>> 4);
    $display("  volume %0d x %0d, shear %0d and %0d per plane (Q.28)", geo_nx, geo_ny, geo_dax,
             geo_day);
  endfunction

  function automatic bit sample_exists(int u, int v, int m);
    longint x;
    longint y;
    x = (longint'(u) <<< 28) + geo_x0 + longint'(m) * geo_dax;
    y = (longint'(v) <<< 28) + geo_y0 + longint'(m) * geo_day;
    if (box_on && ((box_x0 > 0 && x < (longint'(box_x0) <<< 28)) ||
                   (box_x1 < geo_nx && x >= (longint'(box_x1) <<< 28)) ||
                   (box_y0 > 0 && y < (longint'(box_y0) <<< 28)) ||
                   (box_y1 < geo_ny && y >= (longint'(box_y1) <<< 28)) ||
                   m < box_z0 || m >= box_z1)) begin
      return 1'b0;
    end
    return x >= -(longint'(1) << 27) && x < (longint'(geo_nx) <<< 28) - (longint'(1) << 27) &&
        y >= -(longint'(1) << 27) && y < (longint'(geo_ny) <<< 28) - (longint'(1) << 27);
  endfunction

  // Draw the owned box of a partial pass
  function automatic void draw_box(int planes);
    box_x0 = $urandom_range(0, geo_nx - 1);
    box_x1 = $urandom_range(box_x0 + 1, geo_nx);
    box_y0 = $urandom_range(0, geo_ny - 1);
    box_y1 = $urandom_range(box_y0 + 1, geo_ny);
    box_z0 = $urandom_range(0, planes - 1);
    box_z1 = $urandom_range(box_z0 + 1, planes);
  endfunction

  function automatic lane_shade_t random_shade(bit exists);
    lane_shade_t shade;
    shade.take = exists && (dense || $urandom_range(0, 9) != 0);
    shade.poisoned = 1'b0;
    shade.index = $urandom_range(0, 3) == 0 ? 12'($urandom_range(0, 7)) : 12'($urandom);
    case (dense ? 0 : $urandom_range(
        0, 3
    ))
      0: shade.alpha = 12'hFFF;
      1: shade.alpha = 12'($urandom_range(0, 64));
      default: shade.alpha = 12'($urandom);
    endcase
    shade.red   = 12'($urandom);
    shade.green = 12'($urandom);
    shade.blue  = 12'($urandom);
    return shade;
  endfunction

  bit plain_desc = 1'b0;

  // Offer a strip descriptor and wait for it to be taken
  task automatic send_desc(int strip, int width, int v_first, int v_last, int base, bit partial,
                           bit live = 1'b1);
    strip_desc = '0;
    strip_desc.strip_seq = STRIP_SEQ_W'(strip_seq);
    strip_desc.strip = STRIP_IDX_W'(strip);
    strip_desc.u_first = BP_COORD_W'(strip * StripW);
    strip_desc.u_last = BP_COORD_W'((strip + 1) * StripW < width ? (strip + 1) * StripW - 1 :
                                    width - 1);
    strip_desc.v_first = BP_COORD_W'(v_first);
    strip_desc.v_last = BP_COORD_W'(v_last);
    strip_desc.acc_row_first = ACC_ROW_W'(base);
    strip_desc.partial = partial;
    strip_desc.live = live || !partial;
    if (box_on) box_of_seq[strip_seq] = 1'b1;
    strip_desc.subvol = box_on ? '{
        org_x: DIM_W'(box_x0),
        org_y: DIM_W'(box_y0),
        org_z: DIM_W'(box_z0),
        size_x: DIM_W'(box_x1 - box_x0),
        size_y: DIM_W'(box_y1 - box_y0),
        size_z: DIM_W'(box_z1 - box_z0)
    } : '{0, 0, 0, job.setup.px, job.setup.py, job.setup.pz};
    strip_desc_valid = 1'b1;
    while (!strip_desc_ready) send_idle();
    send_idle();
    strip_desc_valid = 1'b0;
  endtask

  // Issue one strip in layer, block, plane, beam and group order
  task automatic run_strip(int strip, int planes, int width, int height, bit stop_early,
                           output bit stopped, input bit partial = 1'b0, input int v_first = 0,
                           input int v_last = -1, input bit live = 1'b1);
    int base;
    int layer_planes;
    int first_group;
    int last_group;
    int groups_in;
    int row;
    bit pass_start;
    lane_meta_t meta;
    int rows;
    stopped = 1'b0;
    if (v_last < 0) v_last = height - 1;
    rows = v_last - v_first + 1;

    if (partial && !live) begin
      // Announce a strip that fetched no brick at its end, without samples, as the issue
      // stage does
      while (strip_ends.size() >= 8) begin
        while (strip_ends.size() > 0 && ((dut.u_strips.free_count_q - strip_ends[0]) & 11'h400) == 0) begin
          void'(strip_ends.pop_front());
        end
        send_idle();
      end
      base = alloc_count % RingRows;
      send_desc(strip, width, v_first, v_last, base, 1'b1, 1'b0);
      alloc_count += rows;
      strip_ends.push_back(alloc_count);
      meta = '0;
      meta.kind = TOK_STRIP_END;
      meta.acc_row = ACC_ROW_W'(base);
      meta.u0 = BP_COORD_W'(strip * StripW);
      meta.strip_seq = STRIP_SEQ_W'(strip_seq);
      meta.strip = STRIP_IDX_W'(strip);
      send_token(meta);
      strip_seq++;
      return;
    end else if (partial) begin
      // Announce the strip, then wait for its rows to load
      while (strip_ends.size() >= 4) begin
        while (strip_ends.size() > 0 && ((dut.u_strips.free_count_q - strip_ends[0]) & 11'h400) == 0) begin
          void'(strip_ends.pop_front());
        end
        send_idle();
      end
      base = alloc_count % RingRows;
      send_desc(strip, width, v_first, v_last, base, 1'b1);
      alloc_count += rows;
      while (((free_row + RingRows) & 11'h7FF) != (alloc_count & 11'h7FF)) send_idle();
    end else begin
      // Announce a plain strip as the issue stage does, in some jobs
      if (plain_desc) send_desc(strip, width, 0, height - 1, alloc_count % RingRows, 1'b0);

      // Wait for ring rows and a drain slot
      while (((alloc_count + height - free_row) & 11'h7FF) > RingRows || strip_ends.size() >= 4)
      begin
        while (strip_ends.size() > 0 && ((free_row - strip_ends[0]) & 11'h400) == 0) begin
          void'(strip_ends.pop_front());
        end
        send_idle();
      end
      base = alloc_count % RingRows;
      alloc_count += height;
    end
    for (int v = v_first; v <= v_last; v++) begin
      row_strip[(base+v-v_first)%RingRows] = strip;
      row_v[(base+v-v_first)%RingRows] = v;
    end
    strip_ends.push_back(alloc_count);
    groups_in = 0;
    for (int group = 0; group < Groups; group++) begin
      if (strip * StripW + group * Npipe < width) groups_in++;
    end
    layer_planes = narrow || hollow ? 1 : $urandom_range(1, 4);
    strip_base = base;
    strip_height = rows;
    strip_v0 = v_first;
    strip_seq_now = strip_seq;
    strip_of_seq[strip_seq] = strip;
    strip_now = strip;

    for (int layer_start = 0; layer_start < planes; layer_start += layer_planes) begin
      for (int block = v_first; block <= v_last; block += 4) begin
        for (int m = layer_start; m < planes && m < layer_start + layer_planes; m++) begin
          for (int v = block; v <= v_last && v < block + 4; v++) begin
            bit beam_has_sample;
            if (!dense && $urandom_range(0, 9) == 0) continue;

            // Leave out most beams without a sample in the strip, as the issue stage does,
            // so that some rows are never written
            beam_has_sample = 1'b0;
            for (int u = strip * StripW; u < (strip + 1) * StripW && u < width; u++) begin
              if (sample_exists(u, v, m)) beam_has_sample = 1'b1;
            end
            if (!beam_has_sample && $urandom_range(0, 3) != 0) continue;
            first_group = dense || hollow ? 0 : $urandom_range(0, groups_in - 1);
            last_group = dense || hollow ? groups_in - 1 :
                $urandom_range(first_group, groups_in - 1);
            for (int group = first_group; group <= last_group; group++) begin
              while (last_slot.exists(
                  v
              ) && last_slot[v].exists(
                  group
              ) && slot + 1 - last_slot[v][group] < 4) begin
                send_idle();
              end
              if ($urandom_range(0, 19) == 0) send_scrub_or_idle();

              // Leave out a leading group, as the gradient unit drops a group left of the volume
              if (hollow && group == first_group && group < last_group) begin
                if ($urandom_range(0, 1) == 0) begin
                  send_idle();
                  continue;
                end
              end

              // Keep the issue rule: a pass that starts right after another pass start
              // needs a row of the other parity, else one cycle stays empty. A group after
              // a gap starts a pass of its own.
              row = (base + v - v_first) % RingRows;
              pass_start = !(slot == group_slot && row == group_row && m == group_plane);
              if (pass_start && slot == start_slot && start_row % 2 == row % 2) begin
                send_idle();
              end
              meta = '0;
              meta.kind = TOK_GROUP;
              meta.m = PLANE_W'(m);
              meta.v = BP_COORD_W'(v);
              meta.u0 = BP_COORD_W'(strip * StripW + group * Npipe);
              meta.group = GROUP_IDX_W'(group);
              meta.acc_row = ACC_ROW_W'((base + v - v_first) % RingRows);
              meta.strip_seq = STRIP_SEQ_W'(strip_seq);
              meta.strip = STRIP_IDX_W'(strip);
              meta.fx_exact = pos_t'(geo_x0 + longint'(m) * geo_dax);
              meta.fy_exact = pos_t'(geo_y0 + longint'(m) * geo_day);
              meta.first_plane = m == 0;
              meta.last_plane = m == planes - 1;
              for (int lane = 0; lane < Npipe; lane++) begin
                int u;
                ray_t ray_before;
                ray_t ray_after;
                u = strip * StripW + group * Npipe + lane;
                next_shade[lane] = random_shade(u < width && sample_exists(u, v, m));
                ray_before = rays.exists(ray_key(u, v)) ? rays[ray_key(u, v)] : '{0, 0, 0, 0};
                model_sample(u, v, next_shade[lane], job.desc.mode, job.desc.threshold);
                ray_after = rays.exists(ray_key(u, v)) ? rays[ray_key(u, v)] : '{0, 0, 0, 0};

                // Check that a group after the strip's stop changes no ray
                if (done_seen.exists(strip_seq) && (ray_after.red != ray_before.red ||
                    ray_after.green != ray_before.green || ray_after.blue != ray_before.blue ||
                    ray_after.alpha != ray_before.alpha)) begin
                  $error("strip %0d reported done, but ray (%0d, %0d) still takes a sample on plane %0d",
                         strip, u, v, m);
                  errors++;
                end
              end
              send_token(meta);
              samples += Npipe;
              last_slot[v][group] = slot;
              if (pass_start) begin
                start_slot = slot;
                start_row  = row;
              end
              group_slot  = slot;
              group_row   = row;
              group_plane = m;
              if (stop_early && (poison ? poison_reads > 0 : $urandom_range(0, 299) == 0)) begin
                stopped = 1'b1;
                return;
              end
            end
          end
        end
      end
    end
    last_slot.delete();

    strip_now = -1;
    meta = '0;
    meta.kind = TOK_STRIP_END;
    meta.acc_row = ACC_ROW_W'(base);
    meta.u0 = BP_COORD_W'(strip * StripW);
    meta.strip_seq = STRIP_SEQ_W'(strip_seq);
    meta.strip = STRIP_IDX_W'(strip);
    send_token(meta);
    strip_seq++;
  endtask

  // Compare every base-plane pixel with the model
  task automatic check_image(int width, int height);
    int bad;
    bad = 0;
    for (int v = 0; v < height; v++) begin
      for (int u = 0; u < width; u++) begin
        ray_t want;
        logic [63:0] got;
        logic [63:0] expected;
        longint unsigned addr;
        if (poisoned_rays.exists(ray_key(u, v))) continue;
        want = rays.exists(ray_key(u, v)) ? rays[ray_key(u, v)] : '{0, 0, 0, 0};
        expected = {16'(want.alpha), 16'(want.blue), 16'(want.green), 16'(want.red)};
        addr = job.desc.bp_base + longint'(v) * job.desc.bp_pitch + longint'(u) * 8;
        for (int index = 0; index < 8; index++) begin
          if (!memory.exists(addr + index)) begin
            got = 'x;
            break;
          end
          got[8*index+:8] = memory[addr+index];
        end
        if (got !== expected) begin
          if (bad < 10) $error("pixel (%0d, %0d): got %h, expected %h", u, v, got, expected);
          bad++;
        end
      end
    end
    errors += bad;
    $display("  %0d x %0d pixels checked, %0d of them poisoned, %0d wrong", width, height,
             poisoned_rays.size(), bad);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) send_idle();
  endtask

  // One job; an aborted job is only checked for a clean recovery
  task automatic run_job(int index, bit do_abort, bit do_reset);
    int width;
    int height;
    int planes;
    int strips;
    bit stopped;
    lane_meta_t meta;
    longint unsigned start;
    string kind;

    width  = dense ? 2 * StripW : $urandom_range(1, 3 * StripW);
    height = $urandom_range(0, 2) == 0 ? $urandom_range(1, 6) : $urandom_range(1, RingRows);
    planes = dense ? 4 : $urandom_range(1, 8);
    if (narrow || hollow) begin
      width  = hollow ? 2 * Npipe : Npipe;
      height = RingRows;
      planes = 32;
    end
    if (poison || drain_abort) begin
      width  = $urandom_range(StripW + 1, 3 * StripW);
      height = $urandom_range(8, RingRows);
      planes = $urandom_range(2, 8);
    end
    strips = (width + StripW - 1) / StripW;
    job = '0;
    job.desc.mode = render_mode_e'($urandom_range(0, 4) < 3 ? 0 : $urandom_range(1, 2));
    job.desc.threshold = $urandom_range(0, 1) ? 12'hFFF : 12'($urandom_range(0, 4095));
    if (dense) begin
      job.desc.mode = MODE_COMPOSITE;
      job.desc.threshold = 12'd2000;
    end
    job.desc.bp_base = 40'h10_0000_0000 + 40'(index) * 40'h10_0000 +
        40'($urandom_range(0, 300)) * 16;
    job.desc.bp_pitch = 32'((width * 8 + 15) / 16 * 16 + 16 * $urandom_range(0, 3));
    job.setup.bp_width = BP_COORD_W'(width);
    job.setup.bp_height = BP_COORD_W'(height);
    set_geometry(width, height, planes);
    check_base = job.desc.bp_base;
    check_pitch = job.desc.bp_pitch;
    check_width = width;
    check_height = height;
    rays.delete();
    poisoned_rays.delete();
    poison_reads = 0;
    poison_events = 0;
    poison_pass_reads = 0;
    poison_overwrites = 0;
    poison_late = 1'b0;
    retire_poison();
    model_signature = '0;
    if (dense) kind = ", opaque";
    else if (narrow) kind = ", one group";
    else if (hollow) kind = ", leading groups left out";
    else if (poison) kind = ", double-bit error";
    else if (drain_abort) kind = ", abort at a drained row";
    $display("job %0d: %s threshold %0d, %0d x %0d, %0d planes, %0d strips%s%s%s%s", index,
             job.desc.mode.name(), job.desc.threshold, width, height, planes, strips,
             do_abort ? ", aborted" : "", do_reset ? ", reset" : "", kind,
             plain_desc ? ", strip descriptors" : "");

    @(posedge clk);
    #1;
    job_start = 1'b1;
    @(posedge clk);
    #1;
    job_start = 1'b0;
    start = cycle;
    job_started = cycle;

    for (int strip = 0; strip < strips; strip++) begin
      poison_late = strip == strips - 1;
      run_strip(strip, planes, width, height, (do_abort && !drain_abort) || do_reset, stopped);
      if (stopped) break;
    end
    strip_now = -1;

    if (do_reset) begin
      // Reset in mid-traffic and restart the ring
      wait_cycles($urandom_range(0, 40));
      rst_n = 1'b0;
      in_valid = 1'b0;
      wait_cycles(3);
      rst_n = 1'b1;
      alloc_count = 0;
      strip_ends.delete();
      memory.delete();
      return;
    end

    if (do_abort) begin
      int waited;

      // Abort after the uncorrectable read, as the abort policy would
      if (poison) begin
        waited = 0;
        while (poison_reads == 0 && waited < 20000) begin
          send_idle();
          waited++;
        end
        if (poison_reads == 0) begin
          $error("the poisoned word was never read");
          errors++;
        end
      end

      // Abort while a drained row waits in the writer, before or in its first burst cycle
      if (drain_abort) begin
        int skip;
        skip   = $urandom_range(0, 3);
        waited = 0;
        while (waited < 20000) begin
          send_idle();
          waited++;
          if (dut.row_freed) begin
            if (skip == 0) break;
            skip--;
          end
        end
        if (waited >= 20000) begin
          $error("no row reached the writer");
          errors++;
        end
        repeat ($urandom_range(1, 2)) @(posedge clk);
      end else begin
        wait_cycles($urandom_range(0, 20));
        @(posedge clk);
      end

      #1;
      in_valid = 1'b0;
      abort = 1'b1;
      @(posedge clk);
      #1;
      abort  = 1'b0;
      waited = 0;
      while (!abort_done) begin
        @(posedge clk);
        if (++waited > 5000) $fatal(1, "abort not done after %0d cycles", waited);
      end
      #1;
      if (outstanding != 0) begin
        $error("abort done with %0d bursts outstanding", outstanding);
        errors++;
      end
      alloc_count = free_row;
      strip_ends.delete();
      $display("  abort done after %0d cycles", cycle - start);
      if (poison) check_poison();
      return;
    end

    meta = '0;
    meta.kind = TOK_JOB_END;
    send_token(meta);
    @(posedge clk);
    #1;
    in_valid = 1'b0;
    while (!writes_done) @(posedge clk);
    #1;
    if (outstanding != 0) begin
      $error("writes done with %0d bursts outstanding", outstanding);
      errors++;
    end
    if (signature !== model_signature) begin
      $error("write signature %h, expected %h", signature, model_signature);
      errors++;
    end
    $display("  done after %0d cycles, signature %h", cycle - start, signature);
    if (poison) check_poison();
    check_image(width, height);
    strip_ends.delete();
  endtask

  // ---------------------------------------------------------------------
  // Supervolume jobs
  // ---------------------------------------------------------------------

  // Beats of one strip row
  function automatic int strip_beats(int strip, int width);
    int cols;
    cols = width - strip * StripW < StripW ? width - strip * StripW : StripW;
    return (cols + 1) / 2;
  endfunction

  // Sum the beats of the base plane as the warp stage reads them back
  function automatic logic [31:0] readback_sum(int width, int height);
    logic [31:0] sum;
    longint unsigned addr;
    sum = '0;
    for (int v = 0; v < height; v++) begin
      for (int beat = 0; beat < (width + 1) / 2; beat++) begin
        addr = job.desc.bp_base + longint'(v) * job.desc.bp_pitch + 16 * longint'(beat);
        sum  = sum + beat_hash(addr, memory_beat(addr));
      end
    end
    return sum;
  endfunction

  task automatic setup_super_job(int index, output int width, output int height,
                                 input bit composite = 1'b0);
    width  = $urandom_range(1, 3 * StripW);
    height = $urandom_range(1, RingRows);
    job = '0;
    job.desc.mode = render_mode_e'($urandom_range(0, 4) < 3 ? 0 : $urandom_range(1, 2));
    job.desc.threshold = $urandom_range(0, 1) ? 12'hFFF : 12'($urandom_range(0, 4095));
    if (composite) job.desc.mode = MODE_COMPOSITE;
    job.desc.supervolume = 1'b1;
    job.desc.bp_base = 40'h20_0000_0000 + 40'(index) * 40'h10_0000 +
        40'($urandom_range(0, 300)) * 16;
    job.desc.bp_pitch = 32'((width * 8 + 15) / 16 * 16 + 16 * $urandom_range(0, 3));
    job.setup.bp_width = BP_COORD_W'(width);
    job.setup.bp_height = BP_COORD_W'(height);
    check_base = job.desc.bp_base;
    check_pitch = job.desc.bp_pitch;
    check_width = width;
    check_height = height;
    rays.delete();
    poisoned_rays.delete();
    model_signature = '0;
    read_errors = 0;
    part_events = 0;
    @(posedge clk);
    #1;
    job_start = 1'b1;
    @(posedge clk);
    #1;
    job_start = 1'b0;
    job_started = cycle;
  endtask

  // Render each strip in several passes over random row ranges, as subvolumes do
  // Strips drawn dark (dark_rate in percent) fetched no brick, so they neither load nor
  // store, and the partial reads and base-plane writes must count the live strips' beats alone
  task automatic run_super_job(int index, bit tamper, int error_rate, int dark_rate = 0,
                               bit composite = 1'b0);
    int width;
    bit live;
    int dark_strips;
    int beats_expected;
    int reads_at_start;
    int writes_at_start;
    int height;
    int planes;
    int passes;
    int strips;
    int v_first;
    int v_last;
    int reads_before;
    bit stopped;
    lane_meta_t meta;
    longint unsigned start;
    logic [31:0] readback;

    start = cycle;
    setup_super_job(index, width, height, composite);
    planes = $urandom_range(1, 6);
    passes = $urandom_range(2, 3);
    set_geometry(width, height, planes);
    strips = (width + StripW - 1) / StripW;
    read_error_rate = error_rate;
    reads_before = read_bursts;
    reads_at_start = read_beats;
    writes_at_start = write_beats;
    dark_strips = 0;
    beats_expected = 0;
    $display("job %0d: supervolume %s threshold %0d, %0d x %0d, %0d passes of %0d strips%s%s%s",
             index, job.desc.mode.name(), job.desc.threshold, width, height, passes, strips,
             tamper ? ", stored result changed" : "", error_rate > 0 ? ", read errors" : "",
             dark_rate > 0 ? ", dark strips" : "");

    for (int pass = 0; pass < passes; pass++) begin
      // Own only a box of the volume in most passes, as a subvolume does
      box_on = $urandom_range(0, 3) != 0;
      if (box_on) begin
        draw_box(planes);
        $display("  pass %0d owns cells %0d to %0d, rows %0d to %0d, planes %0d to %0d", pass,
                 box_x0, box_x1 - 1, box_y0, box_y1 - 1, box_z0, box_z1 - 1);
      end
      for (int strip = 0; strip < strips; strip++) begin
        v_first = 0;
        v_last  = height - 1;
        if (!tamper && $urandom_range(0, 2) != 0) begin
          v_first = $urandom_range(0, height - 1);
          v_last  = $urandom_range(v_first, height - 1);
        end
        live = $urandom_range(1, 100) > dark_rate;
        run_strip(strip, planes, width, height, 1'b0, stopped, 1'b1, v_first, v_last, live);
        if (live) beats_expected += (v_last - v_first + 1) * strip_beats(strip, width);
        else dark_strips++;
      end

      // Change one stored byte before the next pass reloads it
      // A drained row frees its ring row before the writer stores it, so wait for the clear's
      // and the pass's beats themselves. The model's ray takes the same change, because the
      // opaque and done checks follow its alpha.
      if (tamper && pass == 0) begin
        longint unsigned addr;
        int clear_beats;
        int u;
        int v;
        int byte_index;
        ray_t ray;
        clear_beats = 0;
        for (int strip = 0; strip < strips; strip++) begin
          clear_beats += height * strip_beats(strip, width);
        end
        while (dut.u_strips.free_count_q != alloc_count[ACC_ROW_W-1:0] ||
               write_beats - writes_at_start != clear_beats + beats_expected ||
               outstanding != 0 || burst_beats.size() != 0) begin
          send_idle();
        end
        v = $urandom_range(0, height - 1);
        u = $urandom_range(0, width - 1);
        byte_index = $urandom_range(0, 7);
        addr = job.desc.bp_base + longint'(v) * job.desc.bp_pitch + 8 * longint'(u) +
            longint'(byte_index);
        memory[addr] = memory[addr] ^ 8'h10;
        ray = rays.exists(ray_key(u, v)) ? rays[ray_key(u, v)] : '{0, 0, 0, 0};
        case (byte_index / 2)
          0: ray.red ^= 32'h10 << 8 * (byte_index % 2);
          1: ray.green ^= 32'h10 << 8 * (byte_index % 2);
          2: ray.blue ^= 32'h10 << 8 * (byte_index % 2);
          default: ray.alpha ^= 32'h10 << 8 * (byte_index % 2);
        endcase
        rays[ray_key(u, v)] = ray;
      end
    end
    strip_now = -1;
    box_on = 1'b0;

    meta = '0;
    meta.kind = TOK_JOB_END;
    send_token(meta);
    @(posedge clk);
    #1;
    in_valid = 1'b0;
    while (!writes_done) @(posedge clk);
    #1;
    read_error_rate = 0;
    if (outstanding != 0 || ar_queue.size() != 0) begin
      $error("writes done with %0d writes and %0d reads outstanding", outstanding,
             ar_queue.size());
      errors++;
    end
    if (signature !== model_signature) begin
      $error("write signature %h, expected %h", signature, model_signature);
      errors++;
    end
    // An erroring read enters the signature as zero data, so only a clean job must match
    readback = readback_sum(width, height);
    if (read_errors == 0 && (tamper ? signature == readback : signature != readback)) begin
      $error("write signature %h against read-back sum %h%s", signature, readback,
             tamper ? " after a stored result changed" : "");
      errors++;
    end
    if (part_events != read_errors) begin
      $error("%0d read error events for %0d erroring beats", part_events, read_errors);
      errors++;
    end
    for (int strip = 0; strip < strips; strip++) begin
      if (!tamper) writes_at_start += height * strip_beats(strip, width);
    end
    if (!tamper && (read_beats - reads_at_start != beats_expected ||
                    write_beats - writes_at_start != beats_expected)) begin
      $error("%0d partial beats read and %0d stored besides the clear, expected %0d each",
             read_beats - reads_at_start, write_beats - writes_at_start, beats_expected);
      errors++;
    end
    if (dark_strips > 0) $display("  %0d dark strips", dark_strips);
    $display("  done after %0d cycles, %0d partial reads, %0d erroring beats, signature %h",
             cycle - start, read_bursts - reads_before, read_errors, signature);
    if (!tamper) check_image(width, height);
    strip_ends.delete();
  endtask

  // Abort a supervolume job in its clear or in its first partial load
  task automatic run_super_abort(int index, bit during_clear);
    int width;
    int height;
    int waited;
    int reads_before;
    bit busy;

    setup_super_job(index, width, height);
    job.setup.px = DIM_W'(1);
    job.setup.py = DIM_W'(1);
    job.setup.pz = DIM_W'(1);
    $display("job %0d: supervolume, %0d x %0d, aborted during the %s", index, width, height,
             during_clear ? "clear" : "first load");
    if (during_clear) begin
      wait_cycles($urandom_range(2, 12));
      busy = dut.u_strips.u_load.u_clear.active_q || dut.u_strips.u_load.u_clear.wait_q;
    end else begin
      while (!dut.u_strips.clear_done) send_idle();
      reads_before = read_bursts;
      strip_desc = '0;
      strip_desc.strip_seq = STRIP_SEQ_W'(strip_seq);
      strip_desc.u_last = BP_COORD_W'(width < StripW ? width - 1 : StripW - 1);
      strip_desc.v_last = BP_COORD_W'(height - 1);
      strip_desc.acc_row_first = ACC_ROW_W'(alloc_count % RingRows);
      strip_desc.partial = 1'b1;
      strip_desc.live = 1'b1;
      strip_desc.subvol = '{0, 0, 0, 1, 1, 1};
      strip_desc_valid = 1'b1;
      while (!strip_desc_ready) send_idle();
      send_idle();
      strip_desc_valid = 1'b0;
      strip_seq++;
      waited = 0;
      while (read_bursts == reads_before && waited < 5000) begin
        send_idle();
        waited++;
      end
      wait_cycles($urandom_range(0, 6));
      busy = ar_queue.size() != 0 || dut.u_strips.u_load.bursts_q != 0;
    end
    if (!busy) begin
      $error("abort came after the %s had finished", during_clear ? "clear" : "load");
      errors++;
    end

    abort = 1'b1;
    @(posedge clk);
    #1;
    abort  = 1'b0;
    waited = 1;
    while (!abort_done) begin
      @(posedge clk);
      #1;
      waited++;
      if (waited > 1500) $fatal(1, "abort not done after %0d cycles", waited);
    end
    if (outstanding != 0 || ar_queue.size() != 0) begin
      $error("abort done with %0d writes and %0d reads outstanding", outstanding,
             ar_queue.size());
      errors++;
    end
    alloc_count = dut.u_strips.free_count_q;
    strip_ends.delete();
    $display("  abort done after %0d cycles", waited);
  endtask

  // Count read error events and check their burst address

  always @(posedge clk) begin
    if (rst_n) begin
      if (part_evt.uncorrected != 0) begin
        part_events++;
        if (event_index_due.size() == 0 || part_evt.array_id != ARR_AXI_SHARED ||
            part_evt.index != 32'(event_index_due[0] >> 4)) begin
          $error("read error event with index %h", part_evt.index);
          errors++;
        end
        if (event_index_due.size() > 0) void'(event_index_due.pop_front());
      end
    end else begin
      event_index_due.delete();
    end
  end

  // Count the hazard cases the test reached
  int pushes = 0;
  int captures = 0;
  int buffer_reads = 0;
  int early_forwards = 0;
  int four_cycle_returns = 0;
  int drain_overlaps = 0;
  int buffer_peak = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.push) pushes++;
      if (dut.is_group[dut.StData] && dut.ctl_q[dut.StData].first && dut.capture[dut.StData])
        captures++;
      for (int slot = 0; slot < dut.BufDepth; slot++) begin
        if (dut.is_group[dut.StData] && dut.ctl_q[dut.StData].first && dut.buf_valid_q[slot] &&
            dut.buf_row_q[slot] == dut.ctl_q[dut.StData].row)
          buffer_reads++;
      end
      for (int ahead = 0; ahead < 4; ahead++) begin
        if (dut.is_group[dut.StBase] && dut.is_group[dut.StEarly+ahead] &&
            dut.ctl_q[dut.StEarly+ahead].row == dut.ctl_q[dut.StBase].row &&
            dut.ctl_q[dut.StEarly+ahead].group == dut.ctl_q[dut.StBase].group) begin
          early_forwards++;
          if (ahead == 0) four_cycle_returns++;
          break;
        end
      end
      if (dut.drain_read && dut.is_group[0]) drain_overlaps++;
      if (dut.u_strips.u_load.state_q == LoadRowState && dut.u_strips.u_load.order_blocked) order_waits++;
      if (dut.u_strips.load_hold && !dut.u_strips.u_load.issue) drain_holds++;
      if ($countones(dut.buf_valid_q) > buffer_peak) buffer_peak = $countones(dut.buf_valid_q);
      if (dut.push && !dut.push_hit && dut.buf_valid_q == '1 && !dut.retire) begin
        $error("accumulator write buffer full, a row write is lost");
        errors++;
      end
    end
  end

  // Ask for opaque flags of the strip being issued; a row reported opaque must have every
  // ray of the strip at the threshold in the model, which runs ahead of the compositor
  int strip_now = -1;
  int strip_base = 0;
  int strip_height = 0;
  int strip_v0 = 0;
  int strip_seq_now = 0;
  int opaque_rows = 0;
  int query_v[$];
  int query_strip[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (opq_rsp_valid) begin
        int v;
        int strip;
        v = query_v.pop_front();
        strip = query_strip.pop_front();
        if (opq_rsp_rays != '0) opaque_rows++;
        for (int ray = 0; ray < StripW; ray++) begin
          int   u;
          ray_t state;
          u = strip * StripW + ray;
          if (!opq_rsp_rays[ray] || u >= check_width || poisoned_rays.exists(ray_key(u, v)))
            continue;
          state = rays.exists(ray_key(u, v)) ? rays[ray_key(u, v)] : '{0, 0, 0, 0};
          if (job.desc.mode != MODE_COMPOSITE || (state.alpha >> 4) < job.desc.threshold) begin
            $error("ray %0d of beam %0d reported opaque with alpha %h", u, v, state.alpha);
            errors++;
          end
        end
      end
      #1;
      query_valid = strip_now >= 0 && $urandom_range(0, 1) == 0;
      if (query_valid) begin
        int v;
        v = $urandom_range(0, strip_height - 1);
        query_beam = BP_COORD_W'(strip_v0 + v);
        query_seq = STRIP_SEQ_W'(strip_seq_now);
        query_v.push_back(strip_v0 + v);
        query_strip.push_back(strip_now);
      end
    end else begin
      query_v.delete();
      query_strip.delete();
      query_valid = 1'b0;
    end
  end

  // A strip may be reported done only in composite mode. The stimulus checks that no
  // group sent after the report changes a ray of the strip.
  int strip_of_seq[int];
  bit box_of_seq[int];
  int strips_done = 0;
  int box_strips_done = 0;
  bit done_seen[int];

  always @(posedge clk) begin
    if (rst_n && strip_done && !done_seen.exists(int'(strip_done_seq))) begin
      done_seen[int'(strip_done_seq)] = 1'b1;
      strips_done++;
      if (box_of_seq.exists(int'(strip_done_seq))) box_strips_done++;
      if (!strip_of_seq.exists(int'(strip_done_seq)) || job.desc.mode != MODE_COMPOSITE) begin
        $error("strip sequence %0d reported done outside a composite strip", strip_done_seq);
        errors++;
      end
    end
  end

  // Flip single bits in written accumulator words while flips are on; every read must
  // correct them, and no event may come otherwise
  bit flips_on = 1'b0;
  int flips = 0;
  int corrected_events = 0;
  int flipped_rows[int];

  always @(posedge clk) begin
    if (rst_n) begin
      foreach (ecc_acc[index]) begin
        if (ecc_acc[index].corrected && flips == 0) begin
          $error("unexpected corrected event on accumulator array %0d", index);
          errors++;
        end
        if (ecc_acc[index].corrected) corrected_events++;
      end
      if (flips_on && $urandom_range(0, 39) == 0) begin
        int row;
        int bit_index;
        row = 2 * $urandom_range(0, RingRows / 2 - 1);
        if (dut.fresh_q[row] != '1 && !flipped_rows.exists(row)) begin
          flipped_rows[row] = 1;
          bit_index = $urandom_range(0, dut.g_lane[0].u_lane.PartW - 1);
          if ($urandom_range(0, 1) == 0) begin
            dut.g_lane[0].u_lane.g_bank[0].g_part[0].u_bank.flip_bit(row / 2, bit_index);
          end else begin
            dut.g_lane[0].u_lane.g_bank[0].g_part[Parts-1].u_bank.flip_bit(row / 2, bit_index);
          end
          flips++;
        end
      end
    end
  end

  // Flip two bits of one written accumulator word in a poisoned job, then follow the word
  // until it is written again: each read must give one uncorrectable event two cycles later
  // and the poison flag one cycle after that, and the read's rays are left out of the image
  // check. Flips happen at the falling edge, so they never race a read.
  bit poison_armed = 1'b0;
  int poison_lane;
  int poison_bank;
  int poison_part;
  int poison_addr;
  int poison_overwrites = 0;
  bit poison_late = 1'b0;
  int stale_rows[$];
  longint unsigned uncorrected_due[$];
  bit part_uncorrected_seen = 1'b0;
  bit pass_read_seen = 1'b0;

  task automatic flip_accumulator(int lane, int bank, int part, int addr, int bitpos);
    if (lane == 0 && bank == 0 && part == 0)
      dut.g_lane[0].u_lane.g_bank[0].g_part[0].u_bank.flip_bit(addr, bitpos);
    if (lane == 0 && bank == 0 && part != 0)
      dut.g_lane[0].u_lane.g_bank[0].g_part[Parts-1].u_bank.flip_bit(addr, bitpos);
    if (lane == 0 && bank == 1 && part == 0)
      dut.g_lane[0].u_lane.g_bank[1].g_part[0].u_bank.flip_bit(addr, bitpos);
    if (lane == 0 && bank == 1 && part != 0)
      dut.g_lane[0].u_lane.g_bank[1].g_part[Parts-1].u_bank.flip_bit(addr, bitpos);
    if (lane != 0 && bank == 0 && part == 0)
      dut.g_lane[Npipe-1].u_lane.g_bank[0].g_part[0].u_bank.flip_bit(addr, bitpos);
    if (lane != 0 && bank == 0 && part != 0)
      dut.g_lane[Npipe-1].u_lane.g_bank[0].g_part[Parts-1].u_bank.flip_bit(addr, bitpos);
    if (lane != 0 && bank == 1 && part == 0)
      dut.g_lane[Npipe-1].u_lane.g_bank[1].g_part[0].u_bank.flip_bit(addr, bitpos);
    if (lane != 0 && bank == 1 && part != 0)
      dut.g_lane[Npipe-1].u_lane.g_bank[1].g_part[Parts-1].u_bank.flip_bit(addr, bitpos);
  endtask

  // Keep following a flipped word that its job left unwritten, as a stale row
  // A later job may only write it, so it must not block that job's own flip.
  task automatic retire_poison();
    if (poison_armed) begin
      stale_rows.push_back(2 * poison_addr + poison_bank);
      $display("  flipped word of ring row %0d left from an earlier job",
               2 * poison_addr + poison_bank);
    end
    poison_armed = 1'b0;
  endtask

  // Flip two distinct bits of the word of a ring row and follow it
  task automatic arm_poison(int row);
    int first_bit;
    int second_bit;
    poison_lane = $urandom_range(0, 1) == 0 ? 0 : Npipe - 1;
    poison_bank = row % 2;
    poison_part = $urandom_range(0, Parts - 1);
    poison_addr = row / 2;
    first_bit   = $urandom_range(0, dut.g_lane[0].u_lane.PartW - 1);
    do
      second_bit = $urandom_range(0, dut.g_lane[0].u_lane.PartW - 1);
    while (second_bit == first_bit);
    flip_accumulator(poison_lane, poison_bank, poison_part, poison_addr, first_bit);
    flip_accumulator(poison_lane, poison_bank, poison_part, poison_addr, second_bit);
    poison_armed = 1'b1;
  endtask

  // A flipped word that is written over before any read counts no event, which the probe
  // below checks. After one such word, and from the job's last strip on, the job flips only
  // a word that its bank reads at the next edge, so that every poisoned job reads one.
  always @(negedge clk) begin
    if (rst_n && poison && !poison_armed && poison_reads == 0) begin
      if (poison_overwrites == 0 && !poison_late && $urandom_range(0, 59) == 0) begin
        int row;
        // Favour a row of the strip being issued, whose next read is most often a pass read
        if (strip_now >= 0 && $urandom_range(0, 3) != 0) begin
          row = (strip_base + $urandom_range(0, strip_height - 1)) % RingRows;
        end else begin
          row = $urandom_range(0, RingRows - 1);
        end
        if (dut.fresh_q[row] != '1) arm_poison(row);
      end else if ((poison_overwrites > 0 || poison_late) && $urandom_range(0, 3) == 0) begin
        int due_rows[$];

        // Take a read that a bank's registered request makes at the next edge
        due_rows.delete();
        if (dut.g_lane[0].u_lane.g_bank[0].req_q && !dut.g_lane[0].u_lane.g_bank[0].we_q) begin
          due_rows.push_back(2 * int'(dut.g_lane[0].u_lane.g_bank[0].addr_q));
        end
        if (dut.g_lane[0].u_lane.g_bank[1].req_q && !dut.g_lane[0].u_lane.g_bank[1].we_q) begin
          due_rows.push_back(2 * int'(dut.g_lane[0].u_lane.g_bank[1].addr_q) + 1);
        end
        if (due_rows.size() > 0) arm_poison(due_rows[$urandom_range(0, due_rows.size()-1)]);
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      uncorrected_due.delete();
      part_uncorrected_seen = 1'b0;
    end else begin
      logic request;
      logic write;
      int   addr;
      int   ring_row;
      bit   uncorrected;

      // Follow the poisoned word at the bank's registered request, which the RAM sees a
      // cycle after the compositor chose it
      request = poison_bank == 0 ? dut.g_lane[0].u_lane.g_bank[0].req_q : dut.g_lane[0].u_lane.g_bank[1].req_q;
      write = poison_bank == 0 ? dut.g_lane[0].u_lane.g_bank[0].we_q : dut.g_lane[0].u_lane.g_bank[1].we_q;
      addr = int'(poison_bank == 0 ? dut.g_lane[0].u_lane.g_bank[0].addr_q :
                  dut.g_lane[0].u_lane.g_bank[1].addr_q);
      if (poison_armed && request && addr == poison_addr) begin
        if (write) begin
          poison_armed = 1'b0;
          if (poison && poison_reads == 0) poison_overwrites++;
        end else begin
          uncorrected_due.push_back(cycle + RAM_READ_LATENCY + 1);
          ring_row = 2 * poison_addr + poison_bank;
          for (
              int group = poison_part * Groups / Parts;
              group < (poison_part + 1) * Groups / Parts;
              group++
          ) begin
            poisoned_rays[ray_key(row_strip[ring_row]*StripW+group*Npipe+poison_lane,
                                  row_v[ring_row])] = 1'b1;
          end
          poison_reads++;
          if (pass_read_seen) poison_pass_reads++;
        end
      end

      // Check that a stale flipped word is written before any read
      for (int bank = 0; bank < 2; bank++) begin
        request = bank == 0 ? dut.g_lane[0].u_lane.g_bank[0].req_q : dut.g_lane[0].u_lane.g_bank[1].req_q;
        write = bank == 0 ? dut.g_lane[0].u_lane.g_bank[0].we_q : dut.g_lane[0].u_lane.g_bank[1].we_q;
        addr = int'(bank == 0 ? dut.g_lane[0].u_lane.g_bank[0].addr_q :
                    dut.g_lane[0].u_lane.g_bank[1].addr_q);
        ring_row = 2 * addr + bank;
        if (request && ring_row inside {stale_rows}) begin
          if (!write) begin
            $error("row %0d read before it was written", ring_row);
            errors++;
          end
          stale_rows = stale_rows.find(row) with (row != ring_row);
        end
      end

      // Check each uncorrectable event against the reads of the poisoned word
      uncorrected = 1'b0;
      foreach (ecc_acc[index]) begin
        if (ecc_acc[index].uncorrected) begin
          uncorrected = 1'b1;
          poison_events++;
          if (uncorrected_due.size() == 0 || uncorrected_due[0] != cycle ||
              index != 2 * poison_lane + poison_bank ||
              ecc_acc[index].index != 32'(2 * poison_addr + poison_bank) ||
              ecc_acc[index].array_id != ARR_ACCUM) begin
            $error("unexpected uncorrectable event on accumulator array %0d, index %0d", index,
                   ecc_acc[index].index);
            errors++;
          end
        end
      end
      if (uncorrected_due.size() > 0 && uncorrected_due[0] <= cycle) begin
        if (!uncorrected) begin
          $error("read of the poisoned word gave no uncorrectable event");
          errors++;
        end
        void'(uncorrected_due.pop_front());
      end

      // Expect the poison flag with an accumulator event and a cycle after a load's
      if (!directed && poison_used !== (uncorrected || part_uncorrected_seen)) begin
        $error("poison flag %b, expected %b", poison_used, uncorrected || part_uncorrected_seen);
        errors++;
      end
      part_uncorrected_seen = part_evt.uncorrected != 0;
      pass_read_seen = dut.read_now;
    end
  end

  task automatic check_poison();
    if (poison_reads == 0) begin
      $error("the poisoned word was never read");
      errors++;
    end
    if (poison_events != poison_reads) begin
      $error("%0d uncorrectable events for %0d reads of the poisoned word", poison_events,
             poison_reads);
      errors++;
    end
    $display("  %0d reads of the poisoned word (%0d by passes), %0d uncorrectable events,",
             poison_reads, poison_pass_reads, poison_events);
    $display("  %0d flipped words written over before a read", poison_overwrites);
  endtask

  // ---------------------------------------------------------------------
  // Poison of taken samples and of the next brick layer
  // ---------------------------------------------------------------------

  // Directed jobs send one group of beam 0 per step, each on the strip's next plane, and
  // count the poison flags that the step raises within a fixed window
  localparam int StepCycles = 24;
  localparam int LastLane = Npipe - 1;
  localparam int WindowCols = (StripW + 14) / 4;
  localparam int BrickRows = CFG.max_dim / 4;

  int directed_pulses = 0;
  int directed_checks = 0;
  int directed_base = 0;
  int directed_plane = 0;
  int directed_org_y = 0;

  always @(posedge clk) begin
    if (rst_n && directed && poison_used) directed_pulses++;
  end

  function automatic ahead_t ahead_at(int bz, int by_lo, int by_hi, int ix);
    ahead_t ahead;
    ahead = '0;
    ahead.z_ahead = 1'b1;
    ahead.bz = BRICK_IDX_W'(bz);
    ahead.by_lo = BRICK_IDX_W'(by_lo);
    ahead.by_hi = BRICK_IDX_W'(by_hi);
    ahead.ix = COORD_W'(ix);
    return ahead;
  endfunction

  function automatic block_poison_t bricks_at(int bz, int by, int bx,
                                              logic [WINDOW_BRICKS-1:0] mask);
    block_poison_t block;
    block.valid = 1'b1;
    block.bz = BRICK_IDX_W'(bz);
    block.by = BRICK_IDX_W'(by);
    block.bx = BRICK_IDX_W'(bx);
    block.mask = mask;
    return block;
  endfunction

  // Tell whether a taken lane's footprint columns ix + lane .. ix + lane + 3 reach a brick
  function automatic bit brick_needed(int ix, logic [Npipe-1:0] taken, int px, int bx);
    for (int lane = 0; lane < Npipe; lane++) begin
      int first;
      int last;
      if (!taken[lane]) continue;
      first = ix + lane < 0 ? 0 : (ix + lane > px - 1 ? px - 1 : ix + lane);
      last = ix + lane + 3 < 0 ? 0 : (ix + lane + 3 > px - 1 ? px - 1 : ix + lane + 3);
      if (bx >= first / 4 && bx <= last / 4) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Start a directed job of plain strips of two beams over a flat volume
  task automatic start_directed_job(int index, render_mode_e mode, int strips, string what);
    int width;
    width = strips * StripW;
    job = '0;
    job.desc.mode = mode;
    job.desc.threshold = 12'h800;
    job.desc.bp_base = 40'h30_0000_0000 + 40'(index) * 40'h10_0000;
    job.desc.bp_pitch = 32'(width * 8);
    job.setup.bp_width = BP_COORD_W'(width);
    job.setup.bp_height = BP_COORD_W'(2);
    job.setup.px = DIM_W'(width);
    job.setup.py = DIM_W'(2);
    job.setup.pz = DIM_W'(64);
    geo_x0 = -(longint'(1) << 27);
    geo_y0 = -(longint'(1) << 27);
    geo_dax = 0;
    geo_day = 0;
    geo_nx = width;
    geo_ny = 2;
    check_base = job.desc.bp_base;
    check_pitch = job.desc.bp_pitch;
    check_width = width;
    check_height = 2;
    rays.delete();
    poisoned_rays.delete();
    model_signature = '0;
    $display("job %0d: %s threshold %0d, %0d x 2, %0d strips, %s", index, mode.name(),
             job.desc.threshold, width, strips, what);
    directed = 1'b1;
    @(posedge clk);
    #1;
    job_start = 1'b1;
    @(posedge clk);
    #1;
    job_start = 1'b0;
    job_started = cycle;
  endtask

  task automatic finish_directed_job();
    lane_meta_t meta;
    meta = '0;
    meta.kind = TOK_JOB_END;
    send_token(meta);
    @(posedge clk);
    #1;
    in_valid = 1'b0;
    while (!writes_done) @(posedge clk);
    #1;
    if (signature !== model_signature) begin
      $error("write signature %h, expected %h", signature, model_signature);
      errors++;
    end
    check_image(check_width, check_height);
    strip_ends.delete();
    directed = 1'b0;
  endtask

  // Take ring rows for a strip of two beams, as run_strip does for a plain strip
  task automatic open_strip(int strip);
    while (((alloc_count + 2 - free_row) & 11'h7FF) > RingRows || strip_ends.size() >= 4) begin
      while (strip_ends.size() > 0 && ((free_row - strip_ends[0]) & 11'h400) == 0) begin
        void'(strip_ends.pop_front());
      end
      send_idle();
    end
    directed_base = alloc_count % RingRows;
    alloc_count += 2;
    for (int v = 0; v < 2; v++) begin
      row_strip[(directed_base+v)%RingRows] = strip;
      row_v[(directed_base+v)%RingRows] = v;
    end
    strip_ends.push_back(alloc_count);
    strip_of_seq[strip_seq] = strip;
    directed_plane = 0;
  endtask

  task automatic close_strip(int strip);
    lane_meta_t meta;
    meta = '0;
    meta.kind = TOK_STRIP_END;
    meta.acc_row = ACC_ROW_W'(directed_base);
    meta.u0 = BP_COORD_W'(strip * StripW);
    meta.strip_seq = STRIP_SEQ_W'(strip_seq);
    meta.strip = STRIP_IDX_W'(strip);
    send_token(meta);
    strip_seq++;
    wait_cycles(StepCycles);
  endtask

  task automatic expect_poison(int pulses, bit expected, string what);
    directed_checks++;
    $display("  %s: %0d poison flags, expected %0d", what, pulses, expected);
    if (pulses != int'(expected)) begin
      $error("%s: %0d poison flags, expected %0d", what, pulses, expected);
      errors++;
    end
  endtask

  // Send one group of the strip's first lanes on beam 0: take and poisoned by lane, opaque
  // lanes at full opacity, every lane at one index
  task automatic send_step(int strip, logic [Npipe-1:0] take, logic [Npipe-1:0] poisoned,
                           logic [Npipe-1:0] opaque, int index, ahead_t ahead,
                           block_poison_t block, output int pulses);
    lane_meta_t meta;
    int pulses_before;
    meta = '0;
    meta.kind = TOK_GROUP;
    meta.m = PLANE_W'(directed_plane);
    meta.u0 = BP_COORD_W'(strip * StripW);
    meta.acc_row = ACC_ROW_W'(directed_base);
    meta.strip_seq = STRIP_SEQ_W'(strip_seq);
    meta.strip = STRIP_IDX_W'(strip);
    meta.fx_exact = pos_t'(geo_x0);
    meta.fy_exact = pos_t'(geo_y0);
    meta.first_plane = directed_plane == 0;
    meta.org_y = DIM_W'(directed_org_y);
    meta.ahead = ahead;
    meta.block_poison = block;
    for (int lane = 0; lane < Npipe; lane++) begin
      next_shade[lane] = '0;
      next_shade[lane].take = take[lane];
      next_shade[lane].poisoned = poisoned[lane];
      next_shade[lane].index = INDEX_W'(index);
      next_shade[lane].alpha = opaque[lane] ? 12'hFFF : 12'h000;
      model_sample(strip * StripW + lane, 0, next_shade[lane], job.desc.mode, job.desc.threshold);
    end
    pulses_before = directed_pulses;
    send_token(meta);
    for (int lane = 0; lane < Npipe; lane++) next_shade[lane] = '0;
    directed_plane++;
    wait_cycles(StepCycles);
    pulses = directed_pulses - pulses_before;
  endtask

  // A group that names a layer ahead or a block's poisoned bricks and takes no sample
  task automatic step_check(int strip, logic [Npipe-1:0] take, ahead_t ahead,
                            block_poison_t block, bit expected, string what);
    int pulses;
    send_step(strip, take, '0, '0, 0, ahead, block, pulses);
    expect_poison(pulses, expected, what);
  endtask

  task automatic token_check(tok_kind_e kind, block_poison_t block, bit expected, string what);
    lane_meta_t meta;
    int pulses_before;
    meta = '0;
    meta.kind = kind;
    meta.strip_seq = STRIP_SEQ_W'(strip_seq);
    meta.block_poison = block;
    pulses_before = directed_pulses;
    send_token(meta);
    wait_cycles(StepCycles);
    expect_poison(directed_pulses - pulses_before, expected, what);
  endtask

  // Send report slots in consecutive cycles, as a stopped strip releases its blocks, and
  // expect a flag for each one that names a needed brick
  task automatic report_run(int strip);
    lane_meta_t meta;
    int pulses_before;
    int wanted;
    wanted = 0;
    pulses_before = directed_pulses;
    for (int index = 0; index < 8; index++) begin
      bit needed;
      needed = index % 3 == 0;
      meta = '0;
      meta.kind = TOK_REPORT;
      meta.strip_seq = STRIP_SEQ_W'(strip_seq);
      meta.strip = STRIP_IDX_W'(strip);
      meta.block_poison = bricks_at(9, needed ? 2 : 3, needed ? 1 : 4, 20'h1);
      wanted += int'(needed);
      send_token(meta);
    end
    wait_cycles(StepCycles);
    directed_checks++;
    $display("  eight report slots in a row, %0d naming a needed brick: %0d poison flags", wanted,
             directed_pulses - pulses_before);
    if (directed_pulses - pulses_before != wanted) begin
      $error("eight report slots in a row: %0d poison flags, expected %0d",
             directed_pulses - pulses_before, wanted);
      errors++;
    end
  endtask

  // MIP and MinIP take a sample that leaves its ray as it is, and a poisoned one sets the flag
  task automatic run_extreme_job(int index, render_mode_e mode);
    int front;
    int behind;
    int pulses;
    front  = mode == MODE_MIP ? 100 : 50;
    behind = mode == MODE_MIP ? 50 : 100;
    start_directed_job(index, mode, 2, "poisoned samples that keep their ray");
    open_strip(0);
    send_step(0, '1, '0, '0, front, '0, '0, pulses);
    expect_poison(pulses, 1'b0, "front sample");
    send_step(0, '1, '1, '0, behind, '0, '0, pulses);
    expect_poison(pulses, 1'b1, "poisoned sample that keeps its ray");
    send_step(0, '0, '1, '0, front, '0, '0, pulses);
    expect_poison(pulses, 1'b0, "poisoned lanes without take");
    close_strip(0);

    // The footprint of a sample that keeps its ray counts too
    open_strip(1);
    send_step(1, '1, '0, '0, front, '0, '0, pulses);
    send_step(1, 1, '0, '0, behind, ahead_at(1, 0, 0, 5), '0, pulses);
    expect_poison(pulses, 1'b0, "lane 0 needs bricks 1 and 2 of layer 1");
    step_check(1, '0, '0, bricks_at(1, 0, 1, 1), 1'b1, "brick 1 of layer 1 poisoned");
    close_strip(1);
    finish_directed_job();
  endtask

  // Next-layer footprints in composite mode, one case per strip
  task automatic run_ahead_job(int index);
    int pulses;
    int last_brick;
    start_directed_job(index, MODE_COMPOSITE, 13, "next-layer footprints");

    // Lane 0 at ix = 5 covers columns 5 to 8: bricks 1 and 2, rows 0 and 1
    open_strip(0);
    step_check(0, 1, ahead_at(1, 0, 1, 5), '0, 1'b0, "lane 0 needs bricks 1 and 2 of rows 0 and 1");
    step_check(0, '0, '0, bricks_at(1, 0, 0, 20'h8), 1'b0, "brick 3, next column");
    step_check(0, '0, '0, bricks_at(1, 2, 0, 20'h4), 1'b0, "brick 2 of row 2, next row");
    step_check(0, '0, '0, bricks_at(2, 0, 0, 20'h4), 1'b0, "brick 2 of layer 2, next layer");
    step_check(0, '0, '0, bricks_at(1, 1, 1, 20'h1), 1'b1, "brick 1 of row 1");
    close_strip(0);

    // Events first, then the need-set within the next block
    open_strip(1);
    step_check(1, '0, '0, bricks_at(3, 5, 2, 20'h2), 1'b0, "brick 3 of row 5 poisoned");
    step_check(1, '0, '0, bricks_at(3, 4, 2, 20'h0), 1'b0, "next block, nothing poisoned");
    step_check(1, 1 << 1, ahead_at(3, 4, 5, 10), '0, 1'b1,
               "lane 1 needs bricks 2 and 3 of rows 4 and 5");
    close_strip(1);

    // Only the last lane reaches brick 3; it is left out, then its ray is opaque
    open_strip(2);
    send_step(2, 1 << LastLane, '0, 1 << LastLane, 0, '0, '0, pulses);
    step_check(2, ~(Npipe'(1) << LastLane), ahead_at(0, 0, 0, 9 - LastLane), '0, 1'b0,
               "last lane left out");
    step_check(2, '1, ahead_at(0, 0, 0, 9 - LastLane), '0, 1'b0, "last lane's ray opaque");
    step_check(2, '0, '0, bricks_at(0, 0, 0, 20'h8), 1'b0,
               "brick 3, reached by the last lane only");
    step_check(2, '0, '0, bricks_at(0, 0, 0, 20'h4), 1'b1, "brick 2");
    close_strip(2);

    // A third layer takes over the first layer's plane and clears it
    open_strip(3);
    step_check(3, 1, ahead_at(4, 0, 1, 5), '0, 1'b0,
               "layer 4 needs bricks 1 and 2 of rows 0 and 1");
    step_check(3, 1, ahead_at(5, 0, 0, 13), '0, 1'b0, "layer 5 needs bricks 3 and 4 of row 0");
    step_check(3, 1, ahead_at(6, 1, 1, 21), '0, 1'b0, "layer 6 needs bricks 5 and 6 of row 1");
    step_check(3, '0, '0, bricks_at(6, 0, 0, 20'h6), 1'b0, "bricks 1 and 2 of row 0 of layer 6");
    step_check(3, '0, '0, bricks_at(6, 1, 0, 20'h6), 1'b0, "bricks 1 and 2 of row 1 of layer 6");
    step_check(3, '0, '0, bricks_at(6, 1, 5, 20'h1), 1'b1, "brick 5 of row 1 of layer 6");
    step_check(3, '0, '0, bricks_at(5, 0, 4, 20'h1), 1'b1, "brick 4 of row 0 of layer 5");
    close_strip(3);

    // A strip end clears the map and the events
    open_strip(4);
    step_check(4, 1, ahead_at(7, 2, 2, 5), '0, 1'b0, "layer 7 needs bricks 1 and 2 of row 2");
    step_check(4, '0, '0, bricks_at(9, 2, 0, 20'h6), 1'b0, "bricks 1 and 2 of row 2 of layer 9");
    close_strip(4);
    open_strip(5);
    step_check(5, '0, '0, bricks_at(7, 2, 0, 20'h6), 1'b0, "next strip, bricks 1 and 2 poisoned");
    step_check(5, 1, ahead_at(7, 2, 2, 5), '0, 1'b1, "next strip, need-set after the event");
    close_strip(5);
    open_strip(6);
    step_check(6, 1, ahead_at(7, 2, 2, 5), '0, 1'b0, "next strip, the same need-set");
    step_check(6, '0, '0, bricks_at(7, 2, 1, 20'h1), 1'b1, "next strip, brick 1 poisoned");
    close_strip(6);

    // Need-set and event in one slot, and an event on a token
    open_strip(7);
    step_check(7, 1, ahead_at(9, 1, 2, 5), bricks_at(9, 2, 2, 20'h1), 1'b1,
               "need-set and brick 2 of row 2 together");
    token_check(TOK_SCRUB, bricks_at(9, 1, 1, 20'h1), 1'b1, "brick 1 of row 1 on a scrub token");
    token_check(TOK_REPORT, bricks_at(9, 1, 2, 20'h1), 1'b1, "brick 2 of row 1 on a report slot");
    token_check(TOK_REPORT, bricks_at(9, 1, 3, 20'h1), 1'b0,
                "brick 3 of row 1 on a report slot, not needed");
    report_run(7);
    close_strip(7);

    // Apron rows above and below a subvolume's brick rows
    open_strip(8);
    directed_org_y = 4 * BrickRows;
    step_check(8, 1, ahead_at(30, BrickRows - 1, BrickRows, 5), '0, 1'b0,
               "layer 30 needs the apron row above the subvolume");
    step_check(8, 1, ahead_at(30, 2 * BrickRows - 1, 2 * BrickRows, 5), '0, 1'b0,
               "and the apron row below");
    step_check(8, '0, '0, bricks_at(30, BrickRows - 1, 1, 20'h1), 1'b1, "brick 1 of the row above");
    step_check(8, '0, '0, bricks_at(30, 2 * BrickRows, 2, 20'h1), 1'b1, "brick 2 of the row below");
    directed_org_y = 0;
    close_strip(8);

    // Footprints clamped to the plane's first and last columns
    open_strip(9);
    last_brick = (int'(job.setup.px) - 1) / 4;
    step_check(9, '1, ahead_at(10, 0, 0, int'(job.setup.px) - 2), '0, 1'b0,
               "every lane at the last two columns");
    step_check(9, '0, '0, bricks_at(10, 0, last_brick + 1, 20'h3), 1'b0,
               "bricks past the plane");
    step_check(9, '0, '0, bricks_at(10, 0, last_brick - 1, 20'h2), 1'b1, "last brick");
    step_check(9, 1, ahead_at(11, 0, 0, -4), '0, 1'b0, "lane 0 left of the plane");
    step_check(9, '0, '0, bricks_at(11, 0, 0, 20'h1), 1'b1, "brick 0");
    close_strip(9);

    // Random footprints, taken lanes and poisoned bricks, in random order, one layer each,
    // sixteen to a strip
    for (int trial = 0; trial < 48; trial++) begin
      int ix;
      int bz;
      int by_lo;
      int by_hi;
      int by;
      int bx;
      int first_brick;
      int order;
      int pulses_first;
      int pulses_second;
      int strip;
      logic [Npipe-1:0] taken;
      logic [WINDOW_BRICKS-1:0] mask;
      bit expected;
      string what;
      strip = 10 + trial / 16;
      bz = 12 + trial;
      if (trial % 16 == 0) open_strip(strip);
      case ($urandom_range(0, 2))
        0: ix = $urandom_range(0, 8) - 4;
        1: ix = int'(job.setup.px) - $urandom_range(0, 8);
        default: ix = $urandom_range(0, int'(job.setup.px) - 1);
      endcase
      taken = $urandom_range(0, 4) == 0 ? Npipe'(1) << $urandom_range(0, LastLane) :
          Npipe'($urandom);
      by_lo = $urandom_range(0, BrickRows - 1);
      by_hi = by_lo + $urandom_range(0, 1);
      by = $urandom_range(0, 2) != 0 ? $urandom_range(by_lo, by_hi) :
          by_lo + 3 * $urandom_range(0, 1) - 1;
      if (by < 0) by = 0;
      if (by > BrickRows) by = BrickRows;

      // Name bricks around the footprint, most of them near its first brick
      first_brick = ix < 0 ? 0 : (ix > int'(job.setup.px) - 1 ? int'(job.setup.px) - 1 : ix) / 4;
      bx = first_brick + $urandom_range(0, 4) - 3;
      if (bx < 0) bx = 0;
      mask = '0;
      repeat ($urandom_range(1, 3)) begin
        int position;
        position = $urandom_range(0, 3) == 0 ? $urandom_range(0, WindowCols - 1) :
            first_brick - bx + $urandom_range(0, 6) - 1;
        if (position >= 0 && position < WindowCols) mask[position] = 1'b1;
      end
      expected = 1'b0;
      for (int bit_index = 0; bit_index < WINDOW_BRICKS; bit_index++) begin
        if (mask[bit_index] && by >= by_lo && by <= by_hi &&
            brick_needed(ix, taken, int'(job.setup.px), bx + bit_index))
          expected = 1'b1;
      end
      order = $urandom_range(0, 2);
      what = $sformatf(
          "trial %0d: ix %0d, lanes %b, rows %0d to %0d, bricks %b from %0d of row %0d, %s",
          trial, ix, taken, by_lo, by_hi, mask, bx, by,
          order == 0 ? "need-set first" : (order == 1 ? "event first" : "one slot"));
      pulses_second = 0;
      if (order == 0) begin
        send_step(strip, taken, '0, '0, 0, ahead_at(bz, by_lo, by_hi, ix), '0, pulses_first);
        send_step(strip, '0, '0, '0, 0, '0, bricks_at(bz, by, bx, mask), pulses_second);
      end else if (order == 1) begin
        send_step(strip, '0, '0, '0, 0, '0, bricks_at(bz, by, bx, mask), pulses_first);
        send_step(strip, taken, '0, '0, 0, ahead_at(bz, by_lo, by_hi, ix), '0, pulses_second);
      end else begin
        send_step(strip, taken, '0, '0, 0, ahead_at(bz, by_lo, by_hi, ix),
                  bricks_at(bz, by, bx, mask), pulses_second);
        pulses_first = 0;
      end
      if (pulses_first != 0) begin
        $error("%s: poison flag before the pair was complete", what);
        errors++;
      end
      expect_poison(pulses_second, expected, what);
      if (trial % 16 == 15) close_strip(strip);
    end
    finish_directed_job();
  endtask

  // ---------------------------------------------------------------------
  // SECDED words of the need map
  // ---------------------------------------------------------------------

  // A map word holds one brick row of one layer parity, with a bit per brick column modulo
  // MapColumns, and it is logged from 1,024 on by plane and row
  localparam int MapColumns = 1 << $clog2(WindowCols + 2);
  localparam int MapCodeW = MapColumns + secded_check_w(MapColumns);
  localparam int MapLogBase = 1024;

  bit map_flips_on = 1'b0;
  int map_corrected = 0;
  int map_uncorrected = 0;
  int map_checks = 0;
  longint unsigned map_indices[$];

  // Take every event of the map, which only a flip may cause
  always @(posedge clk) begin
    if (rst_n && (ecc_need_map.corrected != 0 || ecc_need_map.uncorrected != 0)) begin
      if (!map_flips_on || ecc_need_map.array_id != ARR_ACCUM) begin
        $error("need map event (%0d corrected, %0d uncorrected, array %s) without a flip",
               ecc_need_map.corrected, ecc_need_map.uncorrected, ecc_need_map.array_id.name());
        errors++;
      end
      map_corrected += int'(ecc_need_map.corrected);
      map_uncorrected += int'(ecc_need_map.uncorrected);
      map_indices.push_back(longint'(ecc_need_map.index));
    end
  end

  // Word of brick row by of layer bz in a strip whose subvolume starts at cell row org_y
  function automatic int map_word(int bz, int by);
    return 256 * (bz % 2) + by - directed_org_y / 4 + 1;
  endfunction

  // Flip one bit of a word (a check bit with check_bit), or two distinct bits
  task automatic flip_map(int word, int count, bit check_bit = 1'b0);
    int first;
    int second;
    first = check_bit ? $urandom_range(MapColumns, MapCodeW - 1) : $urandom_range(0, MapCodeW - 1);
    dut.u_ahead.u_map.flip_bit(word, first);
    if (count == 2) begin
      second = (first + 1 + $urandom_range(0, MapCodeW - 2)) % MapCodeW;
      dut.u_ahead.u_map.flip_bit(word, second);
      $display("  flip bits %0d and %0d of map word %0d", first, second, word);
    end else begin
      $display("  flip bit %0d of map word %0d", first, word);
    end
  endtask

  // Check the events since the last check: their counts, and one log index when any came
  task automatic expect_map(int corrected, int uncorrected, int word, string what);
    string seen;
    map_checks++;
    seen = "";
    foreach (map_indices[k]) seen = {seen, $sformatf(" %0d", map_indices[k])};
    $display("  %s: %0d corrected and %0d uncorrected map reads, indices%s", what, map_corrected,
             map_uncorrected, seen == "" ? " none" : seen);
    if (map_corrected != corrected || map_uncorrected != uncorrected) begin
      $error("%s: %0d corrected and %0d uncorrected map reads, expected %0d and %0d", what,
             map_corrected, map_uncorrected, corrected, uncorrected);
      errors++;
    end
    if (corrected + uncorrected == 0 ? map_indices.size() != 0 :
        map_indices.size() != 1 || map_indices[0] != longint'(MapLogBase + word)) begin
      $error("%s: logged indices%s, expected %s", what, seen == "" ? " none" : seen,
             corrected + uncorrected == 0 ? "none" : $sformatf("%0d", MapLogBase + word));
      errors++;
    end
    map_corrected = 0;
    map_uncorrected = 0;
    map_indices.delete();
  endtask

  // Flips in map words between the steps of strips, read by needs and by reports, with the
  // flag and the events of each read
  task automatic run_need_map_job(int index);
    start_directed_job(index, MODE_COMPOSITE, 2, "need map words with flipped bits");
    map_flips_on = 1'b1;

    // The first need of a layer takes its plane over and reads nothing
    open_strip(0);
    step_check(0, 1, ahead_at(1, 0, 1, 5), '0, 1'b0,
               "layer 1 needs bricks 1 and 2 of rows 0 and 1");
    expect_map(0, 0, 0, "plane taken over");

    // A corrected word is used and written back
    flip_map(map_word(1, 0), 1);
    step_check(0, '0, '0, bricks_at(1, 0, 1, 20'h1), 1'b1, "brick 1 of row 0, its word flipped");
    expect_map(1, 0, map_word(1, 0), "report reads the flipped word");
    step_check(0, '0, '0, bricks_at(1, 0, 1, 20'h1), 1'b1, "brick 1 of row 0 again");
    expect_map(0, 0, 0, "word written back");
    flip_map(map_word(1, 1), 1, 1'b1);
    step_check(0, 1, ahead_at(1, 1, 1, 13), '0, 1'b0,
               "layer 1 needs bricks 3 and 4 of row 1, a check bit of its word flipped");
    expect_map(1, 0, map_word(1, 1), "need reads the flipped word");
    step_check(0, '0, '0, bricks_at(1, 1, 1, 20'h2), 1'b1, "brick 2 of row 1 kept by the need");
    expect_map(0, 0, 0, "word written back by the need");

    // One slot reads a word once, and reports the lower of two words
    flip_map(map_word(1, 0), 1);
    step_check(0, 1, ahead_at(1, 0, 0, 5), bricks_at(1, 0, 1, 20'h1), 1'b1,
               "need and report of row 0 in one slot");
    expect_map(1, 0, map_word(1, 0), "one read of the word");
    flip_map(map_word(1, 1), 1);
    flip_map(map_word(1, 0), 1);
    step_check(0, 1, ahead_at(1, 0, 1, 21), '0, 1'b0, "layer 1 needs bricks 5 and 6 of rows 0 and 1");
    expect_map(2, 0, map_word(1, 0), "two flipped words of one need");

    // An uncorrectable word sets the flag, and is used and written back as 0
    flip_map(map_word(1, 1), 2);
    step_check(0, '0, '0, bricks_at(1, 1, 9, 20'h1), 1'b1, "brick 9 of row 1, its word uncorrectable");
    expect_map(0, 1, map_word(1, 1), "report reads the uncorrectable word");
    step_check(0, '0, '0, bricks_at(1, 1, 1, 20'h2), 1'b0, "brick 2 of row 1, lost with its word");
    expect_map(0, 0, 0, "word written back as 0");
    flip_map(map_word(1, 0), 2);
    step_check(0, 1, ahead_at(1, 0, 0, 5), '0, 1'b1, "layer 1 needs row 0, its word uncorrectable");
    expect_map(0, 1, map_word(1, 0), "need reads the uncorrectable word");
    step_check(0, '0, '0, bricks_at(1, 0, 1, 20'h2), 1'b1, "brick 2 of row 0, needed again");
    expect_map(0, 0, 0, "word written by the need");

    // The banks of the other plane, by row parity
    step_check(0, 1, ahead_at(2, 2, 3, 5), '0, 1'b0, "layer 2 needs bricks 1 and 2 of rows 2 and 3");
    expect_map(0, 0, 0, "plane 0 taken over");
    flip_map(map_word(2, 2), 1);
    flip_map(map_word(2, 3), 1);
    step_check(0, '0, '0, bricks_at(2, 2, 1, 20'h1), 1'b1, "brick 1 of row 2 of layer 2");
    expect_map(1, 0, map_word(2, 2), "report reads an odd row of plane 0");
    step_check(0, 1, ahead_at(2, 3, 3, 13), '0, 1'b0, "layer 2 needs bricks 3 and 4 of row 3");
    expect_map(1, 0, map_word(2, 3), "need reads an even row of plane 0");

    // A word cleared before its read counts nothing
    flip_map(map_word(2, 2), 2);
    step_check(0, 1, ahead_at(4, 2, 2, 5), '0, 1'b0, "layer 4 takes plane 0 over");
    step_check(0, '0, '0, bricks_at(4, 2, 1, 20'h1), 1'b1, "brick 1 of row 2 of layer 4");
    expect_map(0, 0, 0, "flipped word replaced by a takeover");
    flip_map(map_word(4, 2), 2);
    flip_map(map_word(1, 0), 1);
    close_strip(0);
    open_strip(1);
    step_check(1, 1, ahead_at(1, 0, 0, 5), '0, 1'b0, "next strip, layer 1 needs row 0");
    step_check(1, '0, '0, bricks_at(1, 0, 1, 20'h1), 1'b1, "next strip, brick 1 of row 0");
    step_check(1, 1, ahead_at(4, 2, 2, 9), '0, 1'b0, "next strip, layer 4 needs row 2");
    step_check(1, '0, '0, bricks_at(4, 2, 1, 20'h2), 1'b1, "next strip, brick 2 of row 2");
    expect_map(0, 0, 0, "flipped words cleared at the strip end");

    // A report on a token reads the map too
    flip_map(map_word(4, 2), 1);
    token_check(TOK_SCRUB, bricks_at(4, 2, 1, 20'h2), 1'b1, "brick 2 of row 2 on a scrub token");
    expect_map(1, 0, map_word(4, 2), "token's report reads the flipped word");

    // Rows above and below a subvolume's brick rows
    directed_org_y = 4 * BrickRows;
    step_check(1, 1, ahead_at(5, BrickRows - 1, BrickRows, 5), '0, 1'b0,
               "layer 5 needs the apron row above the subvolume");
    step_check(1, 1, ahead_at(5, 2 * BrickRows - 1, 2 * BrickRows, 5), '0, 1'b0,
               "and the apron row below");
    flip_map(map_word(5, BrickRows - 1), 1);
    step_check(1, '0, '0, bricks_at(5, BrickRows - 1, 1, 20'h1), 1'b1, "brick 1 of the row above");
    expect_map(1, 0, map_word(5, BrickRows - 1), "first row of the plane");
    flip_map(map_word(5, 2 * BrickRows), 2);
    step_check(1, '0, '0, bricks_at(5, 2 * BrickRows, 9, 20'h1), 1'b1, "brick 9 of the row below");
    expect_map(0, 1, map_word(5, 2 * BrickRows), "last row of the plane");
    directed_org_y = 0;
    close_strip(1);

    map_flips_on = 1'b0;
    finish_directed_job();
  endtask

  initial begin
    for (int lane = 0; lane < Npipe; lane++) begin
      in_shade[lane]   = '0;
      next_shade[lane] = '0;
    end
    job = '0;
    $display("tb_composite: %0d lanes, strip width %0d, ring of %0d rows", Npipe, StripW, RingRows);
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // The first job is cut short by a reset so later jobs start on stale RAM contents
    run_job(0, 1'b0, 1'b1);
    for (int index = 1; index <= Jobs; index++) begin
      dense = index == 2;
      flips_on = index inside {3, 5, 6, 7};
      flipped_rows.delete();
      run_job(index, index == 4, 1'b0);
      flips_on = 1'b0;
    end
    dense  = 1'b0;

    // Back-to-back passes with isolated beams left out: one-group passes, then two-group
    // passes that often lose their first group
    narrow = 1'b1;
    run_job(Jobs + 1, 1'b0, 1'b0);
    narrow = 1'b0;
    hollow = 1'b1;
    run_job(Jobs + 2, 1'b0, 1'b0);
    hollow = 1'b0;

    // An uncorrectable accumulator word, with and without an abort, each followed by a job
    // that must be exact
    poison = 1'b1;
    run_job(Jobs + 3, 1'b0, 1'b0);
    poison = 1'b0;
    run_job(Jobs + 4, 1'b0, 1'b0);
    poison = 1'b1;
    run_job(Jobs + 5, 1'b1, 1'b0);
    poison = 1'b0;
    run_job(Jobs + 6, 1'b0, 1'b0);

    // Aborts that find a drained row waiting in the writer
    drain_abort = 1'b1;
    run_job(Jobs + 7, 1'b1, 1'b0);
    run_job(Jobs + 8, 1'b1, 1'b0);
    drain_abort = 1'b0;
    run_job(Jobs + 9, 1'b0, 1'b0);

    // Supervolume jobs with slow write responses: clear, partial loads and stores
    b_delay_max = 80;
    run_super_job(Jobs + 10, 1'b0, 0);
    run_super_job(Jobs + 11, 1'b0, 0);
    run_super_job(Jobs + 12, 1'b0, 20);
    plain_desc = 1'b1;
    run_job(Jobs + 13, 1'b0, 1'b0);
    plain_desc = 1'b0;
    run_super_job(Jobs + 14, 1'b1, 0);
    run_super_abort(Jobs + 15, 1'b1);
    run_super_job(Jobs + 16, 1'b0, 0);
    run_super_abort(Jobs + 17, 1'b0);
    plain_desc = 1'b1;
    run_job(Jobs + 18, 1'b0, 1'b0);
    run_super_abort(Jobs + 19, 1'b0);
    run_super_job(Jobs + 20, 1'b0, 10);
    run_job(Jobs + 21, 1'b1, 1'b0);
    run_job(Jobs + 22, 1'b0, 1'b0);
    plain_desc = 1'b0;

    // Supervolume jobs with strips that fetched no brick, some and all of them
    run_super_job(Jobs + 23, 1'b0, 0, 40);
    run_super_job(Jobs + 24, 1'b0, 0, 100);
    run_super_job(Jobs + 25, 1'b0, 10, 60);
    b_delay_max = 30;

    // Poison of taken samples and of the next brick layer
    run_extreme_job(Jobs + 26, MODE_MIP);
    run_extreme_job(Jobs + 27, MODE_MINIP);
    run_ahead_job(Jobs + 28);
    run_need_map_job(Jobs + 29);

    // Run composite supervolume jobs until a strip that owns a box is reported done
    for (int extra = 0; box_strips_done == 0 && extra < 16; extra++) begin
      run_super_job(Jobs + 30 + extra, 1'b0, 0, 0, 1'b1);
    end
    $display("%0d poison checks of directed steps, %0d need map checks", directed_checks,
             map_checks);

    $display("%0d samples sent, %0d report slots no sample needs, %0d partial reads,", samples,
             report_slots, read_bursts);
    $display("  %0d reads overtook a write", overtakes);
    $display("  %0d cycles a load waited for an earlier strip, %0d cycles it held the drain",
             order_waits, drain_holds);
    $display("hazards: %0d buffered writes, %0d buffered rows read, %0d captured writes,", pushes,
             buffer_reads, captures);
    $display("  at most %0d writes buffered at once,", buffer_peak);
    $display("  %0d alpha forwards (%0d after four cycles), %0d drain reads beside samples",
             early_forwards, four_cycle_returns, drain_overlaps);
    $display("%0d opaque rows reported, %0d strips done, %0d bits flipped, %0d corrected reads",
             opaque_rows, strips_done, flips, corrected_events);
    $display("%0d of them owned only a box of the volume", box_strips_done);
    if (strips_done == 0) begin
      $error("no strip was reported done");
      errors++;
    end
    if (box_strips_done == 0) begin
      $error("no strip that owned a box of the volume was reported done");
      errors++;
    end
    if (report_slots == 0) begin
      $error("no report slot was sent between groups");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
