// RAS unit test

module tb_ras;

  import mvr_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam longint WatchdogCycles = 300000;
  localparam int unsigned NumLoad = 1;
  localparam int unsigned NumRender = 4;
  localparam int unsigned NumWarp = 1;
  localparam int unsigned NumLog = 1;
  localparam int unsigned NumCounted = NumLoad + NumRender + NumWarp;
  localparam int unsigned NumSources = NumCounted + NumLog;
  localparam int unsigned StageLogOnly = 3;
  localparam int unsigned NumStages = 3;
  localparam int unsigned LogDepth = 16;
  localparam int unsigned StageWatchdogScale = 16;

  // Output timing candidates: same cycle as the cause, one or two cycles after it
  localparam int unsigned NumCandidates = 3;
  localparam int unsigned CandSame = 0;
  localparam int unsigned CandNext = 1;
  localparam int unsigned CandLate = 2;

  typedef struct {
    logic [31:0]      corr[NumStages];
    logic [31:0]      uncorr[NumStages];
    logic             abort;
    logic             wdog;
    logic             fatal;
    fatal_e           source;
    logic [4:0]       count;
    logic [31:0]      info;
    logic [31:0]      index;
    logic [31:0]      lost;
    logic [IRQ_W-1:0] irq;
  } outputs_t;

  typedef struct packed {
    logic [31:0] info;
    logic [31:0] index;
  } log_entry_t;

  // Output groups, each with its own set of allowed timings
  typedef enum int {
    GROUP_COUNTS,
    GROUP_LOG,
    GROUP_LOST,
    GROUP_ABORT,
    GROUP_STRIP,
    GROUP_FATAL,
    GROUP_IRQ_EVENT,
    GROUP_IRQ_FATAL,
    GROUP_COUNT
  } group_e;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  // DUT ports
  ecc_event_t load_evt[NumLoad];
  ecc_event_t render_evt[NumRender];
  ecc_event_t warp_evt[NumWarp];
  ecc_event_t log_evt[NumLog];
  job_id_t log_job[NumLog];
  job_id_t load_job;
  job_id_t render_job;
  job_id_t warp_job;
  logic [2:0] stage_clear;
  logic [31:0] corr_count[NumStages];
  logic [31:0] uncorr_count[NumStages];
  logic [1:0] abort_policy;
  logic [31:0] wdog_limit;
  logic [3:0] stage_busy;
  logic strip_start;
  logic drain_busy;
  logic render_abort;
  logic render_wdog;
  logic tmo_vox0;
  logic tmo_vox1;
  logic tmo_shared;
  logic fatal;
  fatal_e fatal_src;
  logic elog_pop;
  logic [4:0] elog_count;
  logic [31:0] elog_info;
  logic [31:0] elog_index;
  logic [31:0] elog_lost;
  logic [IRQ_W-1:0] irq_set;

  mvr_ras #(
      .N_LOAD  (NumLoad),
      .N_RENDER(NumRender),
      .N_WARP  (NumWarp),
      .N_LOG   (NumLog)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .load_evt_i    (load_evt),
      .render_evt_i  (render_evt),
      .warp_evt_i    (warp_evt),
      .log_evt_i     (log_evt),
      .log_job_i     (log_job),
      .load_job_i    (load_job),
      .render_job_i  (render_job),
      .warp_job_i    (warp_job),
      .stage_clear_i (stage_clear),
      .corr_count_o  (corr_count),
      .uncorr_count_o(uncorr_count),
      .abort_policy_i(abort_policy),
      .wdog_limit_i  (wdog_limit),
      .stage_busy_i  (stage_busy),
      .strip_start_i (strip_start),
      .drain_busy_i  (drain_busy),
      .render_abort_o(render_abort),
      .render_wdog_o (render_wdog),
      .tmo_vox0_i    (tmo_vox0),
      .tmo_vox1_i    (tmo_vox1),
      .tmo_shared_i  (tmo_shared),
      .fatal_o       (fatal),
      .fatal_src_o   (fatal_src),
      .elog_pop_i    (elog_pop),
      .elog_count_o  (elog_count),
      .elog_info_o   (elog_info),
      .elog_index_o  (elog_index),
      .elog_lost_o   (elog_lost),
      .irq_set_o     (irq_set)
  );

  // Narrow-count copy on the same inputs, so that the counts reach their limit in a few cycles
  localparam int unsigned NarrowW = 8;
  localparam int unsigned NarrowMax = (1 << NarrowW) - 1;

  logic [31:0] narrow_corr[NumStages];
  logic [31:0] narrow_uncorr[NumStages];

  mvr_ras #(
      .N_LOAD  (NumLoad),
      .N_RENDER(NumRender),
      .N_WARP  (NumWarp),
      .N_LOG   (NumLog),
      .COUNT_W (NarrowW)
  ) u_narrow (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .load_evt_i    (load_evt),
      .render_evt_i  (render_evt),
      .warp_evt_i    (warp_evt),
      .log_evt_i     (log_evt),
      .log_job_i     (log_job),
      .load_job_i    (load_job),
      .render_job_i  (render_job),
      .warp_job_i    (warp_job),
      .stage_clear_i (stage_clear),
      .corr_count_o  (narrow_corr),
      .uncorr_count_o(narrow_uncorr),
      .abort_policy_i(abort_policy),
      .wdog_limit_i  (wdog_limit),
      .stage_busy_i  (stage_busy),
      .strip_start_i (strip_start),
      .drain_busy_i  (drain_busy),
      .render_abort_o(),
      .render_wdog_o (),
      .tmo_vox0_i    (tmo_vox0),
      .tmo_vox1_i    (tmo_vox1),
      .tmo_shared_i  (tmo_shared),
      .fatal_o       (),
      .fatal_src_o   (),
      .elog_pop_i    (elog_pop),
      .elog_count_o  (),
      .elog_info_o   (),
      .elog_index_o  (),
      .elog_lost_o   (),
      .irq_set_o     ()
  );

  // ---------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------

  logic [31:0] m_corr[NumStages];
  logic [31:0] m_uncorr[NumStages];
  logic m_aborted;
  longint m_strip_cycles;
  logic m_strip_expired;
  longint m_stage_cycles[4];
  fatal_e m_source;
  log_entry_t m_log[$];
  outputs_t history[NumCandidates];
  outputs_t sampled;
  bit sampled_valid;
  bit alive[GROUP_COUNT][NumCandidates];
  int logged;
  int dropped;
  longint lost_total;
  int aborts_expected;
  int fatal_expected;
  bit trace;

  function automatic bit is_axi(array_id_e array_id);
    return array_id inside {ARR_AXI_VOX0, ARR_AXI_VOX1, ARR_AXI_SHARED};
  endfunction

  function automatic ecc_event_t source_event(int source);
    if (source < NumLoad) return load_evt[source];
    if (source < NumLoad + NumRender) return render_evt[source-NumLoad];
    if (source < NumCounted) return warp_evt[source-NumLoad-NumRender];
    return log_evt[source-NumCounted];
  endfunction

  function automatic int source_stage(int source);
    if (source < NumLoad) return 0;
    if (source < NumLoad + NumRender) return 1;
    if (source < NumCounted) return 2;
    return StageLogOnly;
  endfunction

  function automatic job_id_t source_job(int source);
    case (source_stage(
        source
    ))
      0:       return load_job;
      1:       return render_job;
      2:       return warp_job;
      default: return log_job[source-NumCounted];
    endcase
  endfunction

  // Inputs of the last two cycles, for the parts of the model that take events late
  // The RAS counts and logs a cycle's events two cycles after it, and shows the counts one
  // cycle after that.
  typedef struct {
    ecc_event_t events[NumSources];
    job_id_t    jobs[NumSources];
    logic [2:0] clear;
  } inputs_t;

  inputs_t late_inputs[2];

  function automatic inputs_t current_inputs();
    inputs_t value;
    for (int source = 0; source < int'(NumSources); source++) begin
      value.events[source] = source_event(source);
      value.jobs[source]   = source_job(source);
    end
    value.clear = stage_clear;
    return value;
  endfunction

  function automatic bit event_valid(ecc_event_t event_value);
    return event_value.corrected != 0 || event_value.uncorrected != 0;
  endfunction

  function automatic outputs_t reset_outputs();
    outputs_t value;
    foreach (value.corr[stage]) begin
      value.corr[stage]   = '0;
      value.uncorr[stage] = '0;
    end
    value.abort  = 1'b0;
    value.wdog   = 1'b0;
    value.fatal  = 1'b0;
    value.source = FATAL_NONE;
    value.count  = '0;
    value.info   = '0;
    value.index  = '0;
    value.lost   = '0;
    value.irq    = '0;
    return value;
  endfunction

  task automatic model_reset();
    foreach (m_corr[stage]) begin
      m_corr[stage]   = '0;
      m_uncorr[stage] = '0;
    end
    m_aborted       = 1'b0;
    m_strip_cycles  = 0;
    m_strip_expired = 1'b0;
    foreach (m_stage_cycles[stage]) m_stage_cycles[stage] = 0;
    m_source = FATAL_NONE;
    m_log.delete();
    foreach (late_inputs[index]) begin
      foreach (late_inputs[index].events[source]) begin
        late_inputs[index].events[source] = '0;
        late_inputs[index].jobs[source]   = '0;
      end
      late_inputs[index].clear = '0;
    end
    foreach (history[index]) history[index] = reset_outputs();
    sampled_valid = 1'b0;
  endtask

  // One clock edge of the model, returning the outputs of the next cycle
  task automatic model_step(output outputs_t next);
    int first;
    bit any_corr;
    bit any_uncorr;
    bit any_axi;
    bit qualify;
    int events;
    logic [3:0] busy;
    fatal_e expired;
    longint stage_limit;
    inputs_t late;

    next       = reset_outputs();
    first      = -1;
    any_corr   = 1'b0;
    any_uncorr = 1'b0;
    any_axi    = 1'b0;
    qualify    = 1'b0;
    events     = 0;

    // Count every event per stage, reloading on a clear
    late = late_inputs[1];
    foreach (m_corr[stage]) begin
      if (late.clear[stage]) begin
        m_corr[stage]   = '0;
        m_uncorr[stage] = '0;
      end
    end
    for (int source = 0; source < int'(NumSources); source++) begin
      ecc_event_t event_value;
      event_value = source_event(source);

      // Abort policy, render stage only, on the events of this cycle
      if (source_stage(source) == 1 && stage_busy[2] && event_value.uncorrected != 0) begin
        if (is_axi(
                event_value.array_id
            ) ? abort_policy[POLICY_ABORT_AXI] : abort_policy[POLICY_ABORT_ECC])
          qualify = 1'b1;
      end

      event_value = late.events[source];
      if (!event_valid(event_value)) continue;
      events += int'(event_value.corrected) + int'(event_value.uncorrected);
      // Descriptor and record events are logged but counted for no stage
      if (source_stage(source) != StageLogOnly) begin
        m_corr[source_stage(source)] = add_saturating(
            m_corr[source_stage(source)], 32'(event_value.corrected)
        );
        m_uncorr[source_stage(source)] = add_saturating(
            m_uncorr[source_stage(source)], 32'(event_value.uncorrected)
        );
      end
      if (event_value.corrected != 0) any_corr = 1'b1;
      if (event_value.uncorrected != 0 && !is_axi(event_value.array_id)) any_uncorr = 1'b1;
      if (is_axi(event_value.array_id)) any_axi = 1'b1;
      if (first < 0 || event_value.array_id < late.events[first].array_id) first = source;
    end

    // One abort per render job
    if (trace) begin
      $display("ras trace cycle %0d: busy %b policy %b clear %b aborted %b qualify %b dut %b",
               cycle, stage_busy, abort_policy, stage_clear, m_aborted, qualify, render_abort);
      foreach (render_evt[lane]) begin
        if (event_valid(render_evt[lane])) begin
          $display("ras trace   lane %0d corr %0d uncorr %0d array %0d", lane,
                   render_evt[lane].corrected, render_evt[lane].uncorrected,
                   render_evt[lane].array_id);
        end
      end
    end
    if (stage_clear[1]) m_aborted = 1'b0;
    next.abort = qualify && !m_aborted;
    if (next.abort) begin
      m_aborted = 1'b1;
      aborts_expected++;
    end

    // Log the first event, pop the oldest entry
    if (elog_pop && m_log.size() > 0) void'(m_log.pop_front());
    if (first >= 0) begin
      ecc_event_t event_value;
      log_entry_t entry;
      logic [1:0] kind;
      event_value = late.events[first];
      kind = is_axi(event_value.array_id) ? 2'd3 : event_value.uncorrected != 0 ? 2'd2 : 2'd1;
      entry.info = {10'd0, kind, event_value.array_id, late.jobs[first]};
      entry.index = {16'd0, event_value.index};
      if (m_log.size() < LogDepth) begin
        m_log.push_back(entry);
        logged++;
        events--;
      end else begin
        next.irq[IRQ_ELOG_OVF] = 1'b1;
        dropped++;
      end
    end

    // Strip watchdog
    if (strip_start) begin
      m_strip_cycles  = 0;
      m_strip_expired = 1'b0;
    end else if (stage_busy[2]) begin
      m_strip_cycles++;
    end
    if (wdog_limit != 0 && !m_strip_expired && stage_busy[2] && m_strip_cycles >= wdog_limit) begin
      m_strip_expired = 1'b1;
      next.wdog       = 1'b1;
    end

    // Stage watchdogs and timeouts, lowest code first
    busy = {drain_busy, stage_busy[3], stage_busy[1], stage_busy[0]};
    stage_limit = longint'(wdog_limit) * StageWatchdogScale;
    expired = FATAL_NONE;
    for (int stage = 3; stage >= 0; stage--) begin
      m_stage_cycles[stage] = busy[stage] ? m_stage_cycles[stage] + 1 : 0;
      if (wdog_limit != 0 && m_stage_cycles[stage] >= stage_limit) begin
        expired = fatal_e'(FATAL_WDOG_CHECK + stage);
      end
    end
    if (tmo_shared) expired = FATAL_TMO_SHARED;
    if (tmo_vox1) expired = FATAL_TMO_VOX1;
    if (tmo_vox0) expired = FATAL_TMO_VOX0;
    if (m_source == FATAL_NONE && expired != FATAL_NONE) begin
      m_source            = expired;
      next.irq[IRQ_FATAL] = 1'b1;
      fatal_expected++;
    end

    // Every event the log did not take is lost
    next.lost = 32'(events);
    lost_total += events;

    next.irq[IRQ_ECC_CORR]   = any_corr;
    next.irq[IRQ_ECC_UNCORR] = any_uncorr;
    next.irq[IRQ_AXI_ERROR]  = any_axi;
    foreach (m_corr[stage]) begin
      next.corr[stage]   = m_corr[stage];
      next.uncorr[stage] = m_uncorr[stage];
    end
    next.fatal  = m_source != FATAL_NONE;
    next.source = m_source;
    next.count  = 5'(m_log.size());
    next.info   = m_log.size() > 0 ? m_log[0].info : '0;
    next.index  = m_log.size() > 0 ? m_log[0].index : '0;
  endtask

  always @(posedge clk or negedge rst_n) begin
    outputs_t next;
    if (!rst_n) begin
      model_reset();
    end else begin
      model_step(next);
      late_inputs[1] = late_inputs[0];
      late_inputs[0] = current_inputs();
      history[CandLate] = history[CandNext];
      history[CandNext] = history[CandSame];
      history[CandSame] = next;
    end
  end

  // ---------------------------------------------------------------------
  // Checks, one cycle behind so that every timing candidate is known
  // ---------------------------------------------------------------------

  int failures_of[string];

  task automatic fail(string text, string kind);
    errors++;
    if (!failures_of.exists(kind)) failures_of[kind] = 0;
    failures_of[kind]++;
    if (failures_of[kind] <= 3) $error("cycle %0d: %s", cycle, text);
  endtask

  function automatic string group_name(group_e group);
    case (group)
      GROUP_COUNTS:    return "error counts";
      GROUP_LOG:       return "error log head";
      GROUP_LOST:      return "elog_lost_o";
      GROUP_ABORT:     return "render_abort_o";
      GROUP_STRIP:     return "render_wdog_o";
      GROUP_FATAL:     return "fatal_o and fatal_src_o";
      GROUP_IRQ_EVENT: return "irq_set_o event bits";
      default:         return "irq_set_o fatal bit";
    endcase
  endfunction

  function automatic string show(group_e group, outputs_t value);
    case (group)
      GROUP_COUNTS:
      return $sformatf(
          "corr %0d/%0d/%0d uncorr %0d/%0d/%0d",
          value.corr[0],
          value.corr[1],
          value.corr[2],
          value.uncorr[0],
          value.uncorr[1],
          value.uncorr[2]
      );
      GROUP_LOG:
      return $sformatf("count %0d info 0x%08h index 0x%08h", value.count, value.info, value.index);
      GROUP_LOST: return $sformatf("%0d", value.lost);
      GROUP_ABORT: return $sformatf("%b", value.abort);
      GROUP_STRIP: return $sformatf("%b", value.wdog);
      GROUP_FATAL: return $sformatf("%b source %0d", value.fatal, value.source);
      GROUP_IRQ_EVENT: return $sformatf("%b", value.irq & ~(IRQ_W'(1) << IRQ_FATAL));
      default: return $sformatf("%b", value.irq[IRQ_FATAL]);
    endcase
  endfunction

  // Allowed timings per group: counts, lost events and log entries in the cycle after the
  // model takes their events, pulses in the cycle of their cause or one after, watchdogs one
  // cycle either way
  function automatic bit allowed(group_e group, int candidate);
    case (group)
      GROUP_COUNTS, GROUP_LOST:     return candidate == CandNext;
      GROUP_LOG:                    return candidate == CandNext;
      GROUP_ABORT, GROUP_IRQ_EVENT: return candidate != CandLate;
      default:                      return 1'b1;
    endcase
  endfunction

  task automatic reset_candidates(bit all_groups);
    for (int group = 0; group < GROUP_COUNT; group++) begin
      if (all_groups || group inside {GROUP_STRIP, GROUP_FATAL, GROUP_IRQ_FATAL}) begin
        for (int candidate = 0; candidate < NumCandidates; candidate++) begin
          alive[group][candidate] = allowed(group_e'(group), candidate);
        end
      end
    end
  endtask

  task automatic check_group(group_e group);
    bit any;
    any = 1'b0;
    for (int candidate = 0; candidate < NumCandidates; candidate++) begin
      if (alive[group][candidate]) begin
        if (show(group, sampled) != show(group, history[candidate])) begin
          alive[group][candidate] = 1'b0;
        end else begin
          any = 1'b1;
        end
      end
    end
    if (!any) begin
      fail($sformatf(
           "%s: %s, expected %s (same cycle) or %s (next cycle) or %s (one later)",
           group_name(
               group
           ),
           show(
               group, sampled
           ),
           show(
               group, history[CandSame]
           ),
           show(
               group, history[CandNext]
           ),
           show(
               group, history[CandLate]
           )
           ), group_name(group));
      reset_candidates(1'b1);
    end
  endtask

  always @(negedge clk) begin
    if ($time != 0) begin
      if (sampled_valid) begin
        for (int group = 0; group < GROUP_COUNT; group++) check_group(group_e'(group));
      end
      foreach (sampled.corr[stage]) begin
        sampled.corr[stage]   = corr_count[stage];
        sampled.uncorr[stage] = uncorr_count[stage];
      end
      sampled.abort  = render_abort;
      sampled.wdog   = render_wdog;
      sampled.fatal  = fatal;
      sampled.source = fatal_src;
      sampled.count  = elog_count;
      sampled.info   = elog_info;
      sampled.index  = elog_index;
      sampled.lost   = elog_lost;
      sampled.irq    = irq_set;
      sampled_valid  = rst_n;
      if (irq_set[3:0] !== 4'd0) fail("irq_set_o sets a record bit", "record bits");
      if (errors > 2000) $fatal(1, "too many failures");
    end
  end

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

  // Random event traffic settings
  int event_rate;
  int pop_rate;
  int clear_rate;
  int axi_share;

  function automatic ecc_event_t no_event();
    ecc_event_t value;
    value             = ecc_event_t'($urandom);
    value.corrected   = 1'b0;
    value.uncorrected = 1'b0;
    return value;
  endfunction

  // Reads behind one output in a cycle: mostly one, sometimes several, now and then many.
  // The count is taken from random bits already drawn, so the later tests see the same
  // random sequence as before counts were drawn.
  function automatic ecc_count_t count_from(logic [7:0] bits);
    if (bits < 8'd180) return ecc_count_t'(1);
    if (bits < 8'd245) return ecc_count_t'(2 + bits % 7);
    return ecc_count_t'(9 + 11 * (bits - 8'd245));
  endfunction

  // A random event on an array not yet used this cycle
  function automatic ecc_event_t random_event(ref bit [15:0] used);
    ecc_event_t value;
    int kind;
    do begin
      kind = $urandom_range(99) < axi_share ? 2 : $urandom_range(1);
      value.array_id = kind == 2 ? array_id_e'($urandom_range(12, 14)) :
          array_id_e'($urandom_range(0, 10));
    end while (used[value.array_id]);
    used[value.array_id] = 1'b1;
    value.index          = 16'($urandom);
    value.corrected      = kind == 0 ? count_from(value.index[7:0]) : '0;
    value.uncorrected    = kind != 0 ? count_from(value.index[15:8]) : '0;
    // Let an ECC output now and then report corrected and uncorrectable reads at once
    if (kind == 1 && value.index[3:0] == 4'd0) value.corrected = count_from(value.index[11:4]);
    return value;
  endfunction

  task automatic set_source(int source, ecc_event_t value);
    if (source < int'(NumLoad)) load_evt[source] = value;
    else if (source < int'(NumLoad + NumRender)) render_evt[source-NumLoad] = value;
    else if (source < int'(NumCounted)) warp_evt[source-NumLoad-NumRender] = value;
    else log_evt[source-NumCounted] = value;
  endtask

  // Random events with distinct arrays, in increasing array order by source, so that the
  // lowest array is also the lowest source and the log order rules agree
  task automatic drive_events();
    bit [15:0] used;
    ecc_event_t events[$];
    int slots[$];
    used = '0;
    for (int source = 0; source < int'(NumSources); source++) begin
      if ($urandom_range(99) < event_rate) begin
        events.push_back(random_event(used));
        slots.push_back(source);
      end
      set_source(source, no_event());
    end
    events.sort(item) with (item.array_id);
    foreach (events[index]) set_source(slots[index], events[index]);
  endtask

  task automatic quiet_events();
    foreach (load_evt[index]) load_evt[index] = no_event();
    foreach (render_evt[index]) render_evt[index] = no_event();
    foreach (warp_evt[index]) warp_evt[index] = no_event();
    foreach (log_evt[index]) log_evt[index] = no_event();
  endtask

  task automatic idle_inputs();
    quiet_events();
    load_job     = 16'h1001;
    render_job   = 16'h2002;
    warp_job     = 16'h3003;
    foreach (log_job[index]) log_job[index] = 16'h4004;
    stage_clear  = '0;
    abort_policy = '0;
    wdog_limit   = '0;
    stage_busy   = '0;
    strip_start  = 1'b0;
    drain_busy   = 1'b0;
    tmo_vox0     = 1'b0;
    tmo_vox1     = 1'b0;
    tmo_shared   = 1'b0;
    elog_pop     = 1'b0;
  endtask

  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) next_cycle();
  endtask

  task automatic apply_reset();
    @(posedge clk);
    #2 rst_n = 1'b0;
    idle_inputs();
    wait_cycles(3);
    rst_n = 1'b1;
    reset_candidates(1'b0);
    #1;
  endtask

  // Events, clears, pops and policy changes at random
  task automatic random_traffic(int cycles);
    for (int step = 0; step < cycles; step++) begin
      drive_events();
      stage_clear = {
        $urandom_range(99) < clear_rate,
        $urandom_range(99) < clear_rate,
        $urandom_range(99) < clear_rate
      };
      elog_pop = $urandom_range(99) < pop_rate;
      if ($urandom_range(19) == 0) abort_policy = 2'($urandom);
      if ($urandom_range(19) == 0) stage_busy = 4'($urandom);
      if ($urandom_range(9) == 0) begin
        load_job   = 16'($urandom);
        render_job = 16'($urandom);
        warp_job   = 16'($urandom);
        foreach (log_job[index]) log_job[index] = 16'($urandom);
      end
      next_cycle();
    end
    quiet_events();
    stage_clear = '0;
    elog_pop    = 1'b0;
  endtask

  // Counts, log and abort policy under random traffic
  task automatic test_events();
    $display("ras: counts, log and abort policy under random traffic");
    wdog_limit = '0;
    for (int phase = 0; phase < 8; phase++) begin
      event_rate = phase == 0 ? 5 : $urandom_range(5, 60);
      pop_rate   = phase == 1 ? 0 : $urandom_range(0, 80);
      clear_rate = $urandom_range(0, 10);
      axi_share  = $urandom_range(0, 60);
      random_traffic(1500);
      $display("ras: phase %0d, %0d logged, %0d dropped, %0d aborts", phase, logged, dropped,
               aborts_expected);
    end

    // Drain the log with pops on every cycle
    elog_pop = 1'b1;
    wait_cycles(LogDepth + 2);
    elog_pop = 1'b0;
    wait_cycles(2);
  endtask

  // Full log: pop and push in one cycle, overflow, pop of an empty log
  task automatic test_log_edges();
    $display("ras: error log edges");
    event_rate = 0;
    quiet_events();
    elog_pop = 1'b1;
    wait_cycles(LogDepth + 2);
    elog_pop = 1'b0;
    for (int entry = 0; entry < int'(LogDepth); entry++) begin
      render_evt[entry%NumRender] = '{
          corrected: 1'b1,
          uncorrected: 1'b0,
          array_id: ARR_SLICE,
          index: 16'(entry)
      };
      next_cycle();
      quiet_events();
    end
    wait_cycles(2);

    // Event meets pop with the log full, then an event with the log full
    load_evt[0] = '{corrected: 1'b0, uncorrected: 1'b1, array_id: ARR_GM_LUT, index: 16'hBEEF};
    elog_pop    = 1'b1;
    next_cycle();
    elog_pop    = 1'b0;
    load_evt[0] = '{corrected: 1'b0, uncorrected: 1'b1, array_id: ARR_AXI_SHARED, index: 16'h0DD};
    next_cycle();
    quiet_events();
    wait_cycles(2);
    elog_pop = 1'b1;
    wait_cycles(LogDepth + 3);
    elog_pop = 1'b0;
    wait_cycles(2);
  endtask

  // Log order when several events meet in one cycle
  task automatic test_log_order();
    $display("ras: error log order of events in one cycle");
    quiet_events();
    elog_pop = 1'b1;
    wait_cycles(LogDepth + 2);
    elog_pop = 1'b0;

    // Same array on two lanes of one stage
    render_evt[1] = '{corrected: 1'b1, uncorrected: 1'b0, array_id: ARR_ACCUM, index: 16'h0111};
    render_evt[3] = '{corrected: 1'b0, uncorrected: 1'b1, array_id: ARR_ACCUM, index: 16'h0333};
    next_cycle();
    quiet_events();
    wait_cycles(2);

    // Lower array on a higher lane of one stage
    render_evt[0] = '{corrected: 1'b1, uncorrected: 1'b0, array_id: ARR_TILE, index: 16'h0A00};
    render_evt[2] = '{corrected: 1'b1, uncorrected: 1'b0, array_id: ARR_GM_LUT, index: 16'h0A02};
    next_cycle();
    quiet_events();
    wait_cycles(2);

    // Lower array in a later stage
    load_evt[0] = '{corrected: 1'b0, uncorrected: 1'b1, array_id: ARR_AXI_SHARED, index: 16'h0B00};
    warp_evt[0] = '{corrected: 1'b1, uncorrected: 1'b0, array_id: ARR_COLOR_LUT, index: 16'h0B01};
    next_cycle();
    quiet_events();
    wait_cycles(2);

    // A logged-only event alone, then beside a lower array of a counted stage
    log_job[0] = 16'h0C0C;
    log_evt[0] = '{corrected: 1'b0, uncorrected: 1'b1, array_id: ARR_AXI_SHARED, index: 16'h0C00};
    next_cycle();
    quiet_events();
    wait_cycles(2);
    log_evt[0] = '{corrected: 1'b0, uncorrected: 1'b1, array_id: ARR_AXI_SHARED, index: 16'h0D00};
    render_evt[1] = '{corrected: 1'b0, uncorrected: 1'b1, array_id: ARR_AXI_VOX1, index: 16'h0D01};
    next_cycle();
    quiet_events();
    wait_cycles(2);
    elog_pop = 1'b1;
    wait_cycles(5);
    elog_pop = 1'b0;
    wait_cycles(2);
  endtask

  // Compare a stage's counts in the current cycle with values worked out by hand
  // The counts of a cycle's events show RAS_COUNT_LAG cycles later, so the check waits
  task automatic expect_counts(string what, int stage, int corr, int uncorr);
    fork
      begin
        repeat (RAS_COUNT_LAG) @(posedge clk);
        #1;
        if (corr_count[stage] !== 32'(corr) || uncorr_count[stage] !== 32'(uncorr)) begin
          fail($sformatf("%s: stage %0d counts %0d/%0d, expected %0d/%0d", what, stage,
                         corr_count[stage], uncorr_count[stage], corr, uncorr), "directed counts");
        end
      end
    join_none
  endtask

  function automatic ecc_event_t make_event(int corrected, int uncorrected, array_id_e array_id,
                                            int index);
    ecc_event_t value;
    value.corrected   = ecc_count_t'(corrected);
    value.uncorrected = ecc_count_t'(uncorrected);
    value.array_id    = array_id;
    value.index       = 32'(index);
    return value;
  endfunction

  // Several reads behind one output, and several outputs, in one cycle
  task automatic test_exact_counts();
    $display("ras: exact counts of several events in one cycle");
    quiet_events();
    stage_clear = 3'b111;
    next_cycle();
    stage_clear = '0;

    load_evt[0]   = make_event(1, 0, ARR_ROB, 'h10);
    render_evt[0] = make_event(5, 0, ARR_STAGING, 'h20);
    render_evt[1] = make_event(3, 2, ARR_BEAM, 'h21);
    warp_evt[0]   = make_event(0, 4, ARR_AXI_SHARED, 'h30);
    log_evt[0]    = make_event(6, 0, ARR_RECQ, 'h40);
    expect_counts("one cycle", 0, 1, 0);
    expect_counts("one cycle", 1, 8, 2);
    expect_counts("one cycle", 2, 0, 4);
    next_cycle();

    quiet_events();
    render_evt[3] = make_event((1 << ECC_CNT_W) - 1, 0, ARR_STAGING, 'h22);
    render_evt[2] = make_event(2, 1, ARR_PLANE, 'h23);
    expect_counts("full output", 1, 8 + (1 << ECC_CNT_W) + 1, 3);
    next_cycle();

    quiet_events();
    expect_counts("held", 0, 1, 0);
    expect_counts("held", 1, 8 + (1 << ECC_CNT_W) + 1, 3);
    expect_counts("held", 2, 0, 4);
    next_cycle();
    elog_pop = 1'b1;
    wait_cycles(LogDepth + 2);
    elog_pop = 1'b0;
  endtask

  // The counts a job takes as it leaves hold that cycle's events, and the next job's do not
  task automatic test_leave_cycle();
    $display("ras: events in the cycle a job leaves its stage");
    for (int stage = 0; stage < int'(NumStages); stage++) begin
      quiet_events();
      stage_clear[stage] = 1'b1;
      set_source(stage == 0 ? 0 : stage == 1 ? NumLoad + 2 : NumLoad + NumRender,
                 make_event(2, 0, ARR_SLICE, 'h50));
      expect_counts("entry cycle", stage, 2, 0);
      next_cycle();
      stage_clear = '0;
      repeat (3) begin
        quiet_events();
        set_source(stage == 0 ? 0 : stage == 1 ? NumLoad + 1 : NumLoad + NumRender,
                   make_event(1, 0, ARR_SLICE, 'h51));
        next_cycle();
      end

      // Leaving cycle: the job takes the counts shown now
      quiet_events();
      set_source(stage == 0 ? 0 : stage == 1 ? NumLoad + 3 : NumLoad + NumRender,
                 make_event(3, 1, ARR_BEAM, 'h52));
      expect_counts("leaving cycle", stage, 8, 1);
      next_cycle();
      quiet_events();
      next_cycle();

      // The next job's clearing cycle carries its own event only
      stage_clear[stage] = 1'b1;
      set_source(stage == 0 ? 0 : stage == 1 ? NumLoad : NumLoad + NumRender,
                 make_event(0, 1, ARR_AXI_SHARED, 'h53));
      expect_counts("next job", stage, 0, 1);
      next_cycle();
      stage_clear = '0;
      quiet_events();
      expect_counts("next job held", stage, 0, 1);
      next_cycle();
    end
    elog_pop = 1'b1;
    wait_cycles(LogDepth + 2);
    elog_pop = 1'b0;
  endtask

  // Compare the narrow copy's counts, and the full counts, with values worked out by hand
  task automatic expect_narrow(string what, int stage, int corr, int uncorr);
    int limited_corr;
    int limited_uncorr;
    limited_corr   = corr > int'(NarrowMax) ? int'(NarrowMax) : corr;
    limited_uncorr = uncorr > int'(NarrowMax) ? int'(NarrowMax) : uncorr;
    expect_counts(what, stage, corr, uncorr);
    fork
      begin
        repeat (RAS_COUNT_LAG) @(posedge clk);
        #1;
        if (narrow_corr[stage] !== 32'(limited_corr) ||
            narrow_uncorr[stage] !== 32'(limited_uncorr)) begin
          fail($sformatf("%s: stage %0d narrow counts %0d/%0d, expected %0d/%0d", what, stage,
                         narrow_corr[stage], narrow_uncorr[stage], limited_corr, limited_uncorr),
               "saturated counts");
        end
      end
    join_none
  endtask

  // Counts at and past their limit, in the narrow copy, for every stage
  task automatic test_count_limit();
    int corr;
    int uncorr;
    int step_corr;
    int step_uncorr;
    $display("ras: stage counts at their limit (%0d-bit copy)", NarrowW);
    for (int stage = 0; stage < int'(NumStages); stage++) begin
      int source;
      source = stage == 0 ? 0 : stage == 1 ? NumLoad + 1 : NumLoad + NumRender;
      quiet_events();
      stage_clear = 3'b111;
      next_cycle();
      stage_clear = '0;
      corr   = 0;
      uncorr = 0;

      // Climb to one below the limit, then to it exactly
      for (int step = 0; step < 4; step++) begin
        step_corr   = step < 3 ? 84 : 1;
        step_uncorr = step < 3 ? 80 : 14;
        quiet_events();
        set_source(source, make_event(step_corr, step_uncorr, ARR_SLICE, 'h60 + step));
        corr += step_corr;
        uncorr += step_uncorr;
        expect_narrow("climb", stage, corr, uncorr);
        next_cycle();
      end
      if (corr != int'(NarrowMax) - 2 || uncorr != int'(NarrowMax) - 1)
        $fatal(1, "count limit test misses its steps: %0d/%0d", corr, uncorr);
      quiet_events();
      set_source(source, make_event(2, 1, ARR_SLICE, 'h64));
      corr += 2;
      uncorr += 1;
      expect_narrow("at the limit", stage, corr, uncorr);
      next_cycle();

      // One more event, then a burst on every output of the stage
      quiet_events();
      set_source(source, make_event(1, 1, ARR_SLICE, 'h65));
      corr += 1;
      uncorr += 1;
      expect_narrow("one past the limit", stage, corr, uncorr);
      next_cycle();
      repeat (3) begin
        quiet_events();
        if (stage == 1) begin
          foreach (render_evt[lane]) begin
            render_evt[lane] = make_event((1 << ECC_CNT_W) - 1, (1 << ECC_CNT_W) - 1,
                                          array_id_e'(lane), 'h70 + lane);
            corr += (1 << ECC_CNT_W) - 1;
            uncorr += (1 << ECC_CNT_W) - 1;
          end
        end else begin
          set_source(source, make_event((1 << ECC_CNT_W) - 1, (1 << ECC_CNT_W) - 1, ARR_SLICE,
                                        'h66));
          corr += (1 << ECC_CNT_W) - 1;
          uncorr += (1 << ECC_CNT_W) - 1;
        end
        expect_narrow("burst past the limit", stage, corr, uncorr);
        next_cycle();
      end
      quiet_events();
      expect_narrow("held at the limit", stage, corr, uncorr);
      next_cycle();

      // The next job starts from its own events
      stage_clear[stage] = 1'b1;
      set_source(source, make_event(3, 2, ARR_SLICE, 'h67));
      expect_narrow("next job", stage, 3, 2);
      next_cycle();
      stage_clear = '0;
      quiet_events();
      expect_narrow("next job held", stage, 3, 2);
      next_cycle();
      elog_pop = 1'b1;
      wait_cycles(LogDepth + 2);
      elog_pop = 1'b0;
    end
  endtask

  // The lost events of a cycle show RAS_COUNT_LAG cycles later, so the check waits
  task automatic expect_lost(string what, int lost);
    fork
      begin
        repeat (RAS_COUNT_LAG) @(posedge clk);
        #1;
        if (elog_lost !== 32'(lost)) begin
          fail($sformatf("%s: elog_lost_o %0d, expected %0d", what, elog_lost, lost),
               "directed lost");
        end
      end
    join_none
  endtask

  // Events the log does not take: beside a logged one, from one output or several, and with
  // the log full
  task automatic test_lost_events();
    $display("ras: events not logged");
    quiet_events();
    elog_pop = 1'b1;
    wait_cycles(LogDepth + 2);
    elog_pop = 1'b0;
    expect_lost("no event", 0);
    next_cycle();

    render_evt[2] = make_event(3, 0, ARR_STAGING, 'h60);
    expect_lost("one output", 2);
    next_cycle();

    quiet_events();
    load_evt[0]   = make_event(1, 0, ARR_ROB, 'h61);
    render_evt[0] = make_event(0, 2, ARR_AXI_VOX0, 'h62);
    warp_evt[0]   = make_event(2, 1, ARR_TILE, 'h63);
    log_evt[0]    = make_event(1, 0, ARR_RECQ, 'h64);
    expect_lost("several outputs", 6);
    next_cycle();

    // Fill the log, one event a cycle
    quiet_events();
    for (int entry = 2; entry < int'(LogDepth); entry++) begin
      render_evt[1] = make_event(1, 0, ARR_SLICE, entry);
      expect_lost("filling", 0);
      next_cycle();
    end
    quiet_events();
    wait_cycles(RAS_COUNT_LAG - 1);
    if (elog_count !== 5'(LogDepth)) fail($sformatf("log holds %0d", elog_count), "directed lost");

    // Full log: every event is lost, unless a pop makes room in the cycle the log takes it,
    // two cycles after the event
    render_evt[3] = make_event(2, 0, ARR_ACCUM, 'h70);
    expect_lost("log full", 2);
    next_cycle();
    render_evt[3] = make_event(1, 0, ARR_ACCUM, 'h71);
    expect_lost("log full with a pop", 0);
    next_cycle();
    quiet_events();
    next_cycle();
    elog_pop = 1'b1;
    wait_cycles(LogDepth + 2);
    elog_pop = 1'b0;
    next_cycle();
  endtask

  // Strip watchdog at several limits and strip lengths
  task automatic test_strip_watchdog();
    $display("ras: strip watchdog");

    // Let the stage counters left by the random traffic restart before a limit is set
    stage_busy = 4'b0100;
    next_cycle();
    for (int trial = 0; trial < 40; trial++) begin
      int limit;
      int length;
      limit      = trial % 8 == 7 ? 0 : $urandom_range(3, 60);
      length     = $urandom_range(1, 90);
      wdog_limit = limit;
      if (trace) $display("ras: cycle %0d strip limit %0d length %0d", cycle, limit, length);
      // Start each strip in a new render job, since an aborted job is not aborted again
      strip_start = 1'b1;
      stage_clear = 3'b010;
      next_cycle();
      strip_start = 1'b0;
      stage_clear = '0;
      wait_cycles(length);

      // End the render job now and then without a new strip
      if (trial % 5 == 4) begin
        stage_busy = '0;
        wait_cycles($urandom_range(1, 20));
        stage_busy = 4'b0100;
      end
    end
    stage_busy = '0;
    wdog_limit = '0;
    wait_cycles(4);
  endtask

  // Strips that end one cycle before the limit, at it and one cycle after it
  // The next strip starts in the cycle after the last one, so a strip of limit + 1 cycles
  // expires in the cycle that the next strip starts.
  task automatic test_strip_watchdog_edge();
    $display("ras: strip watchdog at the next strip start");
    stage_busy = 4'b0100;
    next_cycle();
    for (int limit = 3; limit <= 6; limit++) begin
      for (int length = limit - 1; length <= limit + 1; length++) begin
        wdog_limit = limit;
        if (trace) $display("ras: cycle %0d strip limit %0d length %0d", cycle, limit, length);
        strip_start = 1'b1;
        stage_clear = 3'b010;
        next_cycle();
        strip_start = 1'b0;
        stage_clear = '0;
        wait_cycles(length);
      end
    end

    // End the last strip with a new one that stays below the limit
    strip_start = 1'b1;
    stage_clear = 3'b010;
    next_cycle();
    strip_start = 1'b0;
    stage_clear = '0;
    stage_busy  = '0;
    wdog_limit  = '0;
    wait_cycles(4);
  endtask

  // One stage watchdog, with busy gaps before the final run
  task automatic run_stage_watchdog(int stage, int limit);
    logic [3:0] busy_bit;
    busy_bit   = stage == 0 ? 4'b0001 : stage == 1 ? 4'b0010 : stage == 2 ? 4'b1000 : 4'b0000;
    wdog_limit = limit;
    for (int gap = 0; gap < 3; gap++) begin
      stage_busy = busy_bit;
      drain_busy = stage == 3;
      wait_cycles(StageWatchdogScale * limit - 3);
      stage_busy = '0;
      drain_busy = 1'b0;
      next_cycle();
    end
    stage_busy = busy_bit;
    drain_busy = stage == 3;
    wait_cycles(StageWatchdogScale * limit + 4);
  endtask

  // Fatal sources one at a time, in pairs, and sticky after the first
  task automatic test_fatal();
    $display("ras: stage watchdogs, timeouts and fatal priority");

    // Each stage watchdog alone, then a later timeout that must not replace it
    for (int stage = 0; stage < 4; stage++) begin
      apply_reset();
      run_stage_watchdog(stage, $urandom_range(2, 6));
      tmo_vox0 = 1'b1;
      wait_cycles(4);
      $display("ras: stage watchdog %0d gave source %0d", stage, fatal_src);
    end

    // Watchdogs off
    apply_reset();
    wdog_limit = '0;
    stage_busy = 4'b1011;
    drain_busy = 1'b1;
    wait_cycles(400);

    // Each timeout alone, and every pair in one cycle
    for (int mask = 1; mask < 8; mask++) begin
      apply_reset();
      wait_cycles($urandom_range(1, 5));
      {tmo_shared, tmo_vox1, tmo_vox0} = 3'(mask);
      wait_cycles(4);
      {tmo_shared, tmo_vox1, tmo_vox0} = 3'b111;
      wait_cycles(4);
    end

    // Two stage watchdogs in one cycle, and a timeout against a watchdog
    apply_reset();
    wdog_limit = 2;
    stage_busy = 4'b1010;
    wait_cycles(40);
    apply_reset();
    wdog_limit = 3;
    drain_busy = 1'b1;
    wait_cycles(StageWatchdogScale * 3 - 1);
    tmo_shared = 1'b1;
    wait_cycles(6);
    apply_reset();
  endtask

  // Reset in the middle of traffic
  task automatic test_reset_in_traffic();
    $display("ras: reset in traffic");
    for (int pass = 0; pass < 4; pass++) begin
      event_rate = 40;
      pop_rate   = 10;
      clear_rate = 5;
      axi_share  = 30;
      fork
        random_traffic(100000);
        begin
          wait_cycles($urandom_range(20, 200));
          #($urandom_range(1, ClockPeriod / 2 - 2));
          rst_n = 1'b0;
        end
      join_any
      disable fork;
      idle_inputs();
      wait_cycles(2);
      @(posedge clk);
      #1 rst_n = 1'b1;
      reset_candidates(1'b0);

      // Events in the first cycle after reset
      drive_events();
      next_cycle();
      random_traffic(200);
    end
  endtask

  initial begin
    errors          = 0;
    logged          = 0;
    dropped         = 0;
    lost_total      = 0;
    aborts_expected = 0;
    fatal_expected  = 0;
    event_rate      = 0;
    pop_rate        = 0;
    clear_rate      = 0;
    axi_share       = 0;
    trace           = $test$plusargs("trace");
    idle_inputs();
    reset_candidates(1'b1);
    rst_n = 1'b0;
    wait_cycles(3);
    rst_n = 1'b1;
    #1;

    test_events();
    test_log_edges();
    test_log_order();
    test_strip_watchdog();
    test_reset_in_traffic();
    test_fatal();

    // Directed tests last, so that the random tests above keep their sequences
    test_exact_counts();
    test_leave_cycle();
    test_lost_events();
    test_strip_watchdog_edge();
    test_count_limit();

    wait_cycles(4);
    $display("ras: %0d events logged, %0d dropped, %0d lost, %0d aborts, %0d fatal sources",
             logged, dropped, lost_total, aborts_expected, fatal_expected);
    for (int group = 0; group < GROUP_COUNT; group++) begin
      string timings;
      timings = "";
      if (alive[group][CandSame]) timings = {timings, " same"};
      if (alive[group][CandNext]) timings = {timings, " next"};
      if (alive[group][CandLate]) timings = {timings, " late"};
      $display("ras: %s timing:%s", group_name(group_e'(group)), timings);
    end
    foreach (failures_of[kind]) $display("ras: %0d failures: %s", failures_of[kind], kind);
    if (errors != 0) $fatal(1, "%0d failures", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
