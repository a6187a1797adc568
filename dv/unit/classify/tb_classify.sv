// Classification unit test

module tb_classify;

  import mvr_pkg::*;

`ifdef TB_CFG
  localparam cfg_t CFG = `TB_CFG;
`else
  localparam cfg_t CFG = CFG_P4_W16;
`endif
  localparam int Npipe = CFG.npipe;
  localparam int WatchdogCycles = 200000;
  localparam int RandomTokens = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  job_cfg_t job;
  logic active_bank = 1'b0;
  logic abort = 1'b0;
  logic lut_we = 1'b0;
  lut_kind_e lut_kind = LUT_COLOR;
  logic lut_bank = 1'b0;
  logic [11:0] lut_index = '0;
  logic [63:0] lut_data = '0;
  logic lut_poison = 1'b0;
  logic in_valid = 1'b0;
  lane_meta_t in_meta = '0;
  lane_grad_t in_grad[Npipe];
  lane_grad_t next_grad[Npipe];
  logic out_valid;
  lane_meta_t out_meta;
  lane_class_t out_class[Npipe];
  ecc_event_t ecc_color[Npipe];
  ecc_event_t ecc_gm[Npipe];
  logic lut_uncorr;
  logic lut_uncorr_bank;
  logic scrub_request;

  mvr_classify #(
      .CFG(CFG)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .job_i            (job),
      .active_bank_i    (active_bank),
      .abort_i          (abort),
      .lut_we_i         (lut_we),
      .lut_kind_i       (lut_kind),
      .lut_bank_i       (lut_bank),
      .lut_index_i      (lut_index),
      .lut_data_i       (lut_data),
      .lut_poison_i     (lut_poison),
      .in_valid_i       (in_valid),
      .in_meta_i        (in_meta),
      .in_grad_i        (in_grad),
      .out_valid_o      (out_valid),
      .out_meta_o       (out_meta),
      .out_class_o      (out_class),
      .ecc_color_o      (ecc_color),
      .ecc_gm_o         (ecc_gm),
      .lut_uncorr_o     (lut_uncorr),
      .lut_uncorr_bank_o(lut_uncorr_bank),
      .scrub_request_o  (scrub_request)
  );

  int errors = 0;
  int checked = 0;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WatchdogCycles);
  end

  // ---------------------------------------------------------------------
  // Reference model of the classification rules
  // ---------------------------------------------------------------------

  logic [35:0] color_lut[2][COLOR_LUT_ENTRIES];
  logic [35:0] gm_lut[2][GM_LUT_ENTRIES];
  bit color_poison[2][COLOR_LUT_ENTRIES];
  bit gm_poison[2][GM_LUT_ENTRIES];
  int lut_poisoned_count = 0;

  typedef struct {
    lane_meta_t  meta;
    lane_class_t lanes[Npipe];
    bit          ignore;
  } expect_t;

  bit ignore_next = 1'b0;

  expect_t expected[$];
  int removed_count = 0;
  int kept_count = 0;
  int clamped_count = 0;
  int windowed_count = 0;
  int foreign_count;

  function automatic int unsigned widen(logic [7:0] value);
    return (int'(value) << 4) | (int'(value) >> 4);
  endfunction

  // Position in Q.28 on object axis k
  function automatic bit removed(lane_meta_t meta, int lane);
    longint position[3];
    longint x;
    longint y;
    longint z;
    longint step;
    longint p4[3];
    longint distance;
    longint lo;
    longint hi;
    bit in_slab;
    bit remove;
    x = (longint'(meta.u0) + lane) * (64'sd1 <<< 28) + longint'(meta.fx_exact);
    y = longint'(meta.v) * (64'sd1 <<< 28) + longint'(meta.fy_exact);
    step = (2 * longint'(meta.m) + 1 - (64'sd1 <<< job.desc.ss_log2)) * (64'sd1 <<< 28) /
        (64'sd2 <<< job.desc.ss_log2);
    z = job.setup.dir_neg ? (longint'(job.setup.pz) - 1) * (64'sd1 <<< 28) - step : step;
    case (job.setup.major)
      AXIS_X:  position = '{z, x, y};
      AXIS_Y:  position = '{y, z, x};
      default: position = '{x, y, z};
    endcase
    in_slab = 1'b1;
    for (int axis = 0; axis < 3; axis++) begin
      crop_range_t range;
      range = axis == 0 ? job.desc.crop_x : axis == 1 ? job.desc.crop_y : job.desc.crop_z;
      lo = longint'(range.lo) * (64'sd1 <<< 24);
      hi = longint'(range.hi) * (64'sd1 <<< 24);
      if (position[axis] < lo || position[axis] > hi) in_slab = 1'b0;
      p4[axis] = position[axis] >>> 24;
    end
    remove = (job.desc.crop_mode == CROP_INSIDE && !in_slab) ||
        (job.desc.crop_mode == CROP_OUTSIDE && in_slab);
    distance = longint'(job.desc.cut_a) * p4[0] + longint'(job.desc.cut_b) * p4[1] +
        longint'(job.desc.cut_c) * p4[2];
    if (job.desc.cut_mode == CUT_BETWEEN &&
        (distance < longint'(job.desc.cut_near) || distance > longint'(job.desc.cut_far)))
      remove = 1'b1;
    if (job.desc.cut_mode == CUT_OUTSIDE &&
        distance >= longint'(job.desc.cut_near) && distance <= longint'(job.desc.cut_far))
      remove = 1'b1;
    if (job.desc.crop_mode != CROP_OFF || job.desc.cut_mode != CUT_OFF) begin
      if (remove) removed_count++;
      else kept_count++;
    end
    return remove;
  endfunction

  function automatic lane_class_t model_lane(lane_meta_t meta, int lane, lane_grad_t grad);
    lane_class_t result;
    longint product;
    int index;
    logic [35:0] color;
    logic [35:0] gm;
    product = (longint'(grad.s.value) - longint'(job.desc.win_lo)) * longint'(job.desc.win_scale);
    product = product >>> job.desc.win_shift;
    index   = product < 0 ? 0 : product > 4095 ? 4095 : int'(product);
    if (product < 0 || product > 4095) clamped_count++;
    else windowed_count++;
    color = color_lut[active_bank][index];
    gm = gm_lut[active_bank][grad.gm_index];
    result.take = grad.s.exists && grad.s.owned && !grad.s.skipped && !removed(meta, lane);
    if (grad.s.exists && !grad.s.owned) foreign_count++;
    result.poisoned = grad.s.poisoned;
    if (job.desc.mode == MODE_COMPOSITE &&
        (color_poison[active_bank][index] || gm_poison[active_bank][grad.gm_index])) begin
      result.poisoned = 1'b1;
      if (result.take) lut_poisoned_count++;
    end
    result.index = 12'(index);
    result.alpha = 12'((int'(color[35:24]) * int'(gm[35:24]) + 2048) >> 12);
    result.red = 12'(widen(color[7:0]));
    result.green = 12'(widen(color[15:8]));
    result.blue = 12'(widen(color[23:16]));
    result.gd = gm[11:0];
    result.gs = gm[23:12];
    result.face = grad.face;
    result.qa = grad.qa;
    result.qb = grad.qb;
    return result;
  endfunction

  // Compare every output token with the model, in order
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      expect_t want;
      if (expected.size() == 0) begin
        $error("output token with none expected");
        errors++;
      end else begin
        want = expected.pop_front();
        if (out_meta !== want.meta) begin
          $error("token metadata differs");
          errors++;
        end
        if (out_meta.kind == TOK_GROUP && !want.ignore) begin
          for (int lane = 0; lane < Npipe; lane++) begin
            if (out_class[lane] !== want.lanes[lane]) begin
              if (errors < 10)
                $error("lane %0d: got %p, expected %p", lane, out_class[lane], want.lanes[lane]);
              errors++;
            end
          end
          checked++;
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------

  task automatic lut_write(lut_kind_e kind, logic bank, int index, logic [35:0] data,
                           bit poisoned = 1'b0);
    @(posedge clk);
    #1;
    lut_we = 1'b1;
    lut_kind = kind;
    lut_bank = bank;
    lut_index = 12'(index);
    lut_data = {28'h0, data};
    lut_poison = poisoned;
    if (kind == LUT_COLOR) begin
      color_lut[bank][index] = data;
      color_poison[bank][index] = poisoned;
    end else begin
      gm_lut[bank][index] = data;
      gm_poison[bank][index] = poisoned;
    end
    @(posedge clk);
    #1;
    lut_we = 1'b0;
    lut_poison = 1'b0;
  endtask

  // Load a set with about one entry in 64 marked poisoned by the DMA
  task automatic load_set(logic bank);
    $display("loading LUT set %0d", bank);
    for (int index = 0; index < COLOR_LUT_ENTRIES; index++) begin
      lut_write(LUT_COLOR, bank, index, {$urandom, $urandom} & 36'hF_FFFF_FFFF,
                $urandom_range(0, 63) == 0);
    end
    for (int index = 0; index < GM_LUT_ENTRIES; index++) begin
      lut_write(LUT_GM, bank, index, {$urandom, $urandom} & 36'hF_FFFF_FFFF,
                $urandom_range(0, 63) == 0);
    end
  endtask

  task automatic send(lane_meta_t meta);
    expect_t want;
    want.meta   = meta;
    want.ignore = ignore_next;
    for (int lane = 0; lane < Npipe; lane++) begin
      if (meta.kind == TOK_GROUP) want.lanes[lane] = model_lane(meta, lane, next_grad[lane]);
    end
    expected.push_back(want);
    @(posedge clk);
    #1;
    in_valid = 1'b1;
    in_meta  = meta;
    for (int lane = 0; lane < Npipe; lane++) in_grad[lane] = next_grad[lane];
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      in_valid = 1'b0;
    end
  endtask

  function automatic logic signed [15:0] random_bound();
    return 16'($urandom_range(0, 40 * 16)) - 16'sd64;
  endfunction

  task automatic random_job(bit regions);
    job = '0;
    job.desc.mode = $urandom_range(0, 3) == 0 ? MODE_MIP : MODE_COMPOSITE;
    job.desc.win_lo = $urandom_range(0, 3) == 0 ? 16'h0 : 16'($urandom);
    job.desc.win_scale = 16'($urandom);
    job.desc.win_shift = 5'($urandom_range(0, 31));
    job.desc.ss_log2 = 2'($urandom_range(0, 2));
    job.setup.major = axis_e'($urandom_range(0, 2));
    job.setup.dir_neg = 1'($urandom);
    job.setup.pz = dim_t'($urandom_range(1, 40));
    if (regions) begin
      job.desc.crop_mode = crop_mode_e'($urandom_range(0, 2));
      job.desc.cut_mode  = cut_mode_e'($urandom_range(0, 2));
    end
    job.desc.crop_x = '{lo: random_bound(), hi: random_bound()};
    job.desc.crop_y = '{lo: random_bound(), hi: random_bound()};
    job.desc.crop_z = '{lo: random_bound(), hi: random_bound()};
    if (job.desc.crop_x.lo > job.desc.crop_x.hi) job.desc.crop_x.hi = job.desc.crop_x.lo + 16'sd200;
    job.desc.cut_a = 16'($urandom);
    job.desc.cut_b = 16'($urandom);
    job.desc.cut_c = 16'($urandom);
    job.desc.cut_near = -32'sd20000000 + 32'($urandom_range(0, 20000000));
    job.desc.cut_far = job.desc.cut_near + 32'($urandom_range(0, 40000000));
    $display("job: %s, window lo %0d scale %0d shift %0d, crop %s, cut %s, major %s%s",
             job.desc.mode.name(), job.desc.win_lo, job.desc.win_scale, job.desc.win_shift,
             job.desc.crop_mode.name(), job.desc.cut_mode.name(), job.setup.major.name(),
             job.setup.dir_neg ? " reversed" : "");
  endtask

  task automatic random_tokens_no_idle(int count);
    random_tokens_body(count);
  endtask

  task automatic random_tokens(int count);
    random_tokens_body(count);
    idle(30);
  endtask

  task automatic random_tokens_body(int count);
    lane_meta_t meta;
    for (int token = 0; token < count; token++) begin
      meta = '0;
      case ($urandom_range(
          0, 19
      ))
        0: meta.kind = TOK_SCRUB;
        1: meta.kind = TOK_STRIP_END;
        default: meta.kind = TOK_GROUP;
      endcase
      meta.m = PLANE_W'($urandom_range(0, 4 * 40 - 1));
      meta.v = BP_COORD_W'($urandom_range(0, 60));
      meta.u0 = BP_COORD_W'($urandom_range(0, 15) * Npipe);
      meta.group = GROUP_IDX_W'($urandom);
      meta.acc_row = ACC_ROW_W'($urandom);
      meta.fx_exact = pos_t'($signed(34'($urandom_range(0, 32'h3FFF_FFFF)) - 34'sh1000_0000)) <<< 4;
      meta.fy_exact = pos_t'($signed(34'($urandom_range(0, 32'h3FFF_FFFF)) - 34'sh1000_0000)) <<< 4;
      for (int lane = 0; lane < Npipe; lane++) begin
        next_grad[lane] = '0;
        next_grad[lane].s.exists = $urandom_range(0, 9) != 0;
        next_grad[lane].s.owned = $urandom_range(0, 7) != 0;
        next_grad[lane].s.skipped = $urandom_range(0, 9) == 0;
        next_grad[lane].s.poisoned = $urandom_range(0, 19) == 0;
        next_grad[lane].s.value = $urandom_range(0, 3) == 0 ?
            job.desc.win_lo + 16'($urandom_range(0, 64)) : 16'($urandom);
        next_grad[lane].gm_index = 8'($urandom);
        next_grad[lane].face = 3'($urandom_range(0, 5));
        next_grad[lane].qa = cube_q_t'($urandom_range(0, 1024));
        next_grad[lane].qb = cube_q_t'($urandom_range(0, 1024));
      end
      send(meta);
      if ($urandom_range(0, 7) == 0) idle($urandom_range(1, 3));
    end
  endtask

  // Directed: window end points
  task automatic directed_window();
    lane_meta_t meta;
    job = '0;
    job.desc.win_lo = 16'd1000;
    job.desc.win_scale = 16'd4096;
    job.desc.win_shift = 5'd12;
    job.setup.pz = dim_t'(1);
    $display("directed: window clamps and exact values");
    meta = '0;
    meta.kind = TOK_GROUP;
    for (int lane = 0; lane < Npipe; lane++) begin
      next_grad[lane] = '0;
      next_grad[lane].s.exists = 1'b1;
      next_grad[lane].s.owned = 1'b1;
    end
    next_grad[0].s.value = 16'd0;
    next_grad[1].s.value = 16'd1000;
    next_grad[2].s.value = 16'd5095;
    next_grad[3].s.value = 16'd65535;
    send(meta);
    idle(20);
  endtask

  // Directed: samples exactly on the crop and cut boundaries
  task automatic directed_bounds();
    lane_meta_t meta;
    $display("directed: samples on crop and cut boundaries");
    job = '0;
    job.setup.pz = dim_t'(8);
    job.setup.major = AXIS_Z;
    job.desc.crop_x = '{lo: 16'sd16, hi: 16'sd48};
    job.desc.crop_y = '{lo: -16'sd100, hi: 16'sd1000};
    job.desc.crop_z = '{lo: -16'sd100, hi: 16'sd1000};
    job.desc.cut_a = 16'sd16384;
    job.desc.cut_near = 32'sd262144;
    job.desc.cut_far = 32'sd786432;
    meta = '0;
    meta.kind = TOK_GROUP;
    for (int lane = 0; lane < Npipe; lane++) begin
      next_grad[lane] = '0;
      next_grad[lane].s.exists = 1'b1;
      next_grad[lane].s.owned = 1'b1;
    end
    for (int mode = 0; mode < 4; mode++) begin
      job.desc.crop_mode = mode < 2 ? crop_mode_e'(mode + 1) : CROP_OFF;
      job.desc.cut_mode = mode < 2 ? CUT_OFF : cut_mode_e'(mode - 1);
      meta.fx_exact = pos_t'(16) <<< 24;
      send(meta);
      meta.fx_exact = (pos_t'(16) <<< 24) - pos_t'(1);
      send(meta);
      idle(15);
    end
  endtask

  // Directed: poisoned entries mark only the samples that read them, in composite mode only
  task automatic directed_lut_poison();
    lane_meta_t meta;
    logic [1:0] want;
    $display("directed: LUT entries stored poisoned");
    lut_write(LUT_COLOR, active_bank, 4000, 36'h0, 1'b1);
    lut_write(LUT_COLOR, active_bank, 4001, 36'h0, 1'b1);
    lut_write(LUT_COLOR, active_bank, 7, 36'h0, 1'b1);
    lut_write(LUT_COLOR, active_bank, 8, 36'h8_0000_0123, 1'b0);
    lut_write(LUT_GM, active_bank, 9, 36'h0, 1'b1);
    lut_write(LUT_GM, active_bank, 10, 36'h8_0080_0080, 1'b0);
    job = '0;
    job.desc.win_scale = 16'd1;
    job.desc.win_shift = 5'd0;
    job.setup.pz = dim_t'(1);
    meta = '0;
    meta.kind = TOK_GROUP;
    for (int lane = 0; lane < Npipe; lane++) begin
      next_grad[lane] = '0;
      next_grad[lane].s.exists = 1'b1;
      next_grad[lane].s.owned = 1'b1;
      next_grad[lane].s.value = 16'd8;
      next_grad[lane].gm_index = 8'd10;
    end
    next_grad[0].s.value = 16'd7;
    next_grad[1].gm_index = 8'd9;
    for (int mode = 0; mode < 2; mode++) begin
      job.desc.mode = mode == 0 ? MODE_COMPOSITE : MODE_MIP;
      send(meta);
      idle(1);
      wait (out_valid);
      @(negedge clk);
      want = mode == 0 ? 2'b11 : 2'b00;
      for (int lane = 0; lane < Npipe; lane++) begin
        if (out_class[lane].poisoned !== (lane < 2 ? want[lane] : 1'b0)) begin
          $error("%s: lane %0d poisoned %b", job.desc.mode.name(), lane,
                 out_class[lane].poisoned);
          errors++;
        end
      end
      idle(5);
    end
  endtask

  // Abort: tokens in flight are dropped and the next ones come through
  task automatic abort_test();
    int dropped;
    $display("abort with tokens in flight");
    random_tokens_no_idle(12);
    @(posedge clk);
    #1;
    in_valid = 1'b0;
    abort = 1'b1;
    @(posedge clk);
    #1;
    abort   = 1'b0;
    dropped = expected.size();
    expected.delete();
    $display("  %0d tokens dropped", dropped);
    random_tokens(20);
  endtask

  // Count ECC events
  int corrected_events = 0;
  int uncorrected_events = 0;
  int uncorrected_pulses = 0;
  int scrub_requests = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      foreach (ecc_color[lane]) begin
        if (ecc_color[lane].corrected || ecc_gm[lane].corrected) corrected_events++;
        if (ecc_color[lane].uncorrected || ecc_gm[lane].uncorrected) uncorrected_events++;
      end
      if (scrub_request) scrub_requests++;
      if (lut_uncorr) begin
        uncorrected_pulses++;
        if (lut_uncorr_bank !== active_bank) begin
          $error("uncorrectable pulse names set %0d, not the active set", lut_uncorr_bank);
          errors++;
        end
      end
    end
  end

  // Scrub on request: a flip that only the scrubber reaches is written back in the bubble
  // the unit asks for, and a full pass over the GM table finds the word clean
  task automatic scrub_request_test();
    lane_meta_t meta;
    int gm_entry;
    int corrected_before;
    int requests_before;
    gm_entry = (int'(dut.gm_scrub_addr_q) + 1) % GM_LUT_ENTRIES;
    $display("scrub request: single flip at GM entry %0d of lane 2", gm_entry);
    dut.g_lane[2].g_set[0].u_gm.flip_bit(gm_entry, 11);
    corrected_before = corrected_events;
    requests_before = scrub_requests;
    meta = '0;
    meta.kind = TOK_SCRUB;

    // Send bubbles four cycles apart, as the issue stage does, until the request
    for (int token = 0; token < 2; token++) begin
      send(meta);
      idle(3);
    end
    idle(8);
    if (scrub_requests - requests_before != 1 || corrected_events - corrected_before != 1) begin
      $error("scrub read gave %0d requests and %0d corrected events, expected 1 and 1",
             scrub_requests - requests_before, corrected_events - corrected_before);
      errors++;
    end

    // Grant the write-back bubble, then read every GM entry once more
    for (int token = 0; token <= GM_LUT_ENTRIES; token++) begin
      send(meta);
      idle(3);
    end
    idle(8);
    if (scrub_requests - requests_before != 1 || corrected_events - corrected_before != 1) begin
      $error("after the write-back: %0d requests and %0d corrected events, expected 1 and 1",
             scrub_requests - requests_before, corrected_events - corrected_before);
      errors++;
    end
    if (uncorrected_events != 0) begin
      $error("%0d uncorrectable events in the scrub pass", uncorrected_events);
      errors++;
    end
  endtask

  // Scrub: a flipped bit is corrected by a scrub read, then written back
  task automatic scrub_test();
    lane_meta_t meta;
    int previous;
    int color_entry;
    int gm_entry;
    color_entry = (int'(dut.color_scrub_addr_q) + 2) % COLOR_LUT_ENTRIES;
    gm_entry = (int'(dut.gm_scrub_addr_q) + 2) % GM_LUT_ENTRIES;
    $display("scrub: single flip at colour entry %0d and GM entry %0d of lane 1", color_entry,
             gm_entry);
    dut.g_lane[1].g_set[0].u_color.flip_bit(color_entry, 5);
    dut.g_lane[1].g_set[0].u_gm.flip_bit(gm_entry, 7);
    previous = corrected_events;
    meta = '0;
    meta.kind = TOK_SCRUB;
    for (int token = 0; token < 8; token++) begin
      send(meta);
      idle(12);
    end
    if (corrected_events - previous != 2) begin
      $error("scrub saw %0d corrected events, expected 2", corrected_events - previous);
      errors++;
    end
    // A second flip is a single error only if the word was written back; the GM word must
    // read clean
    dut.g_lane[1].g_set[0].u_color.flip_bit(color_entry, 9);
    previous = corrected_events;
    job.desc.win_lo = 16'd0;
    job.desc.win_scale = 16'd1;
    job.desc.win_shift = 5'd0;
    meta.kind = TOK_GROUP;
    for (int lane = 0; lane < Npipe; lane++) begin
      next_grad[lane] = '0;
      next_grad[lane].s.exists = 1'b1;
      next_grad[lane].s.owned = 1'b1;
      next_grad[lane].s.value = 16'(color_entry);
      next_grad[lane].gm_index = 8'(gm_entry);
    end
    send(meta);
    idle(20);
    if (uncorrected_events != 0 || corrected_events - previous != 1) begin
      $error("scrub write-back missing: %0d corrected, %0d uncorrectable events",
             corrected_events - previous, uncorrected_events);
      errors++;
    end
    $display("scrub: double flip at colour entry 100 of lane 0");
    dut.g_lane[0].g_set[0].u_color.flip_bit(100, 1);
    dut.g_lane[0].g_set[0].u_color.flip_bit(100, 2);
    job.desc.win_lo = 16'd0;
    job.desc.win_scale = 16'd1;
    job.desc.win_shift = 5'd0;
    meta.kind = TOK_GROUP;
    for (int lane = 0; lane < Npipe; lane++) begin
      next_grad[lane] = '0;
      next_grad[lane].s.exists = 1'b1;
      next_grad[lane].s.owned = 1'b1;
      next_grad[lane].s.value = 16'd100;
    end
    ignore_next = 1'b1;
    send(meta);
    ignore_next = 1'b0;
    idle(20);
    if (uncorrected_pulses != 1) begin
      $error("%0d uncorrectable pulses, expected 1", uncorrected_pulses);
      errors++;
    end
  endtask

  initial begin
    for (int lane = 0; lane < Npipe; lane++) next_grad[lane] = '0;
    foreign_count = 0;
    job = '0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;

    load_set(1'b0);
    directed_lut_poison();
    directed_window();
    directed_bounds();
    for (int round = 0; round < 3; round++) begin
      random_job(round > 0);
      random_tokens(RandomTokens / 3);
    end

    // Load the other set while samples read the active one, then swap
    $display("loading set 1 beside traffic");
    fork
      load_set(1'b1);
      begin
        random_job(1'b1);
        random_tokens(RandomTokens / 3);
      end
    join
    idle(20);
    active_bank = 1'b1;
    random_job(1'b1);
    random_tokens(RandomTokens / 3);
    active_bank = 1'b0;
    idle(5);

    abort_test();
    scrub_request_test();
    scrub_test();

    if (expected.size() != 0) begin
      $error("%0d tokens never came out", expected.size());
      errors++;
    end
    $display("%0d sample tokens checked, %0d corrected and %0d uncorrectable events", checked,
             corrected_events, uncorrected_events);
    $display("crop and cut: %0d samples removed, %0d kept; window: %0d clamped, %0d inside",
             removed_count, kept_count, clamped_count, windowed_count);
    $display("%0d existing samples outside the subvolume", foreign_count);
    $display("%0d taken samples read a poisoned entry", lut_poisoned_count);
    if (lut_poisoned_count == 0) begin
      $error("no taken sample read a poisoned entry");
      errors++;
    end
    if (foreign_count == 0) begin
      $error("no sample outside the subvolume was checked");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
