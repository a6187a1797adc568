// Front end unit test

module tb_frontend;

  import mvr_pkg::*;

  localparam cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned PortDesc = 0;
  localparam int unsigned PortLut = 1;
  localparam int unsigned PortRec = 2;
  localparam int unsigned Ports = 3;
  localparam longint WatchdogCycles = 3_000_000;

  // The rings lie inside the window, away from every buffer, so the overlap rule can reach them
  localparam axi_addr_t RingBase = 40'h00_6000_0000;
  localparam axi_addr_t RecBase = 40'h00_6800_0000;
  localparam axi_addr_t WinBase = 40'h00_1000_0000;
  localparam axi_addr_t WinLimit = 40'h00_8000_0000;
  localparam axi_addr_t LutArea = 40'h00_2000_0000;
  // The load reads the whole image, the padding after the reflectance table included
  localparam int unsigned LutBeats = LUT_IMAGE_BYTES / 16;
  localparam int unsigned ColorEntries = 4096;
  localparam int unsigned GmEntries = 256;
  localparam int unsigned ReflEntries = 1734;
  localparam logic [31:0] CorrLoad = 1;
  localparam logic [31:0] CorrRender = 2;
  localparam logic [31:0] CorrWarp = 4;

  typedef logic [31:0] desc_image_t[64];

  // Expected outcome of one job
  typedef struct {
    desc_image_t w;
    status_e     status;
    logic        loaded;
    logic        poisoned;
    logic        check_lut;
    logic [31:0] corrected;
    logic [31:0] uncorrected;
    logic        first_beat_failed;
    logic [31:0] crc;
    logic [15:0] bp_width;
    logic [15:0] bp_height;
    logic        cycles_lost;
  } job_t;

  logic clk;
  logic rst_n;

  logic enable;
  logic soft_abort;
  logic [15:0] ring_size;
  logic [15:0] ring_head;
  logic [1:0] abort_policy;
  logic [15:0] ring_tail;
  logic idle;
  logic [3:0] stage_busy;
  logic [3:0] stage_occupied;
  logic render_held;
  logic [3:0] recq_count;
  logic record_written;
  logic [IRQ_W-1:0] irq_set;

  axi_req_t req[Ports];
  axi_rsp_t rsp[Ports];

  logic setup_valid;
  logic setup_ready;
  job_desc_t setup_desc;
  view_matrix_t setup_matrix;
  logic [31:0] setup_bp_size;
  logic setup_done;
  job_setup_t setup;
  status_e setup_status;

  logic lut_we;
  lut_kind_e lut_kind;
  logic lut_bank;
  logic [11:0] lut_index;
  logic [63:0] lut_data;
  logic lut_poison;
  logic lut_active_bank;
  logic lut_uncorr;
  logic lut_uncorr_bank;

  logic render_start;
  job_cfg_t render_cfg;
  logic render_done;
  logic abort_req;
  logic abort_done;

  logic warp_valid;
  logic warp_ready;
  job_cfg_t warp_cfg;
  logic crc_valid;
  logic crc_ready;
  logic [31:0] crc;
  status_e crc_status;

  logic render_abort;
  logic render_wdog;
  logic [2:0] stage_clear;
  job_id_t load_job;
  job_id_t render_job;
  job_id_t warp_job;
  logic [31:0] corr_count[3];
  logic [31:0] uncorr_count[3];
  logic [31:0] corr_stage[3];
  logic [31:0] uncorr_stage[3];
  logic [1:0] render_stray;
  logic [31:0] render_stray_count;
  logic stray_pulse;
  logic stray_at_leave;
  logic render_poison;
  logic poison_pulse;
  logic poison_at_leave;
  ecc_event_t load_evt;
  ecc_event_t lut_evt;
  ecc_event_t desc_evt;
  job_id_t desc_job;
  ecc_event_t recq_evt;
  job_id_t recq_job;

  longint cycle;
  int unsigned errors;
  job_t jobs[$];
  int unsigned render_cycles;
  int unsigned warp_cycles;
  longint render_start_at[$];
  longint render_done_at[$];
  longint warp_done_at[$];
  longint desc_read_at[$];
  longint read_start_at[$];
  longint rec_address_at[$];
  logic rec_aw_waiting;
  logic desc_accepted;
  logic rec_presented;
  job_id_t render_order[$];
  int unsigned lut_fetches;
  int unsigned abort_render_at;
  int unsigned wdog_render_at;
  logic abort_with_wdog;
  logic abort_outside_render;
  int unsigned written_total;
  int unsigned render_elapsed;
  int unsigned irq_count[IRQ_W];
  logic [31:0] load_uncorr;
  ecc_event_t load_events[$];
  ecc_event_t logged_events[$];
  job_id_t logged_jobs[$];
  logic abort_open;
  logic abort_req_q;
  status_e warp_status;

  // Lane copies of the two physical LUT sets
  logic [63:0] color_lut[2][ColorEntries];
  logic [63:0] gm_lut[2][GmEntries];
  logic [31:0] refl_lut[2][ReflEntries];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Memory
  fe_axi_mem #(
      .PORTS  (Ports),
      .LATENCY(40)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (req),
      .rsp_o (rsp)
  );

  mvr_frontend #(
      .CFG(CFG)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .enable_i         (enable),
      .soft_abort_i     (soft_abort),
      .ring_base_i      (RingBase),
      .ring_size_i      (ring_size),
      .ring_head_i      (ring_head),
      .ring_reset_i     (1'b0),
      .rec_base_i       (RecBase),
      .win_base_i       (WinBase),
      .win_limit_i      (WinLimit),
      .abort_policy_i   (abort_policy),
      .ring_tail_o      (ring_tail),
      .idle_o           (idle),
      .stage_busy_o     (stage_busy),
      .stage_occupied_o (stage_occupied),
      .render_held_o    (render_held),
      .recq_count_o     (recq_count),
      .record_written_o (record_written),
      .irq_set_o        (irq_set),
      .desc_req_o       (req[PortDesc]),
      .desc_rsp_i       (rsp[PortDesc]),
      .lut_req_o        (req[PortLut]),
      .lut_rsp_i        (rsp[PortLut]),
      .rec_req_o        (req[PortRec]),
      .rec_rsp_i        (rsp[PortRec]),
      .desc_accepted_i  (desc_accepted),
      .rec_presented_i  (rec_presented),
      .setup_valid_o    (setup_valid),
      .setup_ready_i    (setup_ready),
      .setup_desc_o     (setup_desc),
      .setup_matrix_o   (setup_matrix),
      .setup_bp_size_o  (setup_bp_size),
      .setup_done_i     (setup_done),
      .setup_i          (setup),
      .setup_status_i   (setup_status),
      .lut_we_o         (lut_we),
      .lut_kind_o       (lut_kind),
      .lut_bank_o       (lut_bank),
      .lut_index_o      (lut_index),
      .lut_data_o       (lut_data),
      .lut_poison_o     (lut_poison),
      .lut_active_bank_o(lut_active_bank),
      .lut_uncorr_i     (lut_uncorr),
      .lut_uncorr_bank_i(lut_uncorr_bank),
      .render_start_o   (render_start),
      .render_cfg_o     (render_cfg),
      .render_done_i    (render_done),
      .abort_req_o      (abort_req),
      .abort_done_i     (abort_done),
      .warp_valid_o     (warp_valid),
      .warp_ready_i     (warp_ready),
      .warp_cfg_o       (warp_cfg),
      .crc_valid_i      (crc_valid),
      .crc_ready_o      (crc_ready),
      .crc_i            (crc),
      .crc_status_i     (crc_status),
      .render_abort_i   (render_abort),
      .render_wdog_i    (render_wdog),
      .stage_clear_o    (stage_clear),
      .load_job_o       (load_job),
      .render_job_o     (render_job),
      .warp_job_o       (warp_job),
      .corr_count_i     (corr_count),
      .uncorr_count_i   (uncorr_count),
      .render_stray_i   (render_stray),
      .render_poison_i  (render_poison),
      .load_evt_o       (load_evt),
      .lut_evt_o        (lut_evt),
      .desc_evt_o       (desc_evt),
      .desc_job_o       (desc_job),
      .recq_evt_o       (recq_evt),
      .recq_job_o       (recq_job)
  );

  // Error counts as the RAS unit would report them, constant per stage
  // The RAS shows the counts of a cycle RAS_COUNT_LAG cycles later, so the model's counts
  // pass through as many registers.
  logic [31:0] corr_now[3];
  logic [31:0] uncorr_now[3];
  logic [31:0] corr_delay[RAS_COUNT_LAG][3];
  logic [31:0] uncorr_delay[RAS_COUNT_LAG][3];

  assign corr_now[0] = corr_stage[0];
  assign corr_now[1] = corr_stage[1];
  assign corr_now[2] = corr_stage[2];
  assign uncorr_now[0] = (stage_clear[0] ? '0 : load_uncorr) + 32'(load_evt.uncorrected) +
      32'(lut_evt.uncorrected);
  assign uncorr_now[1] = uncorr_stage[1] + (stage_clear[1] ? '0 : render_stray_count) +
      32'(render_stray[0]) + 32'(render_stray[1]);
  assign uncorr_now[2] = uncorr_stage[2];

  always @(posedge clk) begin
    corr_delay[0]   <= corr_now;
    uncorr_delay[0] <= uncorr_now;
    for (int stage = 1; stage < RAS_COUNT_LAG; stage++) begin
      corr_delay[stage]   <= corr_delay[stage-1];
      uncorr_delay[stage] <= uncorr_delay[stage-1];
    end
  end

  assign corr_count   = corr_delay[RAS_COUNT_LAG-1];
  assign uncorr_count = uncorr_delay[RAS_COUNT_LAG-1];

  // Stray voxel beats of the render stage: one on request, one in the cycle the job leaves
  assign render_stray = {stray_pulse, stray_at_leave && (dut.warp_enter || dut.render_abort_end)};

  // Poisoned data used by the compositor, on request or in the cycle the job leaves
  assign render_poison = poison_pulse ||
      (poison_at_leave && (dut.warp_enter || dut.render_abort_end));

  always @(posedge clk) begin
    if (!rst_n) render_stray_count <= '0;
    else render_stray_count <= uncorr_now[1] - uncorr_stage[1];
  end

  // Count load-stage events as the RAS does, restarting when a job enters the stage and
  // showing the events of the current cycle
  always @(posedge clk) begin
    if (!rst_n) load_uncorr <= '0;
    else load_uncorr <= uncorr_now[0];
  end

  // Keep every load-stage event for the checks
  always @(posedge clk) begin
    if (rst_n && (load_evt.corrected || load_evt.uncorrected)) load_events.push_back(load_evt);
  end

  // Keep the events that are logged for no stage, with their job IDs
  always @(posedge clk) begin
    if (rst_n && (desc_evt.corrected || desc_evt.uncorrected)) begin
      logged_events.push_back(desc_evt);
      logged_jobs.push_back(desc_job);
    end
    if (rst_n && (recq_evt.corrected || recq_evt.uncorrected)) begin
      logged_events.push_back(recq_evt);
      logged_jobs.push_back(recq_job);
    end
  end

  // ---------------------------------------------------------------------
  // Stub setup engine
  // Its rules: the base plane is (nx + 2) x (ny + 2); a zero first matrix row is a view
  // error; BW*8 > pitch or BH*pitch > buffer size is a fit error; a supervolume gets short
  // tiles.
  // ---------------------------------------------------------------------

  function automatic status_e stub_setup_status(desc_image_t w);
    longint bw;
    longint bh;
    bw = longint'(w[DW_DIM_XY][11:0]) + 2;
    bh = longint'(w[DW_DIM_XY][27:16]) + 2;
    if (w[DW_MATRIX] == 0 && w[DW_MATRIX+1] == 0 && w[DW_MATRIX+2] == 0) return ST_REJ_VIEW;
    if (bw * 8 > longint'(w[DW_BP_PITCH]) || bh * longint'(w[DW_BP_PITCH]) > longint'(w[DW_BP_SIZE]))
      return ST_REJ_FIT;
    return ST_OK;
  endfunction

  initial begin
    setup_ready = 1'b0;
    setup_done = 1'b0;
    setup = '0;
    setup_status = ST_OK;
    forever begin
      @(posedge clk);
      setup_done  <= 1'b0;
      setup_ready <= ($urandom_range(3) == 0);
      if (setup_valid && setup_ready) begin
        desc_image_t w;
        job_setup_t result;
        status_e status;
        int unsigned delay;
        setup_ready <= 1'b0;
        for (int i = 0; i < 64; i++) w[i] = 0;
        w[DW_DIM_XY]   = {4'h0, setup_desc.ny, 4'h0, setup_desc.nx};
        w[DW_BP_PITCH] = setup_desc.bp_pitch;
        w[DW_BP_SIZE]  = setup_bp_size;
        for (int c = 0; c < 3; c++) w[DW_MATRIX+c] = setup_matrix[0][c];
        status = stub_setup_status(w);
        result = '0;
        result.bp_width = bp_coord_t'(setup_desc.nx + 2);
        result.bp_height = bp_coord_t'(setup_desc.ny + 2);
        result.tile_short = setup_desc.supervolume;
        delay = $urandom_range(300, 50);
        repeat (delay) @(posedge clk);
        if (!rst_n) continue;
        setup_done <= 1'b1;
        setup <= result;
        setup_status <= status;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Lane LUT copies
  // ---------------------------------------------------------------------

  always @(posedge clk) begin
    if (lut_we) begin
      unique case (lut_kind)
        LUT_COLOR: color_lut[lut_bank][lut_index] = lut_data;
        LUT_GM: gm_lut[lut_bank][lut_index] = lut_data;
        LUT_REFL: refl_lut[lut_bank][lut_index] = lut_data[31:0];
        default: begin
          $error("LUT write of an unknown kind");
          errors++;
        end
      endcase
    end
  end

  function automatic logic [63:0] mem_dword(axi_addr_t addr);
    return {u_mem.read_word(addr + 4), u_mem.read_word(addr)};
  endfunction

  function automatic int unsigned lut_mismatches(logic bank, axi_addr_t base);
    int unsigned bad;
    bad = 0;
    for (int i = 0; i < ColorEntries; i++) begin
      if (color_lut[bank][i] !== mem_dword(base + LUT_COLOR_OFFSET + 8 * i)) bad++;
    end
    for (int i = 0; i < GmEntries; i++) begin
      if (gm_lut[bank][i] !== mem_dword(base + LUT_GM_OFFSET + 8 * i)) bad++;
    end
    for (int i = 0; i < ReflEntries; i++) begin
      if (refl_lut[bank][i] !== u_mem.read_word(base + LUT_REFL_OFFSET + 4 * i)) bad++;
    end
    return bad;
  endfunction

  // ---------------------------------------------------------------------
  // Stub render units
  // ---------------------------------------------------------------------

  // RAS abort a fixed number of cycles into the render, driven from a register
  always @(posedge clk) begin
    render_abort <= rst_n && abort_render_at != 0 && render_elapsed == abort_render_at;
  end

  // Strip watchdog at a fixed render cycle, with a host abort in the same cycle on request
  always @(posedge clk) begin
    render_wdog <= rst_n && wdog_render_at != 0 && render_elapsed == wdog_render_at;
    if (abort_with_wdog)
      soft_abort <= rst_n && wdog_render_at != 0 && render_elapsed == wdog_render_at;
  end

  function automatic int find_job(job_id_t id);
    foreach (jobs[i]) if (jobs[i].w[DW_CTRL][15:0] == id) return i;
    return -1;
  endfunction

  initial begin
    render_done  = 1'b0;
    abort_done   = 1'b0;
    render_abort = 1'b0;
    forever begin
      @(posedge clk);
      if (render_start) begin
        int index;
        int unsigned bad;
        int unsigned elapsed;
        logic aborted;
        index = find_job(render_cfg.desc.job_id);
        render_order.push_back(render_cfg.desc.job_id);
        render_start_at.push_back(cycle);
        $display("[%0d] render start job %h on LUT set %0d", cycle, render_cfg.desc.job_id,
                 lut_active_bank);
        if (index < 0) begin
          $error("render start of an unknown job %h", render_cfg.desc.job_id);
          errors++;
        end else if (render_cfg.setup.tile_short != render_cfg.desc.supervolume) begin
          $error("job %h renders with the setup's tile choice lost", render_cfg.desc.job_id);
          errors++;
        end else if (jobs[index].check_lut) begin
          bad = lut_mismatches(lut_active_bank, render_cfg.desc.lut_base);
          if (bad != 0) begin
            $error("job %h renders from a LUT set with %0d wrong entries", render_cfg.desc.job_id,
                   bad);
            errors++;
          end
        end
        elapsed = 0;
        aborted = 1'b0;
        while (elapsed < render_cycles && !aborted && rst_n) begin
          @(posedge clk);
          elapsed++;
          render_elapsed <= elapsed;
          if (abort_req) aborted = 1'b1;
        end
        render_elapsed <= 0;
        if (rst_n && aborted) begin
          repeat (20) @(posedge clk);
          abort_done <= 1'b1;
          @(posedge clk);
          abort_done <= 1'b0;
        end else if (rst_n) begin
          render_done <= 1'b1;
          render_done_at.push_back(cycle + 1);
          @(posedge clk);
          render_done <= 1'b0;

          // Answer an abort that reaches the units with the last response, as the top does
          if (abort_req) begin
            repeat (20) @(posedge clk);
            abort_done <= 1'b1;
            @(posedge clk);
            abort_done <= 1'b0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------
  // Stub warp: CRC value derived from the job ID
  // ---------------------------------------------------------------------

  function automatic logic [31:0] stub_crc(job_id_t id);
    return 32'hC5C5_0000 ^ {16'h0, id};
  endfunction

  initial begin
    warp_ready = 1'b0;
    crc_valid = 1'b0;
    crc = '0;
    crc_status = ST_OK;
    forever begin
      @(posedge clk);
      warp_ready <= 1'b1;
      if (warp_valid && warp_ready) begin
        job_id_t id;
        id = warp_cfg.desc.job_id;
        warp_ready <= 1'b0;
        for (int unsigned i = 0; i < warp_cycles && rst_n; i++) @(posedge clk);
        if (!rst_n) continue;
        crc_valid <= 1'b1;
        crc <= stub_crc(id);
        crc_status <= warp_status;
        @(posedge clk);
        while (!crc_ready && rst_n) @(posedge clk);
        crc_valid <= 1'b0;
        warp_done_at.push_back(cycle);
      end
    end
  end

  // Check the abort handshake with the render units
  // An abort is open from the first cycle of abort_req_o to abort_done_i. The request must
  // stay up until the done, and no render may start while the units still abort.
  always @(posedge clk) begin
    abort_req_q <= rst_n && abort_req;
    if (!rst_n) begin
      abort_open <= 1'b0;
    end else begin
      if (abort_done && !abort_req) begin
        $error("abort done without a request");
        errors++;
      end
      if (abort_open && abort_req_q && !abort_req && !abort_done) begin
        $error("abort request dropped before the render units finished");
        errors++;
      end
      if (render_start && (abort_open || abort_req)) begin
        $error("render start of job %h while the render units abort", render_cfg.desc.job_id);
        errors++;
      end
      if (abort_done) abort_open <= 1'b0;
      else if (abort_req) abort_open <= 1'b1;
    end
  end

  // Host abort in every cycle in which no job holds or enters the render stage
  always @(posedge clk) begin
    if (abort_outside_render) soft_abort <= !(dut.render_valid_q || dut.render_enter);
  end

  // Port events of the cycle count, as the shared manager reports them at its own port
  assign desc_accepted = req[PortDesc].ar_valid && rsp[PortDesc].ar_ready;
  assign rec_presented = req[PortRec].aw_valid && !rec_aw_waiting;

  always @(posedge clk) begin
    if (!rst_n) rec_aw_waiting <= 1'b0;
    else rec_aw_waiting <= req[PortRec].aw_valid && !rsp[PortRec].aw_ready;
  end

  // Note descriptor reads and the first cycle of each record address
  always @(posedge clk) begin
    if (rst_n && desc_accepted) desc_read_at.push_back(cycle);
    if (rst_n && rec_presented) rec_address_at.push_back(cycle);
  end

  // Start a descriptor read only while the check stage holds no job
  always @(posedge clk) begin
    if (rst_n && dut.alloc_valid && dut.alloc_ready) read_start_at.push_back(cycle);
    if (rst_n && dut.alloc_valid && dut.alloc_ready && stage_occupied[0]) begin
      $error("[%0d] descriptor read of slot %0d started while the check stage holds a job",
             cycle, dut.alloc_slot);
      errors++;
    end
  end

  // Count LUT bursts and check their shape
  always @(posedge clk) begin
    if (rst_n && req[PortLut].ar_valid && rsp[PortLut].ar_ready) begin
      lut_fetches++;
      if (req[PortLut].ar.addr[11:4] + req[PortLut].ar.len > 255) begin
        $error("LUT burst at %h crosses 4 KiB", req[PortLut].ar.addr);
        errors++;
      end
    end
  end

  // LUT DMA on a shared manager beside another reader
  fe_shared_lut u_shared_lut (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  // ---------------------------------------------------------------------
  // Descriptors
  // ---------------------------------------------------------------------

  function automatic axi_addr_t lut_base_of(int unsigned set);
    return LutArea + 40'h1_0000 * set + 40'h30;
  endfunction

  function automatic void put_addr(ref desc_image_t w, input int unsigned word, axi_addr_t addr);
    w[word]   = addr[31:0];
    w[word+1] = {24'h0, addr[39:32]};
  endfunction

  // A good descriptor for a small u12 volume
  function automatic desc_image_t make_desc(job_id_t id, int unsigned set, logic reload);
    desc_image_t w;
    axi_addr_t   base;
    base = 40'h00_1000_0000 + 40'h10_0000 * id[7:0];
    for (int i = 0; i < 64; i++) w[i] = 32'h0;
    w[DW_CTRL] = {2'b00, 1'b0, 2'd0, 2'd0, 1'b0, 1'b0, reload, 2'd0, 2'd0, 2'(FMT_U12), id};
    w[DW_LUT] = {8'h00, 4'd2, 12'h800, 8'(set)};
    w[DW_DIM_XY] = {16'd24, 16'd40};
    w[DW_DIM_Z] = 32'd17;
    w[DW_WINDOW] = {16'd1, 16'd0};
    put_addr(w, DW_VOL_LO, base);
    put_addr(w, DW_MAP_LO, base + 40'h8_0000);
    put_addr(w, DW_LUTA_LO, lut_base_of(set));
    put_addr(w, DW_BP_LO, 40'h00_3000_0000 + 40'h10_0000 * id[7:0]);
    w[DW_BP_PITCH] = 32'd512;
    w[DW_BP_SIZE]  = 32'h0001_0000;
    put_addr(w, DW_IMG_LO, 40'h00_4000_0000 + 40'h10_0000 * id[7:0]);
    w[DW_IMG_DIM]   = {16'd64, 16'd64};
    w[DW_IMG_PITCH] = 32'd256;
    w[DW_MATRIX+0]  = 32'h0001_0000;
    w[DW_MATRIX+5]  = 32'h0001_0000;
    w[DW_MATRIX+10] = 32'h0001_0000;
    return w;
  endfunction

  function automatic logic [63:0] addr_of(desc_image_t w, int unsigned word);
    return {w[word+1], w[word]};
  endfunction

  function automatic logic in_window(logic [63:0] base, logic [63:0] bytes);
    return base >= 64'(WinBase) && base + bytes <= 64'(WinLimit);
  endfunction

  function automatic logic [63:0] volume_bytes(desc_image_t w);
    logic [63:0] bricks_x;
    bricks_x = (w[DW_DIM_XY][11:0] + 3) / 4;
    return (bricks_x + 7) / 8 * 8 * ((w[DW_DIM_XY][27:16] + 3) / 4) * ((w[DW_DIM_Z][11:0] + 3) / 4) *
        (w[DW_CTRL][17:16] == 0 ? 64 : 128);
  endfunction

  // The bitmap is read in whole beats
  function automatic logic [63:0] bitmap_bytes(desc_image_t w);
    logic [63:0] bricks;
    bricks = ((w[DW_DIM_XY][11:0] + 3) / 4) * ((w[DW_DIM_XY][27:16] + 3) / 4) *
        ((w[DW_DIM_Z][11:0] + 3) / 4);
    return 16 * ((bricks + 127) / 128);
  endfunction

  // Regions of the overlap rule: image, base plane, volume, bitmap, LUT image, rings
  typedef struct {
    logic [63:0] base;
    logic [63:0] bytes;
    logic        used;
  } region_t;

  function automatic void job_regions(desc_image_t w, output region_t region[7]);
    region[0] = '{addr_of(w, DW_IMG_LO), 64'(w[DW_IMG_DIM][31:16]) * w[DW_IMG_PITCH], 1'b1};
    region[1] = '{addr_of(w, DW_BP_LO), 64'(w[DW_BP_SIZE]), 1'b1};
    region[2] = '{addr_of(w, DW_VOL_LO), volume_bytes(w), 1'b1};
    region[3] = '{addr_of(w, DW_MAP_LO), bitmap_bytes(w), w[DW_CTRL][D0_SKIP_EN]};
    region[4] = '{addr_of(w, DW_LUTA_LO), 64'(LUT_IMAGE_BYTES), 1'b1};
    region[5] = '{64'(RingBase), 256 * 64'(ring_size), 1'b1};
    region[6] = '{64'(RecBase), 32 * 64'(ring_size), 1'b1};
  endfunction

  function automatic logic overlap_found(desc_image_t w);
    region_t region[7];
    job_regions(w, region);
    for (int a = 0; a < 2; a++) begin
      for (int b = a + 1; b < 7; b++) begin
        if (region[b].used && region[a].base < region[b].base + region[b].bytes &&
            region[b].base < region[a].base + region[a].bytes)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Reject status from the descriptor rules before the view setup, in the documented order
  function automatic status_e field_status(desc_image_t w);
    logic [63:0] vol;
    logic [63:0] bricks_x;
    logic [63:0] bricks_y;
    logic [63:0] bricks_z;
    logic [63:0] padded_x;
    logic [63:0] brick_bytes;
    int unsigned nx;
    int unsigned ny;
    int unsigned nz;
    int unsigned dim_max;
    int unsigned fmt;
    nx  = w[DW_DIM_XY][11:0];
    ny  = w[DW_DIM_XY][27:16];
    nz  = w[DW_DIM_Z][11:0];
    fmt = w[DW_CTRL][17:16];
    if (w[DW_CTRL][31:30] != 0 || w[DW_LUT][31:24] != 0) return ST_REJ_RESERVED;
    if (fmt == 3 || w[DW_CTRL][19:18] == 3 || w[DW_CTRL][26:25] == 3 || w[DW_CTRL][28:27] == 3)
      return ST_REJ_FORMAT;
    if (w[DW_CTRL][21:20] == 3) return ST_REJ_SS;
    dim_max = w[DW_CTRL][D0_SUPER] ? 2048 : CFG.max_dim;
    if (nx == 0 || ny == 0 || nz == 0 || nx > dim_max || ny > dim_max || nz > dim_max)
      return ST_REJ_DIMS;
    vol = addr_of(w, DW_VOL_LO);
    if ((fmt == 0 ? vol % 64 : vol % 128) != 0 || addr_of(
            w, DW_MAP_LO
        ) % 16 != 0 || addr_of(
            w, DW_LUTA_LO
        ) % 16 != 0 || addr_of(
            w, DW_BP_LO
        ) % 16 != 0 || w[DW_BP_PITCH] % 16 != 0 || addr_of(
            w, DW_IMG_LO
        ) % 16 != 0 || w[DW_IMG_PITCH] % 16 != 0)
      return ST_REJ_ALIGN;
    bricks_x = (nx + 3) / 4;
    bricks_y = (ny + 3) / 4;
    bricks_z = (nz + 3) / 4;
    padded_x = (bricks_x + 7) / 8 * 8;
    brick_bytes = fmt == 0 ? 64 : 128;
    if (!in_window(vol, padded_x * bricks_y * bricks_z * brick_bytes)) return ST_REJ_RANGE;
    if (w[DW_CTRL][23] && !in_window(addr_of(w, DW_MAP_LO), bitmap_bytes(w)))
      return ST_REJ_RANGE;
    if (!in_window(addr_of(w, DW_LUTA_LO), LUT_IMAGE_BYTES)) return ST_REJ_RANGE;
    if (!in_window(addr_of(w, DW_BP_LO), w[DW_BP_SIZE])) return ST_REJ_RANGE;
    for (int r = 0; r < 3; r++) begin
      for (int c = 0; c < 3; c++) begin
        int signed m;
        m = w[DW_MATRIX+4*r+c];
        if (m >= 128 * 65536 || m < -128 * 65536) return ST_REJ_VIEW;
      end
    end
    return ST_OK;
  endfunction

  // Reject status from every descriptor rule, in the documented precedence
  function automatic status_e expect_status(desc_image_t w);
    logic [63:0] img_w;
    logic [63:0] img_h;
    if (field_status(w) != ST_OK) return field_status(w);
    if (stub_setup_status(w) != ST_OK) return stub_setup_status(w);
    img_w = w[DW_IMG_DIM][15:0];
    img_h = w[DW_IMG_DIM][31:16];
    if (img_w == 0 || img_h == 0) return ST_REJ_DIMS;
    if (img_w * 4 > w[DW_IMG_PITCH]) return ST_REJ_FIT;
    if (!in_window(addr_of(w, DW_IMG_LO), img_h * w[DW_IMG_PITCH])) return ST_REJ_RANGE;
    if (overlap_found(w)) return ST_REJ_OVERLAP;
    return ST_OK;
  endfunction

  // ---------------------------------------------------------------------
  // LUT set rules: tag and valid bit per physical set
  // ---------------------------------------------------------------------

  int unsigned model_active;
  logic model_valid[2];
  int unsigned model_tag[2];

  function automatic void model_reset();
    model_active   = 0;
    model_valid[0] = 1'b0;
    model_valid[1] = 1'b0;
    model_tag[0]   = 0;
    model_tag[1]   = 0;
  endfunction

  // Returns whether the job loads; the load fails when it meets a DMA error
  function automatic logic model_job(int unsigned set, logic reload, logic dma_fails);
    int unsigned other;
    other = 1 - model_active;
    if (!reload && model_valid[model_active] && model_tag[model_active] == set) return 1'b0;
    if (!reload && model_valid[other] && model_tag[other] == set) begin
      model_active = other;
      return 1'b0;
    end
    if (reload) begin
      if (model_tag[0] == set) model_valid[0] = 1'b0;
      if (model_tag[1] == set) model_valid[1] = 1'b0;
    end
    model_tag[other] = set;
    model_valid[other] = !dma_fails;
    model_active = other;
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------

  task automatic reset_dut();
    rst_n = 1'b0;
    enable = 1'b0;
    soft_abort = 1'b0;
    abort_outside_render = 1'b0;
    ring_head = '0;
    jobs.delete();
    u_mem.ar_log[PortLut].delete();
    render_start_at.delete();
    render_done_at.delete();
    warp_done_at.delete();
    desc_read_at.delete();
    read_start_at.delete();
    rec_address_at.delete();
    render_order.delete();
    lut_fetches = 0;
    abort_render_at = 0;
    wdog_render_at = 0;
    abort_with_wdog = 1'b0;
    load_events.delete();
    logged_events.delete();
    logged_jobs.delete();
    model_reset();
    for (int i = 0; i < 64 * 32; i++) u_mem.write_byte(RecBase + i, 8'h00);
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    enable <= 1'b1;
  endtask

  // Write a descriptor at the head slot and ring the doorbell
  task automatic submit(job_t job);
    axi_addr_t slot_addr;
    slot_addr = RingBase + 256 * ring_head;
    for (int i = 0; i < 64; i++) u_mem.write_word(slot_addr + 4 * i, job.w[i]);
    jobs.push_back(job);
    @(posedge clk);
    ring_head <= (ring_head + 1 == ring_size) ? 16'd0 : ring_head + 1;
    @(posedge clk);
  endtask

  // Write several descriptors and ring the doorbell once for all of them
  task automatic submit_all(job_t batch[$]);
    int unsigned head;
    head = ring_head;
    foreach (batch[i]) begin
      for (int k = 0; k < 64; k++) u_mem.write_word(RingBase + 256 * head + 4 * k, batch[i].w[k]);
      jobs.push_back(batch[i]);
      head = (head + 1 == ring_size) ? 0 : head + 1;
    end
    @(posedge clk);
    ring_head <= 16'(head);
    @(posedge clk);
  endtask

  // Expected values of a job that completes normally or is rejected
  function automatic job_t plan_job(desc_image_t w, logic dma_fails = 1'b0);
    job_t job;
    job.w = w;
    job.status = expect_status(w);
    job.loaded = 1'b0;
    job.poisoned = 1'b0;
    job.check_lut = 1'b0;
    job.corrected = 0;
    job.uncorrected = 0;
    job.first_beat_failed = 1'b0;
    job.cycles_lost = 1'b0;
    job.crc = 0;
    job.bp_width = 0;
    job.bp_height = 0;
    // Fit and range rejections after the view setup give the base-plane size
    if ((job.status == ST_REJ_FIT || job.status == ST_REJ_RANGE) && field_status(w) == ST_OK) begin
      job.bp_width  = w[DW_DIM_XY][11:0] + 2;
      job.bp_height = w[DW_DIM_XY][27:16] + 2;
    end
    if (job.status == ST_OK) begin
      job.loaded = model_job(w[DW_LUT][7:0], w[DW_CTRL][D0_RELOAD], dma_fails);
      job.check_lut = !dma_fails;
      job.corrected = CorrLoad + CorrRender + CorrWarp;
      job.crc = stub_crc(w[DW_CTRL][15:0]);
      job.bp_width = w[DW_DIM_XY][11:0] + 2;
      job.bp_height = w[DW_DIM_XY][27:16] + 2;
      if (dma_fails) job.status = ST_ERROR;
    end
    return job;
  endfunction

  task automatic wait_records(int unsigned count);
    longint start;
    start = cycle;
    while (written_total < count) begin
      @(posedge clk);
      if (cycle - start > WatchdogCycles) $fatal(1, "timeout waiting for %0d records", count);
    end
  endtask

  // Count interrupt events per bit
  always @(posedge clk) begin
    for (int b = 0; b < IRQ_W; b++) begin
      if (!rst_n) irq_count[b] <= 0;
      else if (irq_set[b]) irq_count[b] <= irq_count[b] + 1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) written_total <= 0;
    else if (record_written) written_total <= written_total + 1;
  end

  // Compare every record with its job, in ring order
  task automatic check_records(string label);
    foreach (jobs[i]) begin
      axi_addr_t addr;
      logic [31:0] word[8];
      addr = RecBase + 32 * i;
      for (int k = 0; k < 8; k++) word[k] = u_mem.read_word(addr + 4 * k);
      if (word[0][15:0] !== (jobs[i].first_beat_failed ? 16'h0 : jobs[i].w[DW_CTRL][15:0]) ||
          word[0][23:16] !== jobs[i].status || word[0][24] !== jobs[i].loaded ||
          word[0][24+REC_FLAG_POISONED] !== jobs[i].poisoned ||
          word[1] !== jobs[i].corrected || word[2] !== jobs[i].uncorrected ||
          word[3] !== jobs[i].crc ||
          word[6] !== {jobs[i].bp_height, jobs[i].bp_width} || word[7] !== 0 ||
          word[4] == 0 || word[5] != 0) begin
        $error("%s: record %0d is %h %h %h %h %h %h %h %h, expected job %h status %h flags %b%b",
               label, i, word[0], word[1], word[2], word[3], word[4], word[5], word[6], word[7],
               jobs[i].w[DW_CTRL][15:0], jobs[i].status, jobs[i].poisoned, jobs[i].loaded);
        errors++;
      end

      // Count from the descriptor read address handshake to the record's first address cycle
      // A start cycle read back uncorrectable leaves the count undefined.
      if (jobs[i].cycles_lost) begin
        $display("[%0d] %s: record %0d cycle count not checked, its start cycle was lost",
                 cycle, label, i);
      end else if (i >= desc_read_at.size() || i >= rec_address_at.size()) begin
        $error("%s: record %0d has no descriptor read or record address at the ports", label, i);
        errors++;
      end else if ({word[5], word[4]} !== 64'(rec_address_at[i] - desc_read_at[i])) begin
        $error("%s: record %0d counts %0d cycles, the ports show %0d (cycles %0d to %0d)", label,
               i, {word[5], word[4]}, rec_address_at[i] - desc_read_at[i], desc_read_at[i],
               rec_address_at[i]);
        errors++;
      end
    end
    begin
      int unsigned expect_count[IRQ_W];
      for (int b = 0; b < IRQ_W; b++) expect_count[b] = 0;
      foreach (jobs[i]) begin
        expect_count[IRQ_JOB_DONE]++;
        if (jobs[i].status == ST_ERROR || jobs[i].status == ST_INTEGRITY)
          expect_count[IRQ_JOB_ERROR]++;
        if (jobs[i].status == ST_ABORTED || jobs[i].status == ST_WATCHDOG)
          expect_count[IRQ_JOB_ABORT]++;
        if (jobs[i].status >= ST_REJ_DIMS) expect_count[IRQ_JOB_REJECT]++;
      end
      for (int b = 0; b < IRQ_W; b++) begin
        if (irq_count[b] != expect_count[b]) begin
          $error("%s: %0d events on interrupt bit %0d, expected %0d", label, irq_count[b], b,
                 expect_count[b]);
          errors++;
        end
      end
    end
    if (ring_tail != jobs.size()) begin
      $error("%s: ring tail %0d, expected %0d", label, ring_tail, jobs.size());
      errors++;
    end
    $display("[%0d] %s: %0d records checked", cycle, label, jobs.size());
  endtask

  function automatic int unsigned lut_fetches_in(axi_addr_t lo, axi_addr_t hi);
    int unsigned count;
    count = 0;
    for (int i = 0; i < u_mem.ar_log[PortLut].size(); i++) begin
      if (u_mem.ar_log[PortLut][i].addr >= lo && u_mem.ar_log[PortLut][i].addr < hi) count++;
    end
    return count;
  endfunction

  // Beats a load reads: every burst of the image, in address order
  function automatic logic lut_bursts_cover(axi_addr_t base, int unsigned first, int unsigned last);
    axi_addr_t   next;
    int unsigned beats;
    next  = base;
    beats = 0;
    for (int unsigned i = first; i < last; i++) begin
      if (u_mem.ar_log[PortLut][i].addr != next) return 1'b0;
      next += 16 * (u_mem.ar_log[PortLut][i].len + 1);
      beats += u_mem.ar_log[PortLut][i].len + 1;
    end
    return beats == LutBeats;
  endfunction

  function automatic int unsigned lut_beats();
    int unsigned beats;
    beats = 0;
    for (int i = 0; i < u_mem.ar_log[PortLut].size(); i++) begin
      beats += u_mem.ar_log[PortLut][i].len + 1;
    end
    return beats;
  endfunction

  task automatic fill_lut(int unsigned set);
    axi_addr_t base;
    base = lut_base_of(set);
    for (int i = 0; i < LUT_IMAGE_BYTES; i += 4) u_mem.write_word(base + i, $urandom());
  endtask

  // ---------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------

  task automatic test_good_job();
    job_t job;
    $display("[%0d] test: one good job", cycle);
    reset_dut();
    u_mem.ar_log[PortLut].delete();
    job = plan_job(make_desc(16'h0101, 1, 1'b0));
    submit(job);
    wait_records(1);
    check_records("good job");
    if (!lut_bursts_cover(lut_base_of(1), 0, u_mem.ar_log[PortLut].size())) begin
      $error("good job: LUT bursts do not cover the image exactly once");
      errors++;
    end
  endtask

  task automatic test_reject_between();
    job_t job;
    desc_image_t bad;
    int unsigned desc_reads;
    $display("[%0d] test: rejected job between two good ones", cycle);
    reset_dut();
    u_mem.ar_log[PortLut].delete();
    desc_reads = u_mem.ar_log[PortDesc].size();
    submit(plan_job(make_desc(16'h0201, 1, 1'b0)));
    bad = make_desc(16'h0202, 3, 1'b0);
    bad[DW_DIM_Z] = 32'd0;
    submit(plan_job(bad));
    submit(plan_job(make_desc(16'h0203, 2, 1'b0)));
    wait_records(3);
    check_records("reject between");
    if (lut_fetches_in(lut_base_of(3), lut_base_of(3) + LUT_IMAGE_BYTES) != 0) begin
      $error("reject between: LUT fetched for the rejected job");
      errors++;
    end
    if (u_mem.ar_log[PortDesc].size() - desc_reads != 3) begin
      $error("reject between: %0d descriptor reads, expected 3",
             u_mem.ar_log[PortDesc].size() - desc_reads);
      errors++;
    end
    if (render_order.size() != 2 || render_order[0] != 16'h0201 || render_order[1] != 16'h0203)
    begin
      $error("reject between: render order wrong");
      errors++;
    end
  endtask

  task automatic test_reject_precedence();
    desc_image_t w;
    status_e intended[$];
    int unsigned count;
    $display("[%0d] test: reject precedence", cycle);
    reset_dut();
    ring_size = 64;

    // Build one descriptor per check, each with its intended status
    for (int unsigned k = 0; k < 26; k++) begin
      w = make_desc(16'h0300 + k, 1, 1'b0);
      unique case (k)
        0: begin
          w[DW_CTRL][31] = 1'b1;
          w[DW_DIM_XY]   = 0;
          intended.push_back(ST_REJ_RESERVED);
        end
        1: begin
          w[DW_CTRL][17:16] = 2'd3;
          put_addr(w, DW_VOL_LO, 40'h00_1000_0008);
          intended.push_back(ST_REJ_FORMAT);
        end
        2: begin
          w[DW_CTRL][D0_SUPER] = 1'b1;
          w[DW_DIM_Z] = 2049;
          intended.push_back(ST_REJ_DIMS);
        end
        3: begin
          w[DW_CTRL][21:20] = 2'd3;
          w[DW_DIM_Z] = 0;
          intended.push_back(ST_REJ_SS);
        end
        4: begin
          w[DW_DIM_Z] = CFG.max_dim + 1;
          intended.push_back(ST_REJ_DIMS);
        end
        5: begin
          put_addr(w, DW_VOL_LO, addr_of(w, DW_VOL_LO) + 64);
          intended.push_back(ST_REJ_ALIGN);
        end
        6: begin
          w[DW_BP_PITCH] = 520;
          intended.push_back(ST_REJ_ALIGN);
        end
        7: begin
          put_addr(w, DW_LUTA_LO, 40'h00_0800_0000);
          intended.push_back(ST_REJ_RANGE);
        end
        8: begin
          put_addr(w, DW_VOL_LO, WinLimit - 40'h800);
          intended.push_back(ST_REJ_RANGE);
        end
        9: begin
          w[DW_VOL_HI][8] = 1'b1;
          intended.push_back(ST_REJ_RANGE);
        end
        10: begin
          put_addr(w, DW_MAP_LO, 40'h00_0000_1000);
          w[DW_CTRL][D0_SUPER] = 1'b1;
          w[DW_DIM_Z] = CFG.max_dim + 1;
          intended.push_back(ST_OK);
        end
        11: begin
          put_addr(w, DW_MAP_LO, 40'h00_0000_1000);
          w[DW_CTRL][D0_SKIP_EN] = 1'b1;
          intended.push_back(ST_REJ_RANGE);
        end
        12: begin
          w[DW_MATRIX+6] = 32'h0080_0000;
          intended.push_back(ST_REJ_VIEW);
        end
        13: begin
          w[DW_MATRIX+3] = 32'h0200_0000;
          intended.push_back(ST_OK);
        end
        14: begin
          w[DW_MATRIX+0] = 0;
          intended.push_back(ST_REJ_VIEW);
        end
        15: begin
          w[DW_BP_SIZE] = 32'd1024;
          intended.push_back(ST_REJ_FIT);
        end
        16: begin
          w[DW_IMG_DIM] = {16'd64, 16'd0};
          intended.push_back(ST_REJ_DIMS);
        end
        17: begin
          w[DW_IMG_DIM] = {16'd64, 16'd65};
          intended.push_back(ST_REJ_FIT);
        end
        18: begin
          put_addr(w, DW_IMG_LO, WinLimit - 40'h100);
          intended.push_back(ST_REJ_RANGE);
        end
        19: begin
          w[DW_CTRL][17:16] = 2'(FMT_U8);
          put_addr(w, DW_VOL_LO, addr_of(w, DW_VOL_LO) + 64);
          intended.push_back(ST_OK);
        end
        20: begin
          w[DW_DIM_XY] = 0;
          put_addr(w, DW_IMG_LO, addr_of(w, DW_IMG_LO) + 8);
          intended.push_back(ST_REJ_DIMS);
        end
        21: begin
          put_addr(w, DW_MAP_LO, addr_of(w, DW_MAP_LO) + 4);
          put_addr(w, DW_BP_LO, 40'h00_0000_0000);
          intended.push_back(ST_REJ_ALIGN);
        end
        22: begin
          put_addr(w, DW_BP_LO, WinLimit);
          w[DW_MATRIX+1] = 32'hFF00_0000;
          intended.push_back(ST_REJ_RANGE);
        end
        23: begin
          w[DW_MATRIX+2] = 32'h8000_0000;
          w[DW_BP_SIZE]  = 32'd16;
          intended.push_back(ST_REJ_VIEW);
        end
        24: begin
          w[DW_BP_SIZE] = 32'd16;
          w[DW_IMG_DIM] = 32'd0;
          intended.push_back(ST_REJ_FIT);
        end
        25: begin
          intended.push_back(ST_REJ_DESC_ERR);
        end
        default: ;
      endcase
      if (expect_status(w) != intended[k] && intended[k] != ST_REJ_DESC_ERR)
        $fatal(
            1,
            "case %0d: rule model gives %h, the case intends %h",
            k,
            expect_status(
                w
            ),
            intended[k]
        );
      if (k == 25) begin
        job_t job;
        job.w = w;
        job.status = ST_REJ_DESC_ERR;
        job.loaded = 1'b0;
        job.poisoned = 1'b0;
        job.check_lut = 1'b0;
        job.corrected = 0;
        job.uncorrected = 0;
        job.first_beat_failed = 1'b0;
        job.crc = 0;
        job.bp_width = 0;
        job.bp_height = 0;
        u_mem.add_error(RingBase + 256 * ring_head + 64, RingBase + 256 * ring_head + 80);
        submit(job);
      end else begin
        submit(plan_job(w));
      end
    end
    count = jobs.size();
    wait_records(count);
    u_mem.clear_errors();
    check_records("reject precedence");
    ring_size = 16;
  endtask

  // Overlap rule: each output against each region, one step inside and touching on both sides
  task automatic test_overlap_rule();
    string names[7] = '{"image", "base plane", "volume", "bitmap", "LUT image", "ring", "records"};
    desc_image_t w;
    region_t region[7];
    status_e intended[$];
    job_id_t id;
    $display("[%0d] test: overlap rule", cycle);
    reset_dut();
    ring_size = 64;
    id = 16'h0800;

    for (int unsigned out = 0; out < 2; out++) begin
      for (int unsigned other = out + 1; other < 7; other++) begin
        for (int unsigned place = 0; place < 4; place++) begin
          logic [63:0] low;
          logic [63:0] high;
          w = make_desc(id, 1, 1'b0);
          if (other == 3) w[DW_CTRL][D0_SKIP_EN] = 1'b1;
          job_regions(w, region);
          // Move the base plane, whose size sets its end to the byte, next to the image
          low  = other == 1 ? region[0].base : region[other].base;
          high = other == 1 ? region[0].base + region[0].bytes :
              region[other].base + region[other].bytes;

          if (out == 1 || other == 1) begin
            unique case (place)
              0: begin
                put_addr(w, DW_BP_LO, 40'(low - 64'h1_0000));
                w[DW_BP_SIZE] = 32'h1_0001;
              end
              1: put_addr(w, DW_BP_LO, 40'(low - 64'h1_0000));
              2: put_addr(w, DW_BP_LO, 40'(high));
              default: put_addr(w, DW_BP_LO, 40'(high - 16));
            endcase
          end else begin
            unique case (place)
              0: put_addr(w, DW_IMG_LO, 40'(low - region[0].bytes + 16));
              1: put_addr(w, DW_IMG_LO, 40'(low - region[0].bytes));
              2: put_addr(w, DW_IMG_LO, 40'(high));
              default: put_addr(w, DW_IMG_LO, 40'(high - 16));
            endcase
          end
          intended.push_back(place == 0 || place == 3 ? ST_REJ_OVERLAP : ST_OK);
          if (expect_status(w) != intended[$])
            $fatal(1, "%s against %s, placement %0d: rule model gives %h, the case intends %h",
                   names[out], names[other], place, expect_status(w), intended[$]);
          submit(plan_job(w));
          id++;
        end
      end
    end

    // The bitmap counts only with skipping on
    w = make_desc(id, 1, 1'b0);
    job_regions(w, region);
    put_addr(w, DW_IMG_LO, 40'(region[3].base));
    if (expect_status(w) != ST_OK) $fatal(1, "bitmap without skipping: rule model rejects");
    submit(plan_job(w));
    id++;
    w = make_desc(id, 1, 1'b0);
    put_addr(w, DW_BP_LO, 40'(region[3].base - 64'h10));
    if (expect_status(w) != ST_OK) $fatal(1, "bitmap without skipping: rule model rejects");
    submit(plan_job(w));

    wait_records(jobs.size());
    check_records("overlap rule");
    ring_size = 16;
  endtask

  // LUT set sequence; each entry is a set and a reload flag
  task automatic run_lut_sequence(string label, int unsigned sets[$], logic reloads[$]);
    int unsigned expected_loads;
    $display("[%0d] test: %s", cycle, label);
    reset_dut();
    u_mem.ar_log[PortLut].delete();
    lut_fetches = 0;
    expected_loads = 0;
    foreach (sets[i]) begin
      job_t job;
      job = plan_job(make_desc(16'h0400 + i, sets[i], reloads[i]));
      if (job.loaded) expected_loads++;
      submit(job);
    end
    wait_records(sets.size());
    check_records(label);
    if (lut_beats() != expected_loads * LutBeats) begin
      $error("%s: %0d LUT beats read for %0d loads", label, lut_beats(), expected_loads);
      errors++;
    end
    $display("[%0d] %s: %0d loads, %0d LUT bursts", cycle, label, expected_loads,
             u_mem.ar_log[PortLut].size());
  endtask

  task automatic test_lut_sequences();
    run_lut_sequence("LUT sets A A B A B", '{1, 1, 2, 1, 2}, '{0, 0, 0, 0, 0});
    run_lut_sequence("LUT sets A A B A B with reload", '{1, 1, 2, 1, 2}, '{1, 1, 1, 1, 1});
    run_lut_sequence("LUT sets A A B A B mixed reload", '{1, 1, 2, 1, 2}, '{0, 1, 0, 0, 1});
  endtask

  // Reload that meets a DMA error, then the same set without reload
  task automatic test_failed_reload(logic abort_on_error);
    job_t job;
    axi_addr_t base;
    $display("[%0d] test: failed reload, abort policy %0d", cycle, abort_on_error);
    reset_dut();
    abort_policy = {abort_on_error, 1'b0};
    base = lut_base_of(1);

    submit(plan_job(make_desc(16'h0501, 1, 1'b0)));
    wait_records(1);

    // Edit the table in place and reload it through a faulty page
    fill_lut(1);
    u_mem.add_error(base + LUT_GM_OFFSET + 256, base + LUT_GM_OFFSET + 272);
    job = plan_job(make_desc(16'h0502, 1, 1'b1), 1'b1);
    job.uncorrected = 1;
    if (abort_on_error) begin
      job.status = ST_ABORTED;
      job.loaded = 1'b0;
      job.corrected = CorrLoad;
      job.crc = 0;
      job.bp_width = 0;
      job.bp_height = 0;
    end
    submit(job);
    wait_records(2);
    u_mem.clear_errors();

    // The next job must load set A again and see the edited table
    job = plan_job(make_desc(16'h0503, 1, 1'b0));
    if (!job.loaded) $fatal(1, "rule model keeps a set whose reload failed");
    submit(job);
    submit(plan_job(make_desc(16'h0504, 1, 1'b0)));
    wait_records(4);
    check_records(abort_on_error ? "failed reload, abort" : "failed reload");
    abort_policy = 2'b00;
  endtask

  // Back-to-back jobs: descriptor prefetch and no render gap
  task automatic test_back_to_back();
    int unsigned count;
    $display("[%0d] test: back-to-back jobs", cycle);
    reset_dut();
    render_cycles = 9000;
    warp_cycles = 3000;
    count = 6;
    for (int unsigned i = 0; i < count; i++) begin
      submit(plan_job(make_desc(16'h0600 + i, 1 + i % 2, 1'b0)));
    end
    wait_records(count);
    check_records("back-to-back");
    for (int unsigned i = 1; i < count; i++) begin
      longint gap;
      if (desc_read_at[i] > render_done_at[i-1]) begin
        $error("back-to-back: descriptor %0d read only after the previous render", i);
        errors++;
      end
      gap = render_start_at[i] - render_done_at[i-1];
      if (gap > 4) begin
        $error("back-to-back: job %0d starts %0d cycles after the previous render", i, gap);
        errors++;
      end
    end
    $display("[%0d] back-to-back: render gaps checked", cycle);
    render_cycles = 400;
    warp_cycles   = 100;
  endtask

  // A job whose base plane is read by the previous job's warp waits for it
  task automatic test_overlap();
    desc_image_t w;
    $display("[%0d] test: output overlap with the warp", cycle);
    reset_dut();
    render_cycles = 300;
    warp_cycles   = 2000;
    submit(plan_job(make_desc(16'h0701, 1, 1'b0)));
    w = make_desc(16'h0702, 1, 1'b0);
    put_addr(w, DW_BP_LO, 40'h00_3000_0000 + 40'h10_0000 * 8'h01 + 40'h100);
    submit(plan_job(w));
    w = make_desc(16'h0703, 1, 1'b0);
    put_addr(w, DW_BP_LO, 40'h00_3000_0000 + 40'h10_0000 * 8'h77);
    submit(plan_job(w));
    wait_records(3);
    check_records("overlap");
    if (render_start_at[1] < warp_done_at[0]) begin
      $error("overlap: job 2 rendered into the base plane of job 1 during its warp");
      errors++;
    end
    render_cycles = 400;
    warp_cycles   = 100;
  endtask

  // Aborts from the RAS unit and from the host
  task automatic test_aborts();
    job_t job;
    $display("[%0d] test: aborts", cycle);
    reset_dut();
    render_cycles = 2000;
    abort_render_at = 500;
    job = plan_job(make_desc(16'h0801, 1, 1'b0));
    job.status = ST_ABORTED;
    job.corrected = CorrLoad + CorrRender;
    job.crc = 0;
    job.bp_width = 0;
    job.bp_height = 0;
    submit(job);
    wait_records(1);
    abort_render_at = 0;
    submit(plan_job(make_desc(16'h0802, 1, 1'b0)));
    wait_records(2);

    // Host abort while the only job renders
    job = plan_job(make_desc(16'h0803, 2, 1'b0));
    job.status = ST_ABORTED;
    job.corrected = CorrLoad + CorrRender;
    job.crc = 0;
    job.bp_width = 0;
    job.bp_height = 0;
    submit(job);
    while (!render_start) @(posedge clk);
    repeat (100) @(posedge clk);
    soft_abort <= 1'b1;
    @(posedge clk);
    soft_abort <= 1'b0;
    wait_records(3);
    submit(plan_job(make_desc(16'h0804, 2, 1'b0)));
    wait_records(4);
    check_records("aborts");
    render_cycles = 400;
  endtask

  // An uncorrectable error in a copy drops its set
  task automatic test_uncorrectable();
    $display("[%0d] test: uncorrectable error in a LUT copy", cycle);
    reset_dut();
    submit(plan_job(make_desc(16'h0901, 1, 1'b0)));
    wait_records(1);
    submit(plan_job(make_desc(16'h0902, 2, 1'b0)));
    wait_records(2);

    // Set A now sits in the inactive bank, set B in the active one
    @(posedge clk);
    lut_uncorr <= 1'b1;
    lut_uncorr_bank <= !lut_active_bank;
    @(posedge clk);
    lut_uncorr <= 1'b0;
    model_valid[1-model_active] = 1'b0;
    submit(plan_job(make_desc(16'h0903, 1, 1'b0)));
    submit(plan_job(make_desc(16'h0904, 2, 1'b0)));
    wait_records(4);
    check_records("uncorrectable");
    if (!jobs[2].loaded) $fatal(1, "rule model keeps a set after an uncorrectable error");
  endtask

  // Host aborts with no job in the render stage leave every job untouched
  task automatic test_abort_outside_render();
    job_t job;
    $display("[%0d] test: host aborts with no job in the render stage", cycle);
    reset_dut();
    abort_outside_render = 1'b1;
    while (!soft_abort) @(posedge clk);
    submit(plan_job(make_desc(16'h0a01, 3, 1'b0)));
    job = plan_job(make_desc(16'h0a02, 3, 1'b0));
    if (job.loaded) $fatal(1, "rule model drops a set that loaded without error");
    submit(job);
    wait_records(2);
    abort_outside_render = 1'b0;
    @(posedge clk);
    soft_abort <= 1'b0;
    check_records("abort outside render");
    if (lut_beats() != LutBeats) begin
      $error("abort outside render: %0d LUT beats read, expected %0d", lut_beats(), LutBeats);
      errors++;
    end
  endtask

  // A host abort with a job in each stage aborts only the rendering job
  task automatic test_abort_all_stages();
    job_t job;
    longint start;
    job_id_t expect_order[$];
    $display("[%0d] test: host abort with every stage occupied", cycle);
    reset_dut();

    // Render and warp outlast a LUT load, so the stages fill behind the second job
    render_cycles = 10000;
    warp_cycles   = 20000;

    // Queue one job for each stage and one more in the descriptor buffer
    submit(plan_job(make_desc(16'h0c01, 1, 1'b0)));
    job = plan_job(make_desc(16'h0c02, 2, 1'b0));
    job.status = ST_ABORTED;
    job.corrected = CorrLoad + CorrRender;
    job.crc = 0;
    job.bp_width = 0;
    job.bp_height = 0;
    submit(job);
    submit(plan_job(make_desc(16'h0c03, 3, 1'b0)));
    submit(plan_job(make_desc(16'h0c04, 1, 1'b0)));
    submit(plan_job(make_desc(16'h0c05, 2, 1'b0)));

    // Wait for the second job to render while the others fill the stages around it
    start = cycle;
    while (!(render_order.size() == 2 && dut.warp_valid_q && dut.render_valid_q &&
             dut.load_valid_q && dut.check_busy)) begin
      @(posedge clk);
      if (cycle - start > WatchdogCycles) $fatal(1, "stages never all occupied");
    end
    $display("[%0d] warp, render, load and check stages occupied", cycle);
    repeat (50) @(posedge clk);
    soft_abort <= 1'b1;
    @(posedge clk);
    soft_abort <= 1'b0;

    wait_records(5);
    check_records("abort with every stage occupied");
    for (int unsigned i = 0; i < 5; i++) expect_order.push_back(16'h0c01 + i);
    if (render_order != expect_order) begin
      $error("abort with every stage occupied: render order %p, expected %p", render_order,
             expect_order);
      errors++;
    end
    if (warp_done_at.size() != 4) begin
      $error("abort with every stage occupied: %0d warps, expected 4", warp_done_at.size());
      errors++;
    end
    render_cycles = 400;
    warp_cycles   = 100;
  endtask

  // Reset in mid-traffic, then a clean job
  task automatic test_reset_in_traffic();
    $display("[%0d] test: reset during traffic", cycle);
    reset_dut();
    render_cycles = 3000;
    for (int unsigned i = 0; i < 4; i++) submit(plan_job(make_desc(16'h0b00 + i, 1 + i % 2, 1'b0)));
    repeat (9000) @(posedge clk);
    reset_dut();
    render_cycles = 400;
    submit(plan_job(make_desc(16'h0b10, 2, 1'b0)));
    wait_records(1);
    check_records("after reset");
  endtask

  // Check that the load logged exactly these erroring beats, by bits 35:4 of their addresses
  task automatic check_load_events(string label, axi_addr_t beats[$]);
    if (load_events.size() != beats.size()) begin
      $error("%s: %0d load events, expected %0d", label, load_events.size(), beats.size());
      errors++;
      return;
    end
    foreach (beats[i]) begin
      logic [31:0] expected;
      expected = beats[i][35:4];
      if (!load_events[i].uncorrected || load_events[i].corrected ||
          load_events[i].array_id != ARR_AXI_SHARED || load_events[i].index !== expected) begin
        $error("%s: load event %0d is uncorrected %0d array %0d index %h, expected index %h",
               label, i, load_events[i].uncorrected, load_events[i].array_id, load_events[i].index,
               expected);
        errors++;
      end
    end
    $display("[%0d] %s: %0d load events checked", cycle, label, beats.size());
  endtask

  // Compare the events logged for no stage with the erroring beats and their jobs
  task automatic check_logged_events(string label, axi_addr_t beats[$], job_id_t ids[$]);
    if (logged_events.size() != beats.size()) begin
      $error("%s: %0d logged events, expected %0d", label, logged_events.size(), beats.size());
      errors++;
      return;
    end
    foreach (beats[i]) begin
      logic [31:0] expected;
      expected = beats[i][35:4];
      if (!logged_events[i].uncorrected || logged_events[i].corrected ||
          logged_events[i].array_id != ARR_AXI_SHARED || logged_events[i].index !== expected ||
          logged_jobs[i] !== ids[i]) begin
        $error("%s: logged event %0d is uncorrected %0d array %0d index %h job %h, expected index %h job %h",
               label, i, logged_events[i].uncorrected, logged_events[i].array_id,
               logged_events[i].index, logged_jobs[i], expected, ids[i]);
        errors++;
      end
    end
    $display("[%0d] %s: %0d logged events checked", cycle, label, beats.size());
  endtask

  // Expected record of a descriptor whose read met an error
  function automatic job_t plan_desc_error(desc_image_t w, logic first_beat_failed);
    job_t job;
    job.w = w;
    job.status = ST_REJ_DESC_ERR;
    job.loaded = 1'b0;
    job.poisoned = 1'b0;
    job.check_lut = 1'b0;
    job.corrected = 0;
    job.uncorrected = 0;
    job.first_beat_failed = first_beat_failed;
    job.crc = 0;
    job.bp_width = 0;
    job.bp_height = 0;
    return job;
  endfunction

  // LUT read errors are logged with the beat's address, across bursts and pages
  task automatic test_lut_error_index();
    job_t job;
    axi_addr_t beats[$];
    $display("[%0d] test: LUT error log index", cycle);
    reset_dut();
    beats.push_back(lut_base_of(2) + 40'h1000 - (lut_base_of(2) & 40'hFFF));
    beats.push_back(lut_base_of(2) + LUT_COLOR_OFFSET + 8 * 4094);
    beats.push_back(lut_base_of(2) + LUT_IMAGE_BYTES - 16);
    u_mem.add_error(beats[0], beats[0] + 16);
    u_mem.add_error(beats[1], beats[1] + 16, AXI_RESP_DECERR);
    u_mem.add_error(beats[2], beats[2] + 16);
    job = plan_job(make_desc(16'h0c01, 2, 1'b0), 1'b1);
    job.uncorrected = beats.size();
    submit(job);
    wait_records(1);
    u_mem.clear_errors();
    check_records("LUT error index");
    check_load_events("LUT error index", beats);
  endtask

  // A descriptor read error rejects the job, and only a failed first beat clears its ID
  task automatic test_desc_error_beats();
    axi_addr_t slot;
    axi_addr_t beats[$];
    job_id_t ids[$];
    $display("[%0d] test: descriptor read errors by beat", cycle);
    reset_dut();
    slot = RingBase + 256 * ring_head;
    beats.push_back(slot + 16 * 2);
    ids.push_back(16'h0104);
    u_mem.add_error(slot + 16 * 2, slot + 16 * 3);
    submit(plan_desc_error(make_desc(16'h0104, 1, 1'b0), 1'b0));
    wait_records(1);
    u_mem.clear_errors();

    slot = RingBase + 256 * ring_head;
    beats.push_back(slot);
    ids.push_back(16'h0000);
    u_mem.add_error(slot, slot + 16, AXI_RESP_DECERR);
    submit(plan_desc_error(make_desc(16'h0d02, 1, 1'b0), 1'b1));
    wait_records(2);
    u_mem.clear_errors();

    slot = RingBase + 256 * ring_head;
    beats.push_back(slot + 16 * 15);
    ids.push_back(16'h0d03);
    u_mem.add_error(slot + 16 * 15, slot + 16 * 16);
    submit(plan_desc_error(make_desc(16'h0d03, 1, 1'b0), 1'b0));
    submit(plan_job(make_desc(16'h0d04, 1, 1'b0)));
    wait_records(4);
    u_mem.clear_errors();
    check_records("descriptor errors");
    check_logged_events("descriptor errors", beats, ids);
  endtask

  // Erroring beats that arrive after a policy abort are counted for the aborted load
  task automatic test_lut_abort_drain();
    job_t job;
    axi_addr_t beats[$];
    $display("[%0d] test: erroring beats in the drain of an aborted load", cycle);
    reset_dut();
    abort_policy = 2'b1 << POLICY_ABORT_AXI;
    for (int i = 7; i < 10; i++) beats.push_back(lut_base_of(3) + LUT_GM_OFFSET + 16 * i);
    u_mem.add_error(beats[0], beats[$] + 16);
    job = plan_job(make_desc(16'h1001, 3, 1'b0), 1'b1);
    job.status = ST_ABORTED;
    job.loaded = 1'b0;
    job.corrected = CorrLoad;
    job.uncorrected = beats.size();
    job.crc = 0;
    job.bp_width = 0;
    job.bp_height = 0;
    submit(job);
    submit(plan_job(make_desc(16'h1002, 1, 1'b0)));
    wait_records(2);
    u_mem.clear_errors();
    check_records("LUT abort drain");
    check_load_events("LUT abort drain", beats);
    abort_policy = 2'b00;
  endtask

  // An error response to a record write is logged for its job, and the tail still moves
  task automatic test_record_error();
    axi_addr_t beats[$];
    job_id_t ids[$];
    $display("[%0d] test: record write error", cycle);
    reset_dut();
    beats.push_back(RecBase + 32 * 1);
    ids.push_back(16'h0f02);
    u_mem.add_error(RecBase + 32 * 1 + 16, RecBase + 32 * 2);
    submit(plan_job(make_desc(16'h0f01, 1, 1'b0)));
    submit(plan_job(make_desc(16'h0f02, 1, 1'b0)));
    submit(plan_job(make_desc(16'h0f03, 1, 1'b0)));
    wait_records(3);
    u_mem.clear_errors();
    check_records("record error");
    check_logged_events("record error", beats, ids);
  endtask

  // A DECERR aborts the LUT load under the policy, and the record keeps its count
  task automatic test_lut_abort_count();
    job_t job;
    axi_addr_t beats[$];
    $display("[%0d] test: LUT load aborted by the policy", cycle);
    reset_dut();
    abort_policy = 2'b1 << POLICY_ABORT_AXI;
    beats.push_back(lut_base_of(3) + LUT_GM_OFFSET + 16 * 7);
    u_mem.add_error(beats[0], beats[0] + 16, AXI_RESP_DECERR);
    job = plan_job(make_desc(16'h0e01, 3, 1'b0), 1'b1);
    job.status = ST_ABORTED;
    job.loaded = 1'b0;
    job.corrected = CorrLoad;
    job.uncorrected = 1;
    job.crc = 0;
    job.bp_width = 0;
    job.bp_height = 0;
    submit(job);
    wait_records(1);
    u_mem.clear_errors();
    if (u_mem.read_word(RecBase + 8) == 0) begin
      $error("LUT abort: the record's uncorrected count is 0");
      errors++;
    end
    check_load_events("LUT abort", beats);

    // The next job of that set loads it again
    job = plan_job(make_desc(16'h0e02, 3, 1'b0));
    if (!job.loaded) $fatal(1, "rule model keeps a set whose load was aborted");
    submit(job);
    wait_records(2);
    check_records("LUT abort");
    abort_policy = 2'b00;
  endtask

  // Watchdog
  // Another client's beats are never held behind the LUT load on the shared port
  task automatic test_shared_port();
    int unsigned found;
    u_shared_lut.run("shared port, full ready", LutArea + 40'h40_0000, 0, 0, -1, found);
    errors += found;
    u_shared_lut.run("shared port, random ready", LutArea + 40'h50_0FC0, 30, 0, -1, found);
    errors += found;

    // Single-bit flips in the DMA's beat buffer are corrected, double-bit flips poison
    u_shared_lut.run("buffer single-bit flips", LutArea + 40'h60_0000, 0, 1, -1, found);
    errors += found;
    u_shared_lut.run("buffer double-bit flips", LutArea + 40'h70_0000, 0, 2, -1, found);
    errors += found;

    // An erroring beat stores its own entries poisoned and no others: colour entries 4000 and
    // 4001, the last reflectance entries, and none for the padding beat after them
    u_shared_lut.run("error on a colour beat", LutArea + 40'hA0_0000, 0, 0, 2000, found);
    errors += found;
    u_shared_lut.run("error on the last entry beat", LutArea + 40'h80_0000, 0, 0, 2609, found);
    errors += found;
    u_shared_lut.run("error on a padding beat", LutArea + 40'h90_0000, 0, 0, 2623, found);
    errors += found;
  endtask

  // Record counts near 2^32: each case gives the stage counts and whether the render aborts
  function automatic logic [31:0] saturated(longint unsigned sum);
    return sum > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(sum);
  endfunction

  task automatic test_count_saturation();
    typedef struct {
      string       label;
      logic [31:0] corr[3];
      logic [31:0] uncorr[3];
      logic        aborted;
    } count_case_t;
    count_case_t cases[$];
    cases.push_back('{"reaches the limit", '{32'hFFFF_FFF0, 32'h0000_000E, 32'h0000_0001},
                    '{32'h0, 32'h0, 32'h0}, 1'b0});
    cases.push_back('{"carry into the warp stage", '{32'hFFFF_FFF0, 32'h0000_0010, 32'h0000_0003},
                    '{32'h0, 32'h0, 32'h0}, 1'b0});
    cases.push_back('{"carry in the last sum", '{32'h8000_0000, 32'h7FFF_FFFF, 32'h0000_0002},
                    '{32'h0, 32'h0, 32'h0}, 1'b0});
    cases.push_back('{"uncorrected", '{32'h1, 32'h2, 32'h4}, '{32'h0, 32'hFFFF_FFFE, 32'h0000_0005},
                    1'b0});
    cases.push_back('{"aborted in the render stage", '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'h0},
                    '{32'h0, 32'h8000_0001, 32'h0}, 1'b1});
    $display("[%0d] test: record counts saturate", cycle);
    foreach (cases[i]) begin
      job_t job;
      reset_dut();
      for (int stage = 0; stage < 3; stage++) begin
        corr_stage[stage]   = cases[i].corr[stage];
        uncorr_stage[stage] = cases[i].uncorr[stage];
      end
      render_cycles = 2000;
      abort_render_at = cases[i].aborted ? 500 : 0;
      job = plan_job(make_desc(16'h0e01 + i, 1, 1'b0));
      if (cases[i].aborted) begin
        job.status = ST_ABORTED;
        job.corrected = saturated(longint'(cases[i].corr[0]) + cases[i].corr[1]);
        job.uncorrected = saturated(longint'(cases[i].uncorr[0]) + cases[i].uncorr[1]);
        job.crc = 0;
        job.bp_width = 0;
        job.bp_height = 0;
      end else begin
        job.corrected = saturated(longint'(cases[i].corr[0]) + cases[i].corr[1] + cases[i].corr[2]);
        job.uncorrected =
            saturated(longint'(cases[i].uncorr[0]) + cases[i].uncorr[1] + cases[i].uncorr[2]);
        if (job.uncorrected != 0) job.status = ST_ERROR;
      end
      submit(job);
      wait_records(1);
      check_records({"count saturation, ", cases[i].label});
    end
    corr_stage = '{CorrLoad, CorrRender, CorrWarp};
    uncorr_stage = '{32'h0, 32'h0, 32'h0};
    abort_render_at = 0;
    render_cycles = 400;
  endtask

  // Stray beats count as errors of the job but do not set record flag bit 1, also when
  // one arrives in the cycle the job leaves the render stage
  task automatic test_stray_at_leave();
    $display("[%0d] test: stray voxel beats, one in the cycle the job leaves the render stage",
             cycle);
    for (int aborted = 0; aborted < 2; aborted++) begin
      job_t job;
      logic [31:0] word;
      reset_dut();
      render_cycles = 2000;
      abort_render_at = aborted ? 500 : 0;
      stray_at_leave = 1'b1;
      job = plan_job(make_desc(16'h0f01 + aborted, 1, 1'b0));
      job.uncorrected = 2;
      if (aborted) begin
        job.status = ST_ABORTED;
        job.corrected = CorrLoad + CorrRender;
        job.crc = 0;
        job.bp_width = 0;
        job.bp_height = 0;
      end else begin
        job.status = ST_ERROR;
      end
      submit(job);
      while (!render_start) @(posedge clk);
      repeat (100) @(posedge clk);
      stray_pulse <= 1'b1;
      @(posedge clk);
      stray_pulse <= 1'b0;
      wait_records(1);
      check_records(aborted ? "stray beats, aborted job" : "stray beats");
      word = u_mem.read_word(RecBase);
      if (word[24+REC_FLAG_POISONED] !== 1'b0) begin
        $error("stray beats%s: record flag bit 1 set", aborted ? ", aborted job" : "");
        errors++;
      end
    end
    stray_at_leave = 1'b0;
    abort_render_at = 0;
    render_cycles = 400;
  endtask

  // Host aborts around the last response of a job, with the next job waiting in the load
  // stage. The job holds the render stage up to the cycle after render_done_i, so an abort
  // that takes effect in that cycle or earlier ends it and a later one has no effect.
  task automatic test_abort_at_render_end();
    $display("[%0d] test: host abort around the render stage's last response", cycle);
    for (int offset = -2; offset <= 2; offset++) begin
      job_t job;
      longint start;
      string label;
      label = $sformatf("abort %0d cycles from render done", offset);
      reset_dut();
      render_cycles = 3000;

      // Render one job while the next one loads the same set and waits
      job = plan_job(make_desc(16'h1001 + 16'(offset + 2) * 16'h10, 1, 1'b0));
      if (offset <= 1) begin
        job.status = ST_ABORTED;
        job.corrected = CorrLoad + CorrRender;
        job.crc = 0;
        job.bp_width = 0;
        job.bp_height = 0;
      end
      submit(job);
      submit(plan_job(make_desc(16'h1002 + 16'(offset + 2) * 16'h10, 1, 1'b0)));

      // Place the abort relative to the cycle render_done_i is sampled
      start = cycle;
      while (!render_start) begin
        @(posedge clk);
        if (cycle - start > WatchdogCycles) $fatal(1, "%s: no render start", label);
      end
      repeat (render_cycles + offset) @(posedge clk);
      if (!(dut.load_valid_q && !stage_busy[1])) begin
        $error("%s: next job not waiting in the load stage", label);
        errors++;
      end
      soft_abort <= 1'b1;
      @(posedge clk);
      soft_abort <= 1'b0;

      wait_records(2);
      check_records(label);
      if (render_order.size() != 2) begin
        $error("%s: %0d render starts, expected 2", label, render_order.size());
        errors++;
      end
    end
    render_cycles = 400;
  endtask

  // A job with an uncorrectable error ends ST_ERROR also when its read-back does not match
  task automatic test_status_precedence();
    typedef struct {
      string       label;
      status_e     warp;
      logic [31:0] render_uncorr;
      logic [31:0] warp_uncorr;
      status_e     status;
    } status_case_t;
    status_case_t cases[$];
    cases.push_back('{"integrity alone", ST_INTEGRITY, 32'h0, 32'h0, ST_INTEGRITY});
    cases.push_back('{"integrity after a render error", ST_INTEGRITY, 32'h1, 32'h0, ST_ERROR});
    cases.push_back('{"integrity after a warp error", ST_INTEGRITY, 32'h0, 32'h1, ST_ERROR});
    cases.push_back('{"read-back error", ST_ERROR, 32'h0, 32'h0, ST_ERROR});
    $display("[%0d] test: record status precedence", cycle);
    foreach (cases[i]) begin
      job_t job;
      reset_dut();
      warp_status = cases[i].warp;
      uncorr_stage[1] = cases[i].render_uncorr;
      uncorr_stage[2] = cases[i].warp_uncorr;
      job = plan_job(make_desc(16'h1101 + i, 1, 1'b0));
      job.status = cases[i].status;
      job.uncorrected = cases[i].render_uncorr + cases[i].warp_uncorr;
      submit(job);
      wait_records(1);
      check_records({"status precedence, ", cases[i].label});
    end
    warp_status = ST_OK;
    uncorr_stage = '{32'h0, 32'h0, 32'h0};
  endtask

  // An abort and the strip watchdog in one cycle give ST_WATCHDOG, and the first abort to
  // take effect decides otherwise
  task automatic test_abort_and_watchdog();
    typedef struct {
      string       label;
      int unsigned abort_at;
      int unsigned wdog_at;
      logic        host;
      status_e     status;
    } wdog_case_t;
    wdog_case_t cases[$];
    cases.push_back('{"watchdog alone", 0, 500, 1'b0, ST_WATCHDOG});
    cases.push_back('{"watchdog and policy abort in one cycle", 500, 500, 1'b0, ST_WATCHDOG});
    cases.push_back('{"watchdog and host abort in one cycle", 0, 500, 1'b1, ST_WATCHDOG});
    cases.push_back('{"policy abort a cycle before the watchdog", 499, 500, 1'b0, ST_ABORTED});
    cases.push_back('{"watchdog a cycle before the policy abort", 501, 500, 1'b0, ST_WATCHDOG});
    $display("[%0d] test: abort and strip watchdog", cycle);
    foreach (cases[i]) begin
      job_t job;
      reset_dut();
      render_cycles = 2000;
      abort_render_at = cases[i].abort_at;
      wdog_render_at = cases[i].wdog_at;
      abort_with_wdog = cases[i].host;
      job = plan_job(make_desc(16'h1201 + 16'(i), 1, 1'b0));
      job.status = cases[i].status;
      job.corrected = CorrLoad + CorrRender;
      job.crc = 0;
      job.bp_width = 0;
      job.bp_height = 0;
      submit(job);
      wait_records(1);
      abort_with_wdog = 1'b0;
      soft_abort <= 1'b0;
      check_records({"abort and watchdog, ", cases[i].label});
    end
    abort_render_at = 0;
    wdog_render_at = 0;
    render_cycles = 400;
  endtask

  // Flip two bits of a job's record queue entry in the cycle after its result is written
  task automatic flip_recq_entry(job_id_t id, logic accept_word, int unsigned first_bit);
    fork
      begin
        int unsigned entry;
        do @(posedge clk); while (!(dut.u_recq.post_pick && dut.u_recq.post_data.job_id == id));
        entry = dut.u_recq.post_data.index;
        #1;
        if (accept_word) begin
          dut.u_recq.u_accept.flip_bit(entry, first_bit);
          dut.u_recq.u_accept.flip_bit(entry, first_bit + 1);
        end else begin
          dut.u_recq.u_result.flip_bit(entry, first_bit);
          dut.u_recq.u_result.flip_bit(entry, first_bit + 1);
        end
        $display("[%0d] flipped bits %0d and %0d of %s entry %0d, job %h", cycle, first_bit,
                 first_bit + 1, accept_word ? "acceptance" : "result", entry, id);
      end
    join_none
  endtask

  // An uncorrectable record queue entry gives ST_ERROR only to a job that would end ST_OK,
  // ST_ERROR or ST_INTEGRITY, and the read counts in the job's record
  task automatic test_recq_uncorrectable();
    typedef enum {
      JobGood,
      JobRejected,
      JobHostAbort,
      JobPolicyAbort,
      JobWatchdog
    } job_kind_e;
    typedef struct {
      string       label;
      job_kind_e   kind;
      logic        accept_word;
      int unsigned first_bit;
      status_e     status;
    } entry_case_t;
    entry_case_t cases[$];
    int unsigned status_bit;
    int unsigned check_bit;

    // The status sits below the job ID at the top of the result word, and the check bits
    // follow the data
    status_bit = $bits(dut.u_recq.result_rdata) - $bits(job_id_t) - $bits(status_e);
    check_bit = $bits(dut.u_recq.result_rdata);
    cases.push_back('{"good job, status bits", JobGood, 1'b0, status_bit, ST_ERROR});
    cases.push_back('{"rejected job, status bits", JobRejected, 1'b0, status_bit, ST_REJ_DIMS});
    cases.push_back('{"host abort, status bits", JobHostAbort, 1'b0, status_bit, ST_ABORTED});
    cases.push_back('{"policy abort, check bits", JobPolicyAbort, 1'b0, check_bit, ST_ABORTED});
    cases.push_back('{"watchdog, acceptance time", JobWatchdog, 1'b1, 4, ST_WATCHDOG});
    $display("[%0d] test: uncorrectable record queue entry", cycle);
    foreach (cases[i]) begin
      job_t job;
      desc_image_t w;
      job_id_t id;
      reset_dut();
      render_cycles = 2000;
      id = 16'h1301 + 16'(i);
      w = make_desc(id, 1, 1'b0);
      if (cases[i].kind == JobRejected) w[DW_DIM_Z] = 32'd0;
      job = plan_job(w);
      if (cases[i].kind inside {JobHostAbort, JobPolicyAbort, JobWatchdog}) begin
        job.corrected = CorrLoad + CorrRender;
        job.crc = 0;
        job.bp_width = 0;
        job.bp_height = 0;
      end
      if (cases[i].kind == JobPolicyAbort) abort_render_at = 500;
      if (cases[i].kind == JobWatchdog) wdog_render_at = 500;
      job.status = cases[i].status;
      job.uncorrected = 1;
      job.cycles_lost = cases[i].accept_word;
      flip_recq_entry(id, cases[i].accept_word, cases[i].first_bit);
      submit(job);
      if (cases[i].kind == JobHostAbort) begin
        while (!render_start) @(posedge clk);
        repeat (100) @(posedge clk);
        soft_abort <= 1'b1;
        @(posedge clk);
        soft_abort <= 1'b0;
      end
      wait_records(1);
      abort_render_at = 0;
      wdog_render_at = 0;
      check_records({"uncorrectable entry, ", cases[i].label});
    end
    render_cycles = 400;
  endtask

  // Record flag bit 1 follows the compositor's poison events of the job alone: an event while
  // it renders or in the cycle it leaves sets it, the next job's record has it clear, and
  // uncorrected counts in every stage leave it clear
  task automatic test_poison_flag();
    $display("[%0d] test: poisoned data used by the compositor", cycle);
    reset_dut();
    render_cycles = 1000;
    for (int when = 0; when < 3; when++) begin
      job_t job;
      job = plan_job(make_desc(16'h1001 + 16'(when), 1, 1'b0));
      job.poisoned = when < 2;
      if (when == 2) begin
        uncorr_stage = '{32'h0, 32'h3, 32'h2};
        job.uncorrected = 5;
        job.status = ST_ERROR;
      end
      poison_at_leave = when == 1;
      submit(job);
      while (!render_start) @(posedge clk);
      repeat (200) @(posedge clk);
      if (when == 0) begin
        poison_pulse <= 1'b1;
        @(posedge clk);
        poison_pulse <= 1'b0;
      end
      wait_records(jobs.size());
      poison_at_leave = 1'b0;
      uncorr_stage = '{32'h0, 32'h0, 32'h0};
    end
    check_records("poisoned data");
    render_cycles = 400;
  endtask

  // STATUS shows a job in exactly one stage. A job is in the sending stage up to and
  // including the cycle of its hand-over and in the receiving stage from the next cycle.
  // A job that loads nothing and waits behind a long render therefore reads load_busy 1
  // from the cycle after the check passes it on to the cycle it enters the render stage
  // (the cycle before its render start), and 0 from the next cycle. The load watchdog
  // counts none of the cycles in which the loaded job waits.
  typedef struct {
    longint     at;
    logic [3:0] occupied;
    logic [3:0] busy;
    logic       passed;
    logic       waiting;
    logic       entering;
    logic       warp_entering;
    logic       warp_leaving;
  } status_sample_t;

  // Check a STATUS stage bit in one sampled cycle
  function automatic void expect_stage_bit(status_sample_t sample, int unsigned bit_index,
                                           logic value, string what);
    if (sample.occupied[bit_index] !== value) begin
      $error("load wait: %s, cycle %0d reads stage bits %b", what, sample.at, sample.occupied);
      errors++;
    end
  endfunction

  task automatic test_load_wait_status();
    status_sample_t trace[$];
    job_id_t first_id;
    job_id_t second_id;
    job_t second;
    longint start;
    int passed_at;
    int entered_at;
    int warp_at;
    int warp_end_at;
    int unsigned waited;
    int unsigned wrong_busy;
    int unsigned wrong_free;
    int unsigned counted;

    $display("[%0d] test: STATUS stage bits while a loaded job waits for the render stage",
             cycle);
    reset_dut();
    render_cycles = 3000;
    first_id = 16'h1401;
    second_id = 16'h1402;

    // Render one job and queue one behind it on the same LUT set
    submit(plan_job(make_desc(first_id, 1, 1'b0)));
    second = plan_job(make_desc(second_id, 1, 1'b0));
    if (second.loaded) $fatal(1, "load wait: rule model loads the set held valid");
    submit(second);

    // Sample every cycle between the clock edges until the second job is well into its render
    start = cycle;
    entered_at = -1;
    forever begin
      status_sample_t sample;
      @(negedge clk);
      if (cycle - start > WatchdogCycles) $fatal(1, "load wait: second job never rendered");
      sample.at = cycle;
      sample.occupied = stage_occupied;
      sample.busy = stage_busy;
      sample.passed = dut.pass_valid && dut.pass_ready && dut.pass_cfg.desc.job_id == second_id;
      sample.waiting = dut.load_valid_q && dut.load_state_q == dut.LOAD_READY &&
          dut.load_cfg_q.desc.job_id == second_id;
      sample.entering = dut.render_enter && dut.load_cfg_q.desc.job_id == second_id;
      sample.warp_entering = warp_valid && warp_ready && warp_cfg.desc.job_id == first_id;
      sample.warp_leaving = crc_valid && crc_ready && crc == stub_crc(first_id);
      trace.push_back(sample);
      if (render_start && render_cfg.desc.job_id == second_id && entered_at < 0)
        entered_at = trace.size() - 2;
      if (entered_at >= 0 && trace.size() > entered_at + 300) break;
    end

    // Find the hand-overs of the two jobs
    passed_at = -1;
    warp_at = -1;
    warp_end_at = -1;
    foreach (trace[i]) begin
      if (trace[i].passed) passed_at = i;
      if (trace[i].warp_entering) warp_at = i;
      if (trace[i].warp_leaving && warp_end_at < 0) warp_end_at = i;
    end
    if (passed_at < 0 || warp_at < 0 || warp_end_at < 0 || !trace[entered_at].entering) begin
      $error("load wait: hand-overs not seen (load %0d, render %0d, warp %0d to %0d)", passed_at,
             entered_at, warp_at, warp_end_at);
      errors++;
      return;
    end
    $display("[%0d] load wait: check to load at %0d, render entry at %0d, warp from %0d to %0d",
             cycle, trace[passed_at].at, trace[entered_at].at, trace[warp_at].at,
             trace[warp_end_at].at);

    // Load bit from the cycle after the check hands over to the render entry, then clear
    wrong_busy = 0;
    wrong_free = 0;
    waited = 0;
    counted = 0;
    for (int i = passed_at + 1; i <= entered_at; i++) begin
      if (!trace[i].occupied[1]) begin
        if (wrong_free == 0)
          $error("load wait: load_busy 0 in cycle %0d while the job waits in the load stage",
                 trace[i].at);
        wrong_free++;
      end
      if (trace[i].waiting) begin
        waited++;
        if (trace[i].busy[1]) counted++;
      end
    end
    for (int i = entered_at + 1; i < trace.size(); i++) begin
      if (trace[i].occupied[1]) begin
        if (wrong_busy == 0)
          $error("load wait: load_busy 1 in cycle %0d after the job entered the render stage",
                 trace[i].at);
        wrong_busy++;
      end
    end
    errors += wrong_free + wrong_busy;
    $display("[%0d] load wait: %0d cycles in the load stage, %0d of them waiting loaded", cycle,
             entered_at - passed_at, waited);
    if (waited < 1000) begin
      $error("load wait: the job waited loaded for %0d cycles, expected at least 1000", waited);
      errors++;
    end
    if (counted != 0) begin
      $error("load wait: the load watchdog counts %0d of the job's waiting cycles", counted);
      errors++;
    end

    // Each hand-over moves the job to the next stage bit in the cycle after it
    expect_stage_bit(trace[passed_at], 0, 1'b1, "check_busy 0 at the check's hand-over");
    expect_stage_bit(trace[passed_at], 1, 1'b0, "load_busy 1 at the check's hand-over");
    expect_stage_bit(trace[passed_at+1], 0, 1'b0, "check_busy 1 after the check's hand-over");
    expect_stage_bit(trace[entered_at], 2, 1'b0, "render_busy 1 at the render entry");
    expect_stage_bit(trace[entered_at+1], 2, 1'b1, "render_busy 0 after the render entry");
    expect_stage_bit(trace[warp_at], 2, 1'b1, "render_busy 0 at the warp entry");
    expect_stage_bit(trace[warp_at], 3, 1'b0, "warp_busy 1 at the warp entry");
    expect_stage_bit(trace[warp_at+1], 2, 1'b0, "render_busy 1 after the warp entry");
    expect_stage_bit(trace[warp_at+1], 3, 1'b1, "warp_busy 0 after the warp entry");
    expect_stage_bit(trace[warp_end_at], 3, 1'b1, "warp_busy 0 at the warp's result");
    expect_stage_bit(trace[warp_end_at+1], 3, 1'b0, "warp_busy 1 after the warp's result");

    wait_records(2);
    check_records("load wait");
    render_cycles = 400;
  endtask

  // A checked job that waits for the load stage still holds the check stage, so the next
  // descriptor is read in the cycle after it leaves and not before. STATUS.check_busy reads
  // 1 while it waits, and the check watchdog counts none of the waiting cycles. A rejected
  // job leaves the check stage at once.
  task automatic test_check_wait(logic reject_second);
    string label;
    job_t batch[$];
    job_id_t ids[4];
    longint left_at[4];
    longint start;
    int unsigned waited;
    int unsigned counted;
    int unsigned shown_free;
    int unsigned missed;

    label = reject_second ? "check wait after a reject" : "check wait";
    $display("[%0d] test: %s", cycle, label);
    reset_dut();
    ring_size = 8;
    render_cycles = 6000;

    // Render one long job and queue three behind it with one doorbell
    for (int k = 0; k < 4; k++) begin
      desc_image_t w;
      ids[k] = (reject_second ? 16'h1511 : 16'h1501) + 16'(k);
      left_at[k] = -1;
      w = make_desc(ids[k], 1, 1'b0);
      if (reject_second && k == 1) w[DW_DIM_Z] = 32'd0;
      batch.push_back(plan_job(w));
    end
    submit_all(batch);

    // Follow each job through the check stage until every record is written
    start = cycle;
    waited = 0;
    counted = 0;
    shown_free = 0;
    missed = 0;
    while (written_total < 4) begin
      @(negedge clk);
      if (cycle - start > WatchdogCycles) $fatal(1, "%s: records not written", label);
      for (int k = 0; k < 4; k++) begin
        if (dut.check_busy && dut.u_check.desc_q.job_id == ids[k] &&
            ((dut.pass_valid && dut.pass_ready) || dut.u_check.finish))
          left_at[k] = cycle;
      end
      if (dut.pass_valid) begin
        waited++;
        if (stage_busy[0]) counted++;
        if (!stage_occupied[0]) shown_free++;
      end else if ((dut.ring_busy || dut.check_busy) && !stage_busy[0]) begin
        missed++;
      end
    end

    // Each read starts in the cycle after the job before it leaves the check stage
    if (read_start_at.size() != 4) begin
      $error("%s: %0d descriptor reads, expected 4", label, read_start_at.size());
      errors++;
      return;
    end
    for (int k = 1; k < 4; k++) begin
      if (left_at[k-1] < 0 || read_start_at[k] != left_at[k-1] + 1) begin
        $error("%s: descriptor %0d read from cycle %0d, job %h left the check stage in %0d",
               label, k, read_start_at[k], ids[k-1], left_at[k-1]);
        errors++;
      end
    end
    $display("[%0d] %s: reads from %0d, %0d, %0d and %0d, %0d cycles waiting checked", cycle,
             label, read_start_at[0], read_start_at[1], read_start_at[2], read_start_at[3],
             waited);
    if (waited < 1000) begin
      $error("%s: a checked job waited %0d cycles, expected at least 1000", label, waited);
      errors++;
    end
    if (counted != 0) begin
      $error("%s: the check watchdog counts %0d waiting cycles", label, counted);
      errors++;
    end
    if (shown_free != 0) begin
      $error("%s: check_busy 0 in %0d cycles while a checked job waits", label, shown_free);
      errors++;
    end
    if (missed != 0) begin
      $error("%s: the check watchdog misses %0d cycles of work", label, missed);
      errors++;
    end
    check_records(label);
    ring_size = 16;
    render_cycles = 400;
  endtask

  // A finished render that waits for the previous job's warp reads as held, from the cycle
  // after its render done to its warp hand-over, and in no other cycle
  task automatic test_render_held();
    logic finished;
    longint start;
    int unsigned held;
    int unsigned wrong;

    $display("[%0d] test: a finished render waits for the warp", cycle);
    reset_dut();
    render_cycles = 300;
    warp_cycles = 3000;
    submit(plan_job(make_desc(16'h1601, 1, 1'b0)));
    submit(plan_job(make_desc(16'h1602, 1, 1'b0)));

    start = cycle;
    finished = 1'b0;
    held = 0;
    wrong = 0;
    while (written_total < 2) begin
      @(negedge clk);
      if (cycle - start > WatchdogCycles) $fatal(1, "render held: records not written");
      if (render_held !== finished) begin
        if (wrong == 0)
          $error("render held: reads %b in cycle %0d, expected %b", render_held, cycle, finished);
        wrong++;
      end
      if (render_held) held++;
      if (render_done) finished = 1'b1;
      if (warp_valid && warp_ready) finished = 1'b0;
    end
    errors += wrong;
    $display("[%0d] render held: %0d cycles", cycle, held);
    if (held < 2000) begin
      $error("render held: %0d held cycles, expected at least 2000", held);
      errors++;
    end
    check_records("render held");
    render_cycles = 400;
    warp_cycles = 100;
  endtask

  initial begin
    #(64'd10 * WatchdogCycles * 4);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    cycle = 0;
    errors = 0;
    written_total = 0;
    render_elapsed = 0;
    ring_size = 16;
    abort_policy = 2'b00;
    render_cycles = 400;
    warp_cycles = 100;
    rst_n = 1'b0;
    enable = 1'b0;
    soft_abort = 1'b0;
    abort_outside_render = 1'b0;
    wdog_render_at = 0;
    abort_with_wdog = 1'b0;
    render_wdog = 1'b0;
    ring_head = '0;
    lut_uncorr = 1'b0;
    lut_uncorr_bank = 1'b0;
    corr_stage = '{CorrLoad, CorrRender, CorrWarp};
    uncorr_stage = '{32'h0, 32'h0, 32'h0};
    stray_pulse = 1'b0;
    stray_at_leave = 1'b0;
    warp_status = ST_OK;
    poison_pulse = 1'b0;
    poison_at_leave = 1'b0;
    for (int unsigned set = 1; set <= 3; set++) fill_lut(set);

    // Every port drops its ready at random
    u_mem.stall_percent = 30;
    test_good_job();
    test_reject_between();
    test_reject_precedence();
    test_overlap_rule();
    test_lut_sequences();
    test_failed_reload(1'b0);
    test_failed_reload(1'b1);
    test_back_to_back();
    test_overlap();
    test_aborts();
    test_uncorrectable();
    test_abort_outside_render();
    test_abort_all_stages();
    test_reset_in_traffic();
    test_lut_error_index();
    test_desc_error_beats();
    test_lut_abort_count();
    test_lut_abort_drain();
    test_record_error();
    test_shared_port();
    test_count_saturation();
    test_stray_at_leave();
    test_abort_at_render_end();
    test_load_wait_status();
    test_check_wait(1'b0);
    test_check_wait(1'b1);
    test_render_held();
    test_status_precedence();
    test_poison_flag();
    test_abort_and_watchdog();
    test_recq_uncorrectable();

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
