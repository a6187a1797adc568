// Register block unit test

module tb_regs;

  import mvr_pkg::*;

  localparam cfg_t Cfg = CFG_DEFAULT;
  localparam int unsigned ClockPeriod = 10;
  localparam longint WatchdogCycles = 400000;
  localparam int unsigned RandomTransfers = 6000;

  typedef logic [APB_ADDR_W-1:0] apb_addr_t;

  // Map of every register
  localparam int unsigned RegCount = 31;
  localparam apb_addr_t RegList[RegCount] = '{
      REG_ID,
      REG_BUILD,
      REG_BUILD_DIM,
      REG_CTRL,
      REG_STATUS,
      REG_RING_BASE_LO,
      REG_RING_BASE_HI,
      REG_RING_SIZE,
      REG_RING_HEAD,
      REG_RING_TAIL,
      REG_REC_BASE_LO,
      REG_REC_BASE_HI,
      REG_WIN_BASE_LO,
      REG_WIN_BASE_HI,
      REG_WIN_LIMIT_LO,
      REG_WIN_LIMIT_HI,
      REG_ABORT_POLICY,
      REG_WDOG_LIMIT,
      REG_RSP_TIMEOUT,
      REG_SCRUB_IVAL,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_FATAL,
      REG_JOBS_DONE,
      REG_ELOG_COUNT,
      REG_ELOG_INFO,
      REG_ELOG_INDEX,
      REG_ELOG_POP,
      REG_ELOG_LOST,
      REG_STOP_COUNT,
      12'h0FC
  };

  localparam logic [31:0] IrqMask = (32'd1 << IRQ_W) - 1;
  localparam logic [31:0] ElogInfoMask = 32'h003F_FFFF;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;
  int transfers;
  int error_responses;
  int abort_pulses;
  int pop_pulses;
  apb_req_t last_req;
  logic access_done;

  // APB host signals
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;

  // Engine side
  logic enable;
  logic soft_abort;
  axi_addr_t ring_base;
  logic [15:0] ring_size;
  logic [15:0] ring_head;
  axi_addr_t rec_base;
  axi_addr_t win_base;
  axi_addr_t win_limit;
  logic [1:0] abort_policy;
  logic [31:0] wdog_limit;
  logic [31:0] rsp_timeout;
  logic [15:0] scrub_ival;
  logic [15:0] ring_tail;
  logic idle;
  logic [3:0] stage_busy;
  logic [3:0] recq_count;
  logic fatal;
  fatal_e fatal_src;
  logic record_written;
  logic strip_stopped;
  logic [IRQ_W-1:0] irq_set;
  logic [4:0] elog_count;
  logic [31:0] elog_info;
  logic [31:0] elog_index;
  logic elog_pop;
  logic [31:0] elog_lost;
  logic irq;

  // Random and directed pulse sources
  int irq_rate;
  int record_rate;
  logic [IRQ_W-1:0] irq_random;
  logic [IRQ_W-1:0] irq_directed;
  logic record_random;
  logic record_directed;
  int lost_rate;
  logic [31:0] lost_random;
  logic [31:0] lost_directed;

  assign irq_set        = irq_random | irq_directed;
  assign record_written = record_random | record_directed;
  assign elog_lost      = lost_random | lost_directed;

  mvr_regs #(
      .CFG      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .apb_req_i       (apb_req),
      .apb_rsp_o       (apb_rsp),
      .enable_o        (enable),
      .soft_abort_o    (soft_abort),
      .ring_base_o     (ring_base),
      .ring_size_o     (ring_size),
      .ring_head_o     (ring_head),
      .rec_base_o      (rec_base),
      .win_base_o      (win_base),
      .win_limit_o     (win_limit),
      .abort_policy_o  (abort_policy),
      .wdog_limit_o    (wdog_limit),
      .rsp_timeout_o   (rsp_timeout),
      .scrub_ival_o    (scrub_ival),
      .ring_tail_i     (ring_tail),
      .idle_i          (idle),
      .stage_busy_i    (stage_busy),
      .recq_count_i    (recq_count),
      .fatal_i         (fatal),
      .fatal_src_i     (fatal_src),
      .record_written_i(record_written),
      .irq_set_i       (irq_set),
      .elog_count_i    (elog_count),
      .elog_info_i     (elog_info),
      .elog_index_i    (elog_index),
      .elog_pop_o      (elog_pop),
      .elog_lost_i     (elog_lost),
      .strip_stopped_i (strip_stopped),
      .irq_o           (irq)
  );

  // ---------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------

  logic        m_enable;
  logic [31:0] m_ring_base_lo;
  logic [31:0] m_ring_base_hi;
  logic [15:0] m_ring_size;
  logic [15:0] m_ring_head;
  logic [31:0] m_rec_base_lo;
  logic [31:0] m_rec_base_hi;
  logic [31:0] m_win_base_lo;
  logic [31:0] m_win_base_hi;
  logic [31:0] m_win_limit_lo;
  logic [31:0] m_win_limit_hi;
  logic [ 1:0] m_policy;
  logic [31:0] m_wdog;
  logic [31:0] m_timeout;
  logic [15:0] m_scrub;
  logic [31:0] m_irq_status;
  logic [31:0] m_irq_enable;
  logic [31:0] m_jobs;
  logic [31:0] m_stops;
  logic [31:0] m_lost;
  logic        m_irq;
  logic        m_soft_abort;
  logic        m_pop;

  function automatic bit is_mapped(apb_addr_t addr);
    if (addr[1:0] != 2'b00) return 1'b0;
    for (int index = 0; index < RegCount - 1; index++) if (RegList[index] == addr) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit is_read_only(apb_addr_t addr);
    return addr inside {REG_ID, REG_BUILD, REG_BUILD_DIM, REG_STATUS, REG_RING_TAIL, REG_FATAL,
                        REG_JOBS_DONE, REG_ELOG_COUNT, REG_ELOG_INFO, REG_ELOG_INDEX,
                        REG_STOP_COUNT};
  endfunction

  function automatic bit is_lockable(apb_addr_t addr);
    return addr inside {REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE, REG_REC_BASE_LO,
                        REG_REC_BASE_HI, REG_WIN_BASE_LO, REG_WIN_BASE_HI, REG_WIN_LIMIT_LO,
                        REG_WIN_LIMIT_HI};
  endfunction

  function automatic logic [31:0] build_value();
    return {8'(Cfg.vox_outstanding), 8'(Cfg.rec_depth), 8'(Cfg.strip_w), 8'(Cfg.npipe)};
  endfunction

  function automatic logic [31:0] model_read(apb_addr_t addr);
    case (addr)
      REG_ID: return MVR_ID_VALUE;
      REG_BUILD: return build_value();
      REG_BUILD_DIM: return {16'h0100, 16'(Cfg.max_dim)};
      REG_CTRL: return {31'd0, m_enable};
      REG_STATUS:
      return {
        20'd0,
        recq_count,
        2'd0,
        fatal,
        stage_busy[3],
        stage_busy[2],
        stage_busy[1],
        stage_busy[0],
        idle
      };
      REG_RING_BASE_LO: return m_ring_base_lo;
      REG_RING_BASE_HI: return m_ring_base_hi;
      REG_RING_SIZE: return {16'd0, m_ring_size};
      REG_RING_HEAD: return {16'd0, m_ring_head};
      REG_RING_TAIL: return {16'd0, ring_tail};
      REG_REC_BASE_LO: return m_rec_base_lo;
      REG_REC_BASE_HI: return m_rec_base_hi;
      REG_WIN_BASE_LO: return m_win_base_lo;
      REG_WIN_BASE_HI: return m_win_base_hi;
      REG_WIN_LIMIT_LO: return m_win_limit_lo;
      REG_WIN_LIMIT_HI: return m_win_limit_hi;
      REG_ABORT_POLICY: return {30'd0, m_policy};
      REG_WDOG_LIMIT: return m_wdog;
      REG_RSP_TIMEOUT: return m_timeout;
      REG_SCRUB_IVAL: return {16'd0, m_scrub};
      REG_IRQ_STATUS: return m_irq_status;
      REG_IRQ_ENABLE: return m_irq_enable;
      REG_FATAL: return {28'd0, fatal_src};
      REG_JOBS_DONE: return m_jobs;
      REG_ELOG_COUNT: return {27'd0, elog_count};
      REG_ELOG_INFO: return elog_info & ElogInfoMask;
      REG_ELOG_INDEX: return elog_index;
      REG_ELOG_LOST: return m_lost;
      REG_STOP_COUNT: return m_stops;
      default: return 32'd0;
    endcase
  endfunction

  // Expected pslverr of the transfer in its access phase
  function automatic bit model_error(apb_req_t req);
    if (!is_mapped(req.paddr)) return 1'b1;
    if (!req.pwrite) return 1'b0;
    if (req.pstrb != 4'hF) return 1'b1;
    if (is_read_only(req.paddr)) return 1'b1;
    if (is_lockable(req.paddr) && (m_enable || !idle)) return 1'b1;
    if (req.paddr == REG_RING_SIZE && req.pwdata[15:0] == 16'd0) return 1'b1;
    if (req.paddr == REG_RING_HEAD && req.pwdata[15:0] >= m_ring_size) return 1'b1;
    return 1'b0;
  endfunction

  task automatic model_reset();
    m_enable       = 1'b0;
    m_ring_base_lo = '0;
    m_ring_base_hi = '0;
    m_ring_size    = 16'd1;
    m_ring_head    = '0;
    m_rec_base_lo  = '0;
    m_rec_base_hi  = '0;
    m_win_base_lo  = '0;
    m_win_base_hi  = '0;
    m_win_limit_lo = '0;
    m_win_limit_hi = '0;
    m_policy       = '0;
    m_wdog         = 32'h0100_0000;
    m_timeout      = 32'h0010_0000;
    m_scrub        = 16'h0400;
    m_irq_status   = '0;
    m_irq_enable   = '0;
    m_jobs         = '0;
    m_stops        = '0;
    m_lost         = '0;
    m_irq          = 1'b0;
    m_soft_abort   = 1'b0;
    m_pop          = 1'b0;
  endtask

  // Apply one clock edge to the model
  always @(posedge clk or negedge rst_n) begin
    logic [31:0] clear;
    logic [31:0] data;
    logic [32:0] lost_sum;
    if (!rst_n) begin
      model_reset();
    end else begin
      m_irq        = |(m_irq_status & m_irq_enable);
      m_soft_abort = 1'b0;
      m_pop        = 1'b0;
      clear        = '0;
      data         = apb_req.pwdata;
      lost_sum     = {1'b0, m_lost};
      if (access_done && apb_req.pwrite && !model_error(apb_req)) begin
        case (apb_req.paddr)
          REG_CTRL: begin
            m_enable     = data[0];
            m_soft_abort = data[1];
          end
          REG_RING_BASE_LO: m_ring_base_lo = {data[31:8], 8'd0};
          REG_RING_BASE_HI: m_ring_base_hi = {24'd0, data[7:0]};
          REG_RING_SIZE: begin
            m_ring_size = data[15:0];
            m_ring_head = '0;
          end
          REG_RING_HEAD:    m_ring_head = data[15:0];
          REG_REC_BASE_LO:  m_rec_base_lo = {data[31:5], 5'd0};
          REG_REC_BASE_HI:  m_rec_base_hi = {24'd0, data[7:0]};
          REG_WIN_BASE_LO:  m_win_base_lo = {data[31:4], 4'd0};
          REG_WIN_BASE_HI:  m_win_base_hi = {24'd0, data[7:0]};
          REG_WIN_LIMIT_LO: m_win_limit_lo = {data[31:4], 4'd0};
          REG_WIN_LIMIT_HI: m_win_limit_hi = {24'd0, data[7:0]};
          REG_ABORT_POLICY: m_policy = data[1:0];
          REG_WDOG_LIMIT:   m_wdog = data;
          REG_RSP_TIMEOUT:  m_timeout = data;
          REG_SCRUB_IVAL:   m_scrub = data[15:0];
          REG_IRQ_STATUS:   clear = data & IrqMask;
          REG_IRQ_ENABLE:   m_irq_enable = data & IrqMask;
          REG_ELOG_POP:     m_pop = elog_count != '0;
          REG_ELOG_LOST:    lost_sum = '0;
          default:          ;
        endcase
      end
      m_irq_status = (m_irq_status & ~clear) | 32'(irq_set);
      if (record_written) m_jobs = m_jobs + 32'd1;
      if (strip_stopped) m_stops = m_stops + 32'd1;
      lost_sum = lost_sum + {1'b0, elog_lost};
      m_lost   = lost_sum[32] ? '1 : lost_sum[31:0];
    end
  end

  // ---------------------------------------------------------------------
  // Checks in the middle of each cycle
  // ---------------------------------------------------------------------

  // Print the first few failures of each kind, count them all
  int failures_of[string];

  task automatic fail(string text, string kind = "");
    errors++;
    if (kind == "") kind = text;
    if (!failures_of.exists(kind)) failures_of[kind] = 0;
    failures_of[kind]++;
    if (failures_of[kind] <= 3) $error("cycle %0d: %s", cycle, text);
  endtask

  task automatic expect_value(string name, logic [63:0] actual, logic [63:0] expected);
    if (actual !== expected) begin
      fail($sformatf("%s is 0x%0h, expected 0x%0h", name, actual, expected), name);
    end
  endtask

  // Accepted write to one register in the current access phase
  function automatic bit access_write(apb_addr_t addr);
    return access_done && apb_req.pwrite && apb_req.paddr == addr && !model_error(apb_req);
  endfunction

  // A pulse may sit in the access phase or in the cycle after it, exactly once
  task automatic check_pulse(string name, logic actual, bit in_access, bit after_access,
                             ref int count);
    if (in_access) begin
      count = int'(actual);
    end else if (after_access) begin
      count += int'(actual);
      if (count != 1) begin
        fail($sformatf("%s high in %0d cycles for one write", name, count), {name, " count"});
      end
    end else if (actual !== 1'b0) begin
      fail($sformatf(
           "%s high without an accepted write (last transfer %s 0x%03h strb %b)",
           name,
           last_req.pwrite ? "write" : "read",
           last_req.paddr,
           last_req.pstrb
           ), {name, " unexpected"});
    end
  endtask

  always @(negedge clk) begin
    access_done = 1'b0;
    if ($time == 0) begin
      // Nothing is defined before the first edge
    end else if (!rst_n) begin
      expect_value("pready in reset", apb_rsp.pready, 0);
      expect_value("prdata in reset", apb_rsp.prdata, 0);
      expect_value("pslverr in reset", apb_rsp.pslverr, 0);
      expect_value("irq_o in reset", irq, 0);
    end else begin

      // Compare the response of an access phase
      access_done = apb_req.psel && apb_req.penable && apb_rsp.pready === 1'b1;
      if (apb_req.psel && apb_req.penable) begin
        expect_value("pready", apb_rsp.pready, 1);
      end
      if (access_done) begin
        if (apb_rsp.pslverr !== model_error(apb_req)) begin
          fail($sformatf(
               "pslverr of %s 0x%03h data 0x%08h strb %b is %b",
               apb_req.pwrite ? "write" : "read",
               apb_req.paddr,
               apb_req.pwdata,
               apb_req.pstrb,
               apb_rsp.pslverr
               ), $sformatf("pslverr 0x%03h", apb_req.paddr));
        end
        if (!apb_req.pwrite) begin
          expect_value($sformatf("prdata of 0x%03h", apb_req.paddr & 12'hFFC), apb_rsp.prdata,
                       model_error(apb_req) ? 32'd0 : model_read(apb_req.paddr));
        end
        if (apb_rsp.pslverr) error_responses++;
        last_req = apb_req;
        transfers++;
      end

      // Compare the control outputs
      expect_value("irq_o", irq, m_irq);
      check_pulse("soft_abort_o", soft_abort, access_write(REG_CTRL) && apb_req.pwdata[1],
                  m_soft_abort, abort_pulses);
      check_pulse("elog_pop_o", elog_pop, access_write(REG_ELOG_POP), m_pop, pop_pulses);
    end

    // Registered outputs, also in reset
    if ($time != 0) check_outputs();
    if (errors > 2000) $fatal(1, "too many failures");
  end

  task automatic check_outputs();
    expect_value("enable_o", enable, m_enable);
    expect_value("ring_base_o", ring_base, {m_ring_base_hi[7:0], m_ring_base_lo});
    expect_value("ring_size_o", ring_size, m_ring_size);
    expect_value("ring_head_o", ring_head, m_ring_head);
    expect_value("rec_base_o", rec_base, {m_rec_base_hi[7:0], m_rec_base_lo});
    expect_value("win_base_o", win_base, {m_win_base_hi[7:0], m_win_base_lo});
    expect_value("win_limit_o", win_limit, {m_win_limit_hi[7:0], m_win_limit_lo});
    expect_value("abort_policy_o", abort_policy, m_policy);
    expect_value("wdog_limit_o", wdog_limit, m_wdog);
    expect_value("rsp_timeout_o", rsp_timeout, m_timeout);
    expect_value("scrub_ival_o", scrub_ival, m_scrub);
  endtask

  // ---------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WatchdogCycles) $fatal(1, "watchdog: test did not finish in %0d cycles", cycle);
    end
  end

  // Random event pulses
  always @(posedge clk) begin
    #1;
    irq_random    <= ($urandom_range(99) < irq_rate) ? IRQ_W'($urandom) & IRQ_W'($urandom) : '0;
    record_random <= $urandom_range(99) < record_rate;
    strip_stopped <= $urandom_range(99) < record_rate;
  end

  task automatic apb_idle();
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = 1'b0;
    apb_req.paddr   = '0;
    apb_req.pwdata  = '0;
    apb_req.pstrb   = '0;
    apb_req.pprot   = '0;
  endtask

  // One APB transfer, setup phase in the next cycle, no idle cycle after it
  task automatic apb_transfer(input bit write, input apb_addr_t addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata,
                              output logic slverr);
    @(posedge clk);
    #1;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = addr;
    apb_req.pwdata  = data;
    apb_req.pstrb   = strb;
    apb_req.pprot   = 3'($urandom);
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    apb_finish(rdata, slverr);
  endtask

  // Wait for pready in the access phase, then end the transfer
  task automatic apb_finish(output logic [31:0] rdata, output logic slverr);
    int waits;
    waits = 0;
    forever begin
      @(negedge clk);
      rdata  = apb_rsp.prdata;
      slverr = apb_rsp.pslverr;
      if (apb_rsp.pready === 1'b1 || waits == 8) break;
      waits++;
    end
    if (waits == 8) fail("transfer not completed after 8 wait states");
    @(posedge clk);
    #1;
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  task automatic apb_write(apb_addr_t addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    logic slverr;
    apb_transfer(1'b1, addr, data, strb, rdata, slverr);
  endtask

  task automatic apb_read(input apb_addr_t addr, output logic [31:0] rdata);
    logic slverr;
    apb_transfer(1'b0, addr, '0, '0, rdata, slverr);
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // Change the mirrored engine inputs while no transfer is running
  task automatic set_engine(logic idle_value, logic [3:0] busy_value, logic [3:0] recq_value,
                            fatal_e fatal_value, logic [15:0] tail_value, logic [4:0] count_value,
                            logic [31:0] info_value, logic [31:0] index_value);
    @(posedge clk);
    #1;
    idle       = idle_value;
    stage_busy = busy_value;
    recq_count = recq_value;
    fatal_src  = fatal_value;
    fatal      = fatal_value != FATAL_NONE;
    ring_tail  = tail_value;
    elog_count = count_value;
    elog_info  = info_value;
    elog_index = index_value;
    wait_cycles(2);
  endtask

  task automatic random_engine();
    set_engine($urandom_range(1), 4'($urandom), 4'($urandom_range(4)), fatal_e'($urandom_range(7)),
               16'($urandom), 5'($urandom_range(16)), $urandom, $urandom);
  endtask

  task automatic engine_reset_values();
    set_engine(1'b1, '0, '0, FATAL_NONE, '0, '0, '0, '0);
  endtask

  function automatic logic [31:0] random_data();
    case ($urandom_range(
        5
    ))
      0:       return '0;
      1:       return '1;
      default: return $urandom;
    endcase
  endfunction

  // Read every register and let the model compare
  task automatic read_all();
    logic [31:0] rdata;
    for (int index = 0; index < RegCount; index++) apb_read(RegList[index], rdata);
  endtask

  // Reset values after a quiet reset
  task automatic test_reset_values();
    logic [31:0] rdata;
    $display("regs: reset values");
    read_all();
    apb_read(REG_ID, rdata);
    if (rdata !== MVR_ID_VALUE) fail($sformatf("ID reads 0x%08h", rdata));
    apb_read(REG_BUILD_DIM, rdata);
    if (rdata !== 32'h0100_0200) fail($sformatf("BUILD_DIM reads 0x%08h", rdata));
    apb_read(REG_WDOG_LIMIT, rdata);
    if (rdata !== 32'h0100_0000) fail($sformatf("WDOG_LIMIT reads 0x%08h", rdata));
  endtask

  // Write ones, zeros and random values to every register and read each back
  task automatic test_access_types();
    logic [31:0] rdata;
    $display("regs: access type of every field");
    apb_write(REG_CTRL, 32'd0);
    engine_reset_values();
    for (int index = 0; index < RegCount; index++) begin
      for (int pass = 0; pass < 4; pass++) begin
        logic [31:0] data;
        data = pass == 0 ? '1 : pass == 1 ? '0 : $urandom;
        if (RegList[index] inside {REG_RING_SIZE, REG_RING_HEAD}) data[31:16] = '0;
        if (RegList[index] == REG_CTRL) data[0] = 1'b0;
        apb_write(RegList[index], data);
        apb_read(RegList[index], rdata);
      end
    end
    apb_write(REG_RING_SIZE, 32'd16);
  endtask

  // pslverr rules one by one
  task automatic test_error_rules();
    logic [31:0] rdata;
    $display("regs: error responses");
    engine_reset_values();
    apb_write(REG_CTRL, 32'd0);

    // Unmapped and misaligned addresses
    for (int addr = 0; addr < 'h100; addr++) begin
      if (!is_mapped(APB_ADDR_W'(addr)) && ($urandom_range(3) == 0 || addr[1:0] == 0)) begin
        apb_write(APB_ADDR_W'(addr), random_data());
        apb_read(APB_ADDR_W'(addr), rdata);
      end
    end
    for (int trial = 0; trial < 40; trial++) begin
      apb_addr_t addr;
      addr = APB_ADDR_W'($urandom_range('h100, 'hFFF));
      apb_write(addr, random_data());
      apb_read(addr, rdata);
    end

    // Partial strobes on every writable register
    for (int index = 0; index < RegCount; index++) begin
      logic [3:0] strb;
      strb = 4'($urandom_range(14));
      apb_write(RegList[index], $urandom, strb);
      apb_read(RegList[index], rdata);
    end

    // Locks by enable and by idle
    for (int pass = 0; pass < 3; pass++) begin
      if (pass == 0) apb_write(REG_CTRL, 32'd1);
      if (pass == 1) begin
        apb_write(REG_CTRL, 32'd0);
        set_engine(1'b0, 4'b0100, 4'd1, FATAL_NONE, '0, '0, '0, '0);
      end
      if (pass == 2) engine_reset_values();
      for (int index = 0; index < RegCount; index++) begin
        if (is_lockable(RegList[index])) begin
          apb_write(RegList[index], RegList[index] == REG_RING_SIZE ? 32'd9 : $urandom);
          apb_read(RegList[index], rdata);
        end
      end
      apb_write(REG_RING_HEAD, 32'($urandom_range(8)));
      apb_read(REG_RING_HEAD, rdata);
    end

    // Ring size of zero and head at or beyond the size
    apb_write(REG_RING_SIZE, 32'd0);
    apb_write(REG_RING_SIZE, 32'd5);
    for (int head = 0; head < 8; head++) begin
      apb_write(REG_RING_HEAD, 32'(head));
      apb_read(REG_RING_HEAD, rdata);
    end
    apb_write(REG_RING_HEAD, 32'hFFFF);
    apb_write(REG_RING_SIZE, 32'hFFFF);
    apb_write(REG_RING_HEAD, 32'hFFFE);
    apb_read(REG_RING_HEAD, rdata);
    apb_write(REG_RING_HEAD, 32'hFFFF);
    apb_read(REG_RING_HEAD, rdata);

    // Read of the write-only pop register
    apb_read(REG_ELOG_POP, rdata);
  endtask

  // RING_SIZE side effects, soft abort and pop pulses
  task automatic test_pulses();
    int empty_pops;
    logic [31:0] rdata;
    $display("regs: ring reset, soft abort and pop pulses");
    engine_reset_values();
    apb_write(REG_CTRL, 32'd0);
    apb_write(REG_RING_SIZE, 32'd100);
    apb_write(REG_RING_HEAD, 32'd57);
    apb_read(REG_RING_HEAD, rdata);
    if (rdata !== 32'd57) fail($sformatf("RING_HEAD reads %0d, expected 57", rdata));
    apb_write(REG_RING_SIZE, 32'd7);
    apb_read(REG_RING_HEAD, rdata);
    if (rdata !== 32'd0) fail($sformatf("RING_HEAD reads %0d after RING_SIZE write", rdata));

    // Head writes stay allowed while enabled, and the size write is refused
    apb_write(REG_CTRL, 32'd1);
    apb_write(REG_RING_HEAD, 32'd3);
    apb_write(REG_RING_SIZE, 32'd9);
    apb_read(REG_RING_SIZE, rdata);
    if (rdata !== 32'd7) fail($sformatf("RING_SIZE reads %0d after a locked write", rdata));

    // Soft abort with enable at 0 and 1, then 0 written to the abort bit
    for (int pass = 0; pass < 6; pass++) begin
      set_engine(pass[0], {1'b0, pass[1], 2'b00}, '0, FATAL_NONE, '0, '0, '0, '0);
      apb_write(REG_CTRL, {30'd0, 1'b1, pass[2]});
      apb_read(REG_CTRL, rdata);
      apb_write(REG_CTRL, {30'd0, 1'b0, pass[2]});
    end

    // Back-to-back pops, partial strobes and reads
    set_engine(1'b1, '0, '0, FATAL_NONE, '0, 5'd16, 32'h0025_1234, 32'hDEAD_BEEF);
    for (int pass = 0; pass < 8; pass++) begin
      apb_write(REG_ELOG_POP, $urandom, pass == 3 ? 4'b0111 : 4'hF);
    end
    apb_read(REG_ELOG_POP, rdata);

    // Pops of an empty log reach no pop pulse
    set_engine(1'b1, '0, '0, FATAL_NONE, '0, 5'd0, '0, '0);
    empty_pops = 0;
    fork
      repeat (12) begin
        @(negedge clk);
        if (elog_pop) empty_pops++;
      end
      for (int pass = 0; pass < 2; pass++) apb_write(REG_ELOG_POP, $urandom, 4'hF);
    join
    if (empty_pops != 0) fail($sformatf("elog_pop_o high in %0d cycles for pops of an empty log",
                                        empty_pops), "elog_pop_o empty");
    apb_write(REG_CTRL, 32'd0);
  endtask

  // Interrupt status, enable and the registered level
  task automatic test_interrupts();
    logic [31:0] rdata;
    $display("regs: interrupt status, enable and level");
    irq_rate = 0;
    wait_cycles(2);
    apb_write(REG_IRQ_STATUS, IrqMask);
    apb_write(REG_IRQ_ENABLE, 32'd0);

    // Set every bit, read, clear one bit at a time
    @(posedge clk);
    #1 irq_directed = '1;
    @(posedge clk);
    #1 irq_directed = '0;
    apb_read(REG_IRQ_STATUS, rdata);
    if (rdata !== IrqMask) fail($sformatf("IRQ_STATUS reads 0x%0h after events", rdata));
    for (int bit_index = 0; bit_index < IRQ_W; bit_index++) begin
      apb_write(REG_IRQ_ENABLE, 32'd1 << bit_index);
      wait_cycles(2);
      if (irq !== 1'b1) fail($sformatf("irq_o low with bit %0d set and enabled", bit_index));
      apb_write(REG_IRQ_STATUS, 32'd1 << bit_index);
      wait_cycles(2);
      if (irq !== 1'b0) fail($sformatf("irq_o high after bit %0d cleared", bit_index));
    end

    // An event in the access phase of a clearing write wins
    for (int bit_index = 0; bit_index < IRQ_W; bit_index++) begin
      logic [31:0] slverr_data;
      logic slverr;
      apb_write(REG_IRQ_ENABLE, IrqMask);
      @(posedge clk);
      #1;
      apb_req.psel    = 1'b1;
      apb_req.penable = 1'b0;
      apb_req.pwrite  = 1'b1;
      apb_req.paddr   = REG_IRQ_STATUS;
      apb_req.pwdata  = IrqMask;
      apb_req.pstrb   = 4'hF;
      @(posedge clk);
      #1;
      apb_req.penable = 1'b1;
      irq_directed    = IRQ_W'(1) << bit_index;
      @(negedge clk);
      slverr_data = apb_rsp.prdata;
      slverr      = apb_rsp.pslverr;
      @(posedge clk);
      #1;
      apb_req.psel    = 1'b0;
      apb_req.penable = 1'b0;
      irq_directed    = '0;
      apb_read(REG_IRQ_STATUS, rdata);
      if (rdata !== 32'd1 << bit_index) begin
        fail($sformatf("IRQ_STATUS 0x%0h after event and clear of bit %0d met", rdata, bit_index));
      end
      apb_write(REG_IRQ_STATUS, 32'd1 << bit_index);
    end

    // Random events against random clears and enables
    irq_rate = 20;
    for (int trial = 0; trial < 300; trial++) begin
      case ($urandom_range(
          2
      ))
        0:       apb_write(REG_IRQ_STATUS, random_data());
        1:       apb_write(REG_IRQ_ENABLE, random_data());
        default: apb_read(REG_IRQ_STATUS, rdata);
      endcase
      if ($urandom_range(3) == 0) wait_cycles($urandom_range(3));
    end
    irq_rate = 0;
  endtask

  // Records written in single and back-to-back pulses
  task automatic test_jobs_done();
    logic [31:0] rdata;
    int pulses;
    $display("regs: JOBS_DONE counting");
    record_rate = 0;
    wait_cycles(2);
    apb_read(REG_JOBS_DONE, rdata);
    pulses = int'(rdata);
    for (int burst = 0; burst < 20; burst++) begin
      int length;
      length = $urandom_range(1, 5);
      @(posedge clk);
      #1 record_directed = 1'b1;
      repeat (length) @(posedge clk);
      #1 record_directed = 1'b0;
      pulses += length;
      apb_read(REG_JOBS_DONE, rdata);
      if (rdata !== 32'(pulses))
        fail($sformatf("JOBS_DONE reads %0d, expected %0d", rdata, pulses));
    end
    record_rate = 30;
    for (int trial = 0; trial < 100; trial++) apb_read(REG_JOBS_DONE, rdata);
    record_rate = 0;
  endtask

  task automatic expect_lost(string what, logic [31:0] expected);
    logic [31:0] rdata;
    apb_read(REG_ELOG_LOST, rdata);
    if (rdata !== expected) fail($sformatf("%s: ELOG_LOST reads 0x%08h, expected 0x%08h", what,
                                           rdata, expected));
  endtask

  // Lost events for one cycle
  task automatic pulse_lost(logic [31:0] value);
    @(posedge clk);
    #1 lost_directed = value;
    @(posedge clk);
    #1 lost_directed = '0;
  endtask

  // A clearing write with lost events in its access phase
  task automatic clear_lost(logic [31:0] value, logic [3:0] strb = 4'hF);
    @(posedge clk);
    #1;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = 1'b1;
    apb_req.paddr   = REG_ELOG_LOST;
    apb_req.pwdata  = ~value;
    apb_req.pstrb   = strb;
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    lost_directed   = value;
    @(negedge clk);
    @(posedge clk);
    #1;
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
    lost_directed   = '0;
  endtask

  // ELOG_LOST counting, clearing, the clear meeting lost events, and saturation
  task automatic test_elog_lost();
    $display("regs: ELOG_LOST");
    lost_rate = 0;
    wait_cycles(2);
    clear_lost(0);
    expect_lost("after clear", 0);
    pulse_lost(1);
    pulse_lost(3);
    wait_cycles(2);
    pulse_lost(5);
    expect_lost("counting", 9);

    // Events in the access phase of the clearing write stay counted
    clear_lost(1);
    expect_lost("clear meets one event", 1);
    clear_lost(6);
    expect_lost("clear meets six events", 6);
    clear_lost(0);
    expect_lost("clear alone", 0);

    // A refused write does not clear
    pulse_lost(2);
    clear_lost(1, 4'b0111);
    expect_lost("refused clear", 3);

    // Saturation at the top, and a clear from there
    pulse_lost(32'hFFFF_0000);
    expect_lost("near the top", 32'hFFFF_0003);
    pulse_lost(32'h0000_FFFC);
    expect_lost("at the top", 32'hFFFF_FFFF);
    pulse_lost(1);
    pulse_lost(32'hFFFF_FFFF);
    expect_lost("saturated", 32'hFFFF_FFFF);
    clear_lost(2);
    expect_lost("clear from saturation", 2);
    clear_lost(0);
  endtask

  // Random transfers over the whole map with random engine inputs
  task automatic test_random(int count);
    logic [31:0] rdata;
    $display("regs: %0d random transfers", count);
    irq_rate    = 10;
    record_rate = 10;
    lost_rate   = 10;
    for (int trial = 0; trial < count; trial++) begin
      apb_addr_t addr;
      logic [31:0] data;
      logic [3:0] strb;
      case ($urandom_range(
          19
      ))
        0:       addr = APB_ADDR_W'($urandom);
        1:       addr = RegList[$urandom_range(RegCount-1)] | APB_ADDR_W'($urandom_range(1, 3));
        default: addr = RegList[$urandom_range(RegCount-1)];
      endcase
      data = random_data();
      strb = $urandom_range(9) == 0 ? 4'($urandom) : 4'hF;
      if (addr inside {REG_RING_SIZE, REG_RING_HEAD}) data[31:16] = '0;
      if (addr == REG_RING_HEAD && $urandom_range(1)) data[15:0] = 16'($urandom_range(m_ring_size));
      if (addr == REG_CTRL && $urandom_range(3) != 0) data[0] = 1'b0;
      if ($urandom_range(1)) apb_write(addr, data, strb);
      else apb_read(addr, rdata);
      if ($urandom_range(49) == 0) random_engine();
      if ($urandom_range(9) == 0) wait_cycles($urandom_range(3));
      if (trial % 1000 == 999)
        $display("regs: %0d transfers, %0d errors answered", trial + 1, error_responses);
    end
    irq_rate    = 0;
    record_rate = 0;
    lost_rate   = 0;
  endtask

  // Reset while transfers and events run, then an access in the first cycle after it
  task automatic test_reset_in_traffic(int pass);
    logic [31:0] rdata;
    logic slverr;
    $display("regs: reset in traffic, pass %0d", pass);
    fork
      test_random(1000000);
      begin
        wait_cycles($urandom_range(30, 300));
        // Keep the reset edge off the checking edge
        #($urandom_range(1, ClockPeriod / 2 - 1) + (ClockPeriod / 2) * $urandom_range(1));
        rst_n = 1'b0;
        $display("regs: reset asserted at %0t, transfer %s 0x%03h psel %b penable %b", $time,
                 apb_req.pwrite ? "write" : "read", apb_req.paddr, apb_req.psel, apb_req.penable);
      end
    join_any
    disable fork;
    irq_rate    = 0;
    record_rate = 0;
    lost_rate   = 0;
    #1;
    apb_idle();
    engine_reset_values();

    // Hold a transfer on the bus while reset is low
    #2;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b1;
    apb_req.pwrite  = 1'b1;
    apb_req.paddr   = REG_IRQ_ENABLE;
    apb_req.pwdata  = '1;
    apb_req.pstrb   = 4'hF;
    wait_cycles($urandom_range(2, 5));

    // Passes 0 and 1 put the setup phase in the last reset cycle and the access phase in the
    // first cycle after it. Passes 2 and 3 start the setup phase in the first cycle.
    #1;
    apb_idle();
    if (pass < 2) begin
      apb_req.psel   = 1'b1;
      apb_req.pwrite = pass[0];
      apb_req.paddr  = pass[0] ? REG_SCRUB_IVAL : REG_ID;
      apb_req.pwdata = 32'h0000_1234;
      apb_req.pstrb  = 4'hF;
    end
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    if (pass < 2) begin
      apb_req.penable = 1'b1;
      @(negedge clk);
      if (apb_rsp.pready !== 1'b1) fail("pready low in the first cycle after reset");
      apb_finish(rdata, slverr);
    end else begin
      apb_req.psel   = 1'b1;
      apb_req.pwrite = pass[0];
      apb_req.paddr  = pass[0] ? REG_SCRUB_IVAL : REG_ID;
      apb_req.pwdata = 32'h0000_1234;
      apb_req.pstrb  = 4'hF;
      @(posedge clk);
      #1 apb_req.penable = 1'b1;
      @(negedge clk);
      if (apb_rsp.pready !== 1'b1) fail("pready low in the second cycle after reset");
      apb_finish(rdata, slverr);
    end
    if (!pass[0] && rdata !== MVR_ID_VALUE) fail("ID read wrong right after reset");
    apb_idle();
    if (pass[0]) begin
      apb_read(REG_SCRUB_IVAL, rdata);
      if (rdata !== 32'h1234) fail("write in the first cycle after reset was lost");
    end

    // Every register at its reset value
    apb_transfer(1'b0, REG_RING_SIZE, '0, '0, rdata, slverr);
    if (rdata !== 32'd1) fail($sformatf("RING_SIZE reads %0d after reset", rdata));
    read_all();
  endtask

  initial begin
    errors          = 0;
    transfers       = 0;
    error_responses = 0;
    irq_rate        = 0;
    record_rate     = 0;
    irq_directed    = '0;
    record_directed = 1'b0;
    irq_random      = '0;
    record_random   = 1'b0;
    lost_rate       = 0;
    lost_directed   = '0;
    lost_random     = '0;
    apb_idle();
    idle       = 1'b1;
    stage_busy = '0;
    recq_count = '0;
    fatal      = 1'b0;
    fatal_src  = FATAL_NONE;
    ring_tail  = '0;
    elog_count = '0;
    elog_info  = '0;
    elog_index = '0;

    // Reset with a transfer pending on the bus
    rst_n      = 1'b0;
    #3;
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b1;
    apb_req.paddr   = REG_ID;
    wait_cycles(4);
    #1 apb_idle();
    @(posedge clk);
    #1 rst_n = 1'b1;

    test_reset_values();
    test_access_types();
    test_error_rules();
    test_pulses();
    test_interrupts();
    test_jobs_done();
    test_random(RandomTransfers);
    for (int pass = 0; pass < 4; pass++) test_reset_in_traffic(pass);
    test_random(500);

    // Directed tests last, so that the random tests above keep their sequences
    test_elog_lost();

    wait_cycles(4);
    $display("regs: %0d transfers checked, %0d answered pslverr", transfers, error_responses);
    foreach (failures_of[kind]) $display("regs: %0d failures: %s", failures_of[kind], kind);
    if (errors != 0) $fatal(1, "%0d failures", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Random lost events: mostly a few, now and then enough to reach saturation
  always @(posedge clk) begin
    #1;
    if ($urandom_range(99) < lost_rate) begin
      lost_random <= $urandom_range(99) == 0 ? $urandom : 32'($urandom_range(1, 40));
    end else begin
      lost_random <= '0;
    end
  end

endmodule
