// Illumination unit test

module tb_illum;

  import mvr_pkg::*;

  localparam cfg_t CFG = CFG_P4_W16;
  localparam int Npipe = CFG.npipe;
  localparam int WatchdogCycles = 100000;
  localparam int RandomTokens = 3000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  job_cfg_t job;
  logic active_bank = 1'b0;
  logic abort = 1'b0;
  logic lut_we = 1'b0;
  lut_kind_e lut_kind = LUT_REFL;
  logic lut_bank = 1'b0;
  logic [11:0] lut_index = '0;
  logic [63:0] lut_data = '0;
  logic lut_poison = 1'b0;
  logic in_valid = 1'b0;
  lane_meta_t in_meta = '0;
  lane_class_t in_class[Npipe];
  lane_class_t next_class[Npipe];
  logic out_valid;
  lane_meta_t out_meta;
  lane_shade_t out_shade[Npipe];
  ecc_event_t ecc_refl[4*Npipe];
  logic lut_uncorr;
  logic lut_uncorr_bank;
  logic scrub_request;

  mvr_illum #(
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
      .in_class_i       (in_class),
      .out_valid_o      (out_valid),
      .out_meta_o       (out_meta),
      .out_shade_o      (out_shade),
      .ecc_refl_o       (ecc_refl),
      .lut_uncorr_o     (lut_uncorr),
      .lut_uncorr_bank_o(lut_uncorr_bank),
      .scrub_request_o  (scrub_request)
  );

  int errors = 0;
  int checked = 0;
  int saturated = 0;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WatchdogCycles);
  end

  // ---------------------------------------------------------------------
  // Reference model of the reflectance lookup and the lighting formula
  // ---------------------------------------------------------------------

  int unsigned refl_id[2][REFL_LUT_ENTRIES];
  int unsigned refl_is[2][REFL_LUT_ENTRIES];
  bit refl_poison[2][REFL_LUT_ENTRIES];
  int lut_poisoned_count = 0;

  typedef struct {
    lane_meta_t  meta;
    lane_shade_t lanes[Npipe];
    bit          ignore;
  } expect_t;

  expect_t expected[$];
  bit ignore_next = 1'b0;

  function automatic int unsigned round12(longint unsigned value);
    return int'((value + 2048) >> 12);
  endfunction

  function automatic int unsigned bilinear(int unsigned table_values[REFL_LUT_ENTRIES], int face,
                                           int qa, int qb);
    int ia;
    int ib;
    int fa;
    int fb;
    longint unsigned e00;
    longint unsigned e10;
    longint unsigned e01;
    longint unsigned e11;
    ia  = qa / 64 > 15 ? 15 : qa / 64;
    ib  = qb / 64 > 15 ? 15 : qb / 64;
    fa  = qa - 64 * ia;
    fb  = qb - 64 * ib;
    e00 = table_values[face*289+ia*17+ib];
    e10 = table_values[face*289+(ia+1)*17+ib];
    e01 = table_values[face*289+ia*17+ib+1];
    e11 = table_values[face*289+(ia+1)*17+ib+1];
    return round12((e00 * (64 - fa) + e10 * fa) * (64 - fb) + (e01 * (64 - fa) + e11 * fa) * fb);
  endfunction

  // A sample reads the four entries around its cell
  function automatic bit taps_poisoned(lane_class_t sample);
    int ia;
    int ib;
    int base;
    ia = sample.qa / 64 > 15 ? 15 : sample.qa / 64;
    ib = sample.qb / 64 > 15 ? 15 : sample.qb / 64;
    base = sample.face * 289 + ia * 17 + ib;
    return refl_poison[active_bank][base] || refl_poison[active_bank][base+17] ||
        refl_poison[active_bank][base+1] || refl_poison[active_bank][base+18];
  endfunction

  function automatic int unsigned widen(int unsigned value);
    return (value << 4) | (value >> 4);
  endfunction

  function automatic lane_shade_t model_lane(lane_class_t sample);
    lane_shade_t result;
    int unsigned id;
    int unsigned is;
    int unsigned diffuse;
    int unsigned emissive_diffuse;
    int unsigned specular;
    int unsigned color[3];
    int unsigned lit;
    id = bilinear(refl_id[active_bank], sample.face, sample.qa, sample.qb);
    is = bilinear(refl_is[active_bank], sample.face, sample.qa, sample.qb);
    diffuse = round12(longint'(id) * sample.gd);
    emissive_diffuse = job.desc.ke + round12(longint'(job.desc.kd) * diffuse);
    specular = round12(longint'(job.desc.ks) * round12(longint'(is) * sample.gs));
    color = '{sample.red, sample.green, sample.blue};
    result.take = sample.take;
    result.poisoned = sample.poisoned;
    if (job.desc.mode == MODE_COMPOSITE && taps_poisoned(sample)) begin
      result.poisoned = 1'b1;
      if (sample.take) lut_poisoned_count++;
    end
    result.index = sample.index;
    result.alpha = sample.alpha;
    for (int channel = 0; channel < 3; channel++) begin
      lit = round12(longint'(emissive_diffuse) * color[channel]) +
          round12(longint'(specular) * widen(int'(job.desc.spec_rgb[8*channel+:8])));
      if (lit > 4095) begin
        lit = 4095;
        saturated++;
      end
      case (channel)
        0: result.red = 12'(lit);
        1: result.green = 12'(lit);
        default: result.blue = 12'(lit);
      endcase
    end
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
            if (out_shade[lane] !== want.lanes[lane]) begin
              if (errors < 10)
                $error("lane %0d: got %p, expected %p", lane, out_shade[lane], want.lanes[lane]);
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

  // Load a set with about one entry in 128 marked poisoned by the DMA
  task automatic load_set(logic bank);
    $display("loading reflectance set %0d", bank);
    for (int index = 0; index < REFL_LUT_ENTRIES; index++) begin
      int unsigned id;
      int unsigned is;
      id = $urandom_range(0, 9) == 0 ? 4095 : $urandom_range(0, 4095);
      is = $urandom_range(0, 4095);
      refl_id[bank][index] = id;
      refl_is[bank][index] = is;
      refl_poison[bank][index] = $urandom_range(0, 127) == 0;
      @(posedge clk);
      #1;
      lut_we = 1'b1;
      lut_kind = LUT_REFL;
      lut_bank = bank;
      lut_index = 12'(index);
      lut_data = {$urandom, 4'($urandom), 12'(is), 4'($urandom), 12'(id)};
      lut_poison = refl_poison[bank][index];
    end
    @(posedge clk);
    #1;
    lut_we = 1'b0;
    lut_poison = 1'b0;
  endtask

  // Write one entry of a set
  task automatic refl_write(logic bank, int index, bit poisoned);
    refl_id[bank][index] = 2048;
    refl_is[bank][index] = 1024;
    refl_poison[bank][index] = poisoned;
    @(posedge clk);
    #1;
    lut_we = 1'b1;
    lut_kind = LUT_REFL;
    lut_bank = bank;
    lut_index = 12'(index);
    lut_data = {32'h0, 4'h0, 12'd1024, 4'h0, 12'd2048};
    lut_poison = poisoned;
    @(posedge clk);
    #1;
    lut_we = 1'b0;
    lut_poison = 1'b0;
  endtask

  task automatic send(lane_meta_t meta);
    expect_t want;
    want.meta   = meta;
    want.ignore = ignore_next;
    for (int lane = 0; lane < Npipe; lane++) begin
      if (meta.kind == TOK_GROUP) want.lanes[lane] = model_lane(next_class[lane]);
    end
    expected.push_back(want);
    @(posedge clk);
    #1;
    in_valid = 1'b1;
    in_meta  = meta;
    for (int lane = 0; lane < Npipe; lane++) in_class[lane] = next_class[lane];
  endtask

  task automatic idle(int cycles);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      in_valid = 1'b0;
    end
  endtask

  function automatic cube_q_t random_q();
    case ($urandom_range(
        0, 5
    ))
      0: return cube_q_t'(1024);
      1: return cube_q_t'(0);
      2: return cube_q_t'(64 * $urandom_range(0, 16));
      default: return cube_q_t'($urandom_range(0, 1024));
    endcase
  endfunction

  task automatic random_job();
    job = '0;
    job.desc.mode = $urandom_range(0, 3) == 0 ? MODE_MIP : MODE_COMPOSITE;
    job.desc.ke = 12'($urandom);
    job.desc.kd = 12'($urandom);
    job.desc.ks = 12'($urandom);
    job.desc.spec_rgb = 24'($urandom);
    if ($urandom_range(0, 3) == 0) job.desc.ke = 12'h000;
    $display("job: %s, ke %0d kd %0d ks %0d specular %h", job.desc.mode.name(), job.desc.ke,
             job.desc.kd, job.desc.ks, job.desc.spec_rgb);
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
      meta.kind = $urandom_range(0, 19) == 0 ? TOK_SCRUB : TOK_GROUP;
      meta.v = BP_COORD_W'($urandom);
      meta.group = GROUP_IDX_W'($urandom);
      for (int lane = 0; lane < Npipe; lane++) begin
        next_class[lane] = '0;
        next_class[lane].take = 1'($urandom);
        next_class[lane].poisoned = $urandom_range(0, 19) == 0;
        next_class[lane].index = 12'($urandom);
        next_class[lane].alpha = 12'($urandom);
        next_class[lane].red = 12'($urandom);
        next_class[lane].green = 12'($urandom);
        next_class[lane].blue = 12'($urandom);
        next_class[lane].gd = $urandom_range(0, 3) == 0 ? 12'hFFF : 12'($urandom);
        next_class[lane].gs = 12'($urandom);
        if ($urandom_range(0, 9) == 0) begin
          next_class[lane].face = 3'd4;
          next_class[lane].qa   = cube_q_t'(512);
          next_class[lane].qb   = cube_q_t'(512);
        end else begin
          next_class[lane].face = 3'($urandom_range(0, 5));
          next_class[lane].qa   = random_q();
          next_class[lane].qb   = random_q();
        end
      end
      send(meta);
      if ($urandom_range(0, 7) == 0) idle($urandom_range(1, 3));
    end
  endtask

  // Directed: a poisoned entry marks the samples whose cell it bounds, in composite mode only
  task automatic directed_lut_poison();
    lane_meta_t meta;
    $display("directed: reflectance entries stored poisoned");
    for (int index = 0; index < 60; index++) refl_write(active_bank, index, 1'b0);
    refl_write(active_bank, 18, 1'b1);
    job = '0;
    meta = '0;
    meta.kind = TOK_GROUP;
    for (int lane = 0; lane < Npipe; lane++) begin
      next_class[lane] = '0;
      next_class[lane].take = 1'b1;
      next_class[lane].face = 3'd0;
    end

    // Cells (0, 0) and (1, 1) use entry 18, cells (0, 2) and (2, 0) do not
    next_class[0].qa = cube_q_t'(0);
    next_class[0].qb = cube_q_t'(0);
    next_class[1].qa = cube_q_t'(64);
    next_class[1].qb = cube_q_t'(127);
    next_class[2].qa = cube_q_t'(0);
    next_class[2].qb = cube_q_t'(128);
    next_class[3].qa = cube_q_t'(128);
    next_class[3].qb = cube_q_t'(0);
    for (int mode = 0; mode < 2; mode++) begin
      job.desc.mode = mode == 0 ? MODE_COMPOSITE : MODE_MIP;
      send(meta);
      idle(1);
      wait (out_valid);
      @(negedge clk);
      for (int lane = 0; lane < 4; lane++) begin
        if (out_shade[lane].poisoned !== (mode == 0 && lane < 2)) begin
          $error("%s: lane %0d poisoned %b", job.desc.mode.name(), lane,
                 out_shade[lane].poisoned);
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
      foreach (ecc_refl[index]) begin
        if (ecc_refl[index].corrected) corrected_events++;
        if (ecc_refl[index].uncorrected) uncorrected_events++;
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
  // the unit asks for, and a full pass over the banks finds the word clean
  task automatic scrub_request_test();
    lane_meta_t meta;
    int addr;
    int corrected_before;
    int requests_before;
    addr = int'(dut.scrub_face_q) * 81 + int'(dut.scrub_row_q) * 9 + int'(dut.scrub_column_q);
    $display("scrub request: single flip at bank 0 address %0d of lane 1", addr);
    dut.g_lane[1].g_bank[0].g_set[0].u_refl.flip_bit(addr, 6);
    corrected_before = corrected_events;
    requests_before = scrub_requests;
    meta = '0;
    meta.kind = TOK_SCRUB;

    // Send one bubble, as the issue stage does, and wait for the request
    send(meta);
    idle(10);
    if (scrub_requests - requests_before != 1 || corrected_events - corrected_before != 1) begin
      $error("scrub read gave %0d requests and %0d corrected events, expected 1 and 1",
             scrub_requests - requests_before, corrected_events - corrected_before);
      errors++;
    end

    // Grant the write-back bubble, then read every entry once more
    for (int token = 0; token <= 6 * 81; token++) begin
      send(meta);
      idle(3);
    end
    idle(10);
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

  // Scrub: a flipped bit in bank (even, even) is corrected by a scrub read and written back
  task automatic scrub_test();
    lane_meta_t meta;
    int face;
    int row;
    int column;
    int addr;
    int previous;
    face = dut.scrub_face_q;
    row = dut.scrub_row_q;
    column = dut.scrub_column_q + 2;
    if (column > 8) begin
      column -= 9;
      row++;
      if (row > 8) begin
        row  = 0;
        face = (face + 1) % 6;
      end
    end
    addr = face * 81 + row * 9 + column;
    $display("scrub: single flip at bank 0 address %0d of lane 2", addr);
    dut.g_lane[2].g_bank[0].g_set[0].u_refl.flip_bit(addr, 3);
    previous = corrected_events;
    meta = '0;
    meta.kind = TOK_SCRUB;
    for (int token = 0; token < 6; token++) begin
      send(meta);
      idle(6);
    end
    if (corrected_events - previous != 1) begin
      $error("scrub saw %0d corrected events, expected 1", corrected_events - previous);
      errors++;
    end
    // A second flip next to the first is a single error only if the word was written back
    dut.g_lane[2].g_bank[0].g_set[0].u_refl.flip_bit(addr, 4);
    previous  = corrected_events;
    meta.kind = TOK_GROUP;
    for (int lane = 0; lane < Npipe; lane++) begin
      next_class[lane] = '0;
      next_class[lane].face = 3'(face);
      next_class[lane].qa = cube_q_t'(128 * row);
      next_class[lane].qb = cube_q_t'(128 * column);
    end
    send(meta);
    idle(30);
    if (uncorrected_events != 0 || corrected_events - previous != 1) begin
      $error("scrub write-back missing: %0d corrected, %0d uncorrectable events",
             corrected_events - previous, uncorrected_events);
      errors++;
    end

    $display("scrub: double flip in bank 3 of lane 0 at face 1, entry (1, 1)");
    dut.g_lane[0].g_bank[3].g_set[0].u_refl.flip_bit(81, 0);
    dut.g_lane[0].g_bank[3].g_set[0].u_refl.flip_bit(81, 1);
    meta.kind = TOK_GROUP;
    for (int lane = 0; lane < Npipe; lane++) begin
      next_class[lane] = '0;
      next_class[lane].face = 3'd1;
      next_class[lane].qa = cube_q_t'(32);
      next_class[lane].qb = cube_q_t'(32);
    end
    ignore_next = 1'b1;
    send(meta);
    ignore_next = 1'b0;
    idle(30);
    if (uncorrected_pulses != 1) begin
      $error("%0d uncorrectable pulses, expected 1", uncorrected_pulses);
      errors++;
    end
  endtask

  initial begin
    for (int lane = 0; lane < Npipe; lane++) begin
      in_class[lane]   = '0;
      next_class[lane] = '0;
    end
    job = '0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1'b1;

    load_set(1'b0);
    directed_lut_poison();
    load_set(1'b0);
    for (int round = 0; round < 3; round++) begin
      random_job();
      random_tokens(RandomTokens / 4);
    end

    $display("loading set 1 beside traffic");
    fork
      load_set(1'b1);
      begin
        random_job();
        random_tokens(RandomTokens / 4);
      end
    join
    idle(5);
    active_bank = 1'b1;
    random_job();
    random_tokens(RandomTokens / 4);
    active_bank = 1'b0;
    idle(5);

    abort_test();
    scrub_request_test();
    scrub_test();

    if (expected.size() != 0) begin
      $error("%0d tokens never came out", expected.size());
      errors++;
    end
    $display("%0d sample tokens checked, %0d saturated channels, %0d corrected events", checked,
             saturated, corrected_events);
    $display("%0d taken samples read a poisoned entry", lut_poisoned_count);
    if (lut_poisoned_count == 0) begin
      $error("no taken sample read a poisoned entry");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
