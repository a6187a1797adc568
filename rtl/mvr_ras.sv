// Reliability core: error counts, log, watchdogs and fatal status

module mvr_ras #(
    parameter int unsigned N_LOAD   = 1,
    parameter int unsigned N_RENDER = 4,
    parameter int unsigned N_WARP   = 1,
    parameter int unsigned N_LOG    = 1,
    parameter int unsigned COUNT_W  = 32
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Error events by the stage whose job owns the data
    input  mvr_pkg::ecc_event_t                      load_evt_i    [  N_LOAD],
    input  mvr_pkg::ecc_event_t                      render_evt_i  [N_RENDER],
    input  mvr_pkg::ecc_event_t                      warp_evt_i    [  N_WARP],
    // Descriptor and record events, logged but counted for no stage
    input  mvr_pkg::ecc_event_t                      log_evt_i     [   N_LOG],
    input  mvr_pkg::job_id_t                         log_job_i     [   N_LOG],
    // Jobs in the stages
    input  mvr_pkg::job_id_t                         load_job_i,
    input  mvr_pkg::job_id_t                         render_job_i,
    input  mvr_pkg::job_id_t                         warp_job_i,
    input  logic                [               2:0] stage_clear_i,
    output logic                [              31:0] corr_count_o  [       3],
    output logic                [              31:0] uncorr_count_o[       3],
    // Abort policy and watchdogs
    input  logic                [               1:0] abort_policy_i,
    input  logic                [              31:0] wdog_limit_i,
    input  logic                [               3:0] stage_busy_i,
    input  logic                                     strip_start_i,
    input  logic                                     drain_busy_i,
    output logic                                     render_abort_o,
    output logic                                     render_wdog_o,
    // Manager timeouts
    input  logic                                     tmo_vox0_i,
    input  logic                                     tmo_vox1_i,
    input  logic                                     tmo_shared_i,
    output logic                                     fatal_o,
    output mvr_pkg::fatal_e                          fatal_src_o,
    // Error log window
    input  logic                                     elog_pop_i,
    output logic                [               4:0] elog_count_o,
    output logic                [              31:0] elog_info_o,
    output logic                [              31:0] elog_index_o,
    output logic                [              31:0] elog_lost_o,
    // Interrupt events
    output logic                [mvr_pkg::IRQ_W-1:0] irq_set_o
);

  import mvr_pkg::*;

  localparam int unsigned N_ALL = N_LOAD + N_RENDER + N_WARP;
  localparam int unsigned CNT_W = $clog2(2 * (N_ALL + N_LOG) * ((1 << ECC_CNT_W) - 1) + 1);
  localparam int unsigned LOG_DEPTH = 16;

  typedef enum logic [1:0] {
    STAGE_LOAD   = 2'd0,
    STAGE_RENDER = 2'd1,
    STAGE_WARP   = 2'd2
  } stage_e;

  typedef struct packed {
    job_id_t     job_id;
    array_id_e   array_id;
    logic [1:0]  kind;
    logic [31:0] index;
  } log_entry_t;

  // Flatten the event sources with their stage
  ecc_event_t evt      [N_ALL];
  stage_e     evt_stage[N_ALL];

  always_comb begin
    for (int k = 0; k < N_LOAD; k++) begin
      evt[k]       = load_evt_i[k];
      evt_stage[k] = STAGE_LOAD;
    end
    for (int k = 0; k < N_RENDER; k++) begin
      evt[N_LOAD+k]       = render_evt_i[k];
      evt_stage[N_LOAD+k] = STAGE_RENDER;
    end
    for (int k = 0; k < N_WARP; k++) begin
      evt[N_LOAD+N_RENDER+k]       = warp_evt_i[k];
      evt_stage[N_LOAD+N_RENDER+k] = STAGE_WARP;
    end
  end

  function automatic logic is_axi(array_id_e id);
    return id == ARR_AXI_VOX0 || id == ARR_AXI_VOX1 || id == ARR_AXI_SHARED;
  endfunction

  // Find the render stage's uncorrectable events for the abort policy
  // The abort reads the events of this cycle, so that an error in a job's last render cycle
  // still aborts it. The counts and the log below take the events RAS_COUNT_LAG cycles late.
  logic render_uncorr_ecc;
  logic render_axi;

  always_comb begin
    render_uncorr_ecc = 1'b0;
    render_axi        = 1'b0;
    for (int k = 0; k < N_RENDER; k++) begin
      if (render_evt_i[k].uncorrected != '0) begin
        if (is_axi(render_evt_i[k].array_id)) render_axi = 1'b1;
        else render_uncorr_ecc = 1'b1;
      end
    end
  end

  // Register the events with their jobs and the stage clears
  ecc_event_t       evt_q         [N_ALL];
  ecc_event_t       log_evt_q     [N_LOG];
  job_id_t          log_job_q     [N_LOG];
  job_id_t          stage_job_q   [3];
  logic       [2:0] clear_event_q;
  logic       [2:0] clear_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int k = 0; k < N_ALL; k++) evt_q[k] <= '0;
      for (int k = 0; k < N_LOG; k++) begin
        log_evt_q[k] <= '0;
        log_job_q[k] <= '0;
      end
      for (int s = 0; s < 3; s++) stage_job_q[s] <= '0;
      clear_event_q <= '0;
      clear_count_q <= '0;
    end else begin
      evt_q          <= evt;
      log_evt_q      <= log_evt_i;
      log_job_q      <= log_job_i;
      stage_job_q[0] <= load_job_i;
      stage_job_q[1] <= render_job_i;
      stage_job_q[2] <= warp_job_i;
      clear_event_q  <= stage_clear_i;
      clear_count_q  <= clear_event_q;
    end
  end

  // Sum the registered events per stage
  logic [CNT_W-1:0] corr_n  [3];
  logic [CNT_W-1:0] uncorr_n[3];
  logic [CNT_W-1:0] events_n;
  logic             any_corr;
  logic             any_uncorr_ecc;
  logic             any_axi;

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      corr_n[s]   = '0;
      uncorr_n[s] = '0;
    end
    events_n       = '0;
    any_corr       = 1'b0;
    any_uncorr_ecc = 1'b0;
    any_axi        = 1'b0;
    for (int k = 0; k < N_ALL; k++) begin
      for (int s = 0; s < 3; s++) begin
        if (evt_stage[k] == stage_e'(s)) begin
          corr_n[s]   = corr_n[s] + CNT_W'(evt_q[k].corrected);
          uncorr_n[s] = uncorr_n[s] + CNT_W'(evt_q[k].uncorrected);
        end
      end
      events_n = events_n + CNT_W'(evt_q[k].corrected) + CNT_W'(evt_q[k].uncorrected);
      if (evt_q[k].corrected != '0) any_corr = 1'b1;
      if (evt_q[k].uncorrected != '0) begin
        if (is_axi(evt_q[k].array_id)) any_axi = 1'b1;
        else any_uncorr_ecc = 1'b1;
      end
    end
    for (int k = 0; k < N_LOG; k++) begin
      events_n = events_n + CNT_W'(log_evt_q[k].corrected) + CNT_W'(log_evt_q[k].uncorrected);
      if (log_evt_q[k].corrected != '0) any_corr = 1'b1;
      if (log_evt_q[k].uncorrected != '0) begin
        if (is_axi(log_evt_q[k].array_id)) any_axi = 1'b1;
        else any_uncorr_ecc = 1'b1;
      end
    end
  end

  // Pick the entry to log by a tree of pairs
  // The lowest array of the cycle wins, and the lower source on a tie.
  localparam int unsigned N_SRC = N_ALL + N_LOG;
  localparam int unsigned PICK_LEVELS = N_SRC > 1 ? $clog2(N_SRC) : 1;
  localparam int unsigned PICK_SLOTS = 1 << PICK_LEVELS;

  typedef struct packed {
    logic       valid;
    log_entry_t entry;
  } pick_t;

  pick_t      pick     [PICK_LEVELS+1][PICK_SLOTS];
  logic       log_push;
  log_entry_t log_new;

  function automatic pick_t source(ecc_event_t event_in, job_id_t job);
    pick_t result;
    result.valid          = event_in.corrected != '0 || event_in.uncorrected != '0;
    result.entry.array_id = event_in.array_id;
    result.entry.index    = event_in.index;
    result.entry.kind     = event_in.uncorrected != '0 ? (is_axi(event_in.array_id) ? 2'd3 : 2'd2) :
        2'd1;
    result.entry.job_id   = job;
    return result;
  endfunction

  always_comb begin
    for (int level = 0; level <= PICK_LEVELS; level++) begin
      for (int slot = 0; slot < PICK_SLOTS; slot++) pick[level][slot] = '0;
    end
    for (int k = 0; k < N_ALL; k++) begin
      for (int s = 0; s < 3; s++) begin
        if (evt_stage[k] == stage_e'(s)) pick[0][k] = source(evt_q[k], stage_job_q[s]);
      end
    end
    for (int k = 0; k < N_LOG; k++) pick[0][N_ALL+k] = source(log_evt_q[k], log_job_q[k]);
    for (int level = 0; level < PICK_LEVELS; level++) begin
      for (int slot = 0; slot < (PICK_SLOTS >> (level + 1)); slot++) begin
        if (pick[level][2*slot].valid && (!pick[level][2*slot+1].valid ||
            pick[level][2*slot].entry.array_id <= pick[level][2*slot+1].entry.array_id))
          pick[level+1][slot] = pick[level][2*slot];
        else pick[level+1][slot] = pick[level][2*slot+1];
      end
    end
    log_push = pick[PICK_LEVELS][0].valid;
    log_new  = pick[PICK_LEVELS][0].entry;
  end

  // Register the sums and the pick
  logic [CNT_W-1:0] corr_n_q      [3];
  logic [CNT_W-1:0] uncorr_n_q    [3];
  logic [CNT_W-1:0] events_n_q;
  logic             any_corr_q;
  logic             any_uncorr_ecc_q;
  logic             any_axi_q;
  logic             log_push_q;
  log_entry_t       log_new_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < 3; s++) begin
        corr_n_q[s]   <= '0;
        uncorr_n_q[s] <= '0;
      end
      events_n_q       <= '0;
      any_corr_q       <= 1'b0;
      any_uncorr_ecc_q <= 1'b0;
      any_axi_q        <= 1'b0;
      log_push_q       <= 1'b0;
      log_new_q        <= '0;
    end else begin
      corr_n_q         <= corr_n;
      uncorr_n_q       <= uncorr_n;
      events_n_q       <= events_n;
      any_corr_q       <= any_corr;
      any_uncorr_ecc_q <= any_uncorr_ecc;
      any_axi_q        <= any_axi;
      log_push_q       <= log_push;
      log_new_q        <= log_new;
    end
  end

  // Per-stage counters, cleared when a job enters the stage
  // The clear travels with the events, so a count read RAS_COUNT_LAG cycles after a stage
  // exit holds exactly the events up to and including the exit cycle. The counts stop at
  // their largest value.
  localparam int unsigned SUM_W = (COUNT_W > CNT_W ? COUNT_W : CNT_W) + 1;

  logic [COUNT_W-1:0] corr_q     [3];
  logic [COUNT_W-1:0] uncorr_q   [3];
  logic [COUNT_W-1:0] corr_next  [3];
  logic [COUNT_W-1:0] uncorr_next[3];
  logic [  SUM_W-1:0] corr_sum   [3];
  logic [  SUM_W-1:0] uncorr_sum [3];

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      corr_sum[s] = SUM_W'(clear_count_q[s] ? '0 : corr_q[s]) + SUM_W'(corr_n_q[s]);
      uncorr_sum[s] = SUM_W'(clear_count_q[s] ? '0 : uncorr_q[s]) + SUM_W'(uncorr_n_q[s]);
      corr_next[s] = corr_sum[s][SUM_W-1:COUNT_W] != '0 ? '1 : corr_sum[s][COUNT_W-1:0];
      uncorr_next[s] = uncorr_sum[s][SUM_W-1:COUNT_W] != '0 ? '1 : uncorr_sum[s][COUNT_W-1:0];
      corr_count_o[s] = 32'(corr_q[s]);
      uncorr_count_o[s] = 32'(uncorr_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < 3; s++) begin
        corr_q[s]   <= '0;
        uncorr_q[s] <= '0;
      end
    end else begin
      corr_q   <= corr_next;
      uncorr_q <= uncorr_next;
    end
  end

  // Abort under the policy, once per job
  logic abort_sent_q;
  logic abort_sent;
  logic abort_now;

  // Events of the clearing cycle belong to the new job
  assign abort_sent = abort_sent_q && !stage_clear_i[STAGE_RENDER];

  assign abort_now = !abort_sent && stage_busy_i[2] &&
                     ((render_uncorr_ecc && abort_policy_i[POLICY_ABORT_ECC]) ||
                      (render_axi && abort_policy_i[POLICY_ABORT_AXI]));

  // Strip watchdog
  logic [31:0] strip_cycles_q;
  logic        wdog_now;

  assign wdog_now = !abort_sent && stage_busy_i[2] && !strip_start_i && wdog_limit_i != '0 &&
                    strip_cycles_q >= wdog_limit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_sent_q   <= 1'b0;
      strip_cycles_q <= '0;
    end else begin
      abort_sent_q <= abort_sent || abort_now || wdog_now;
      // Count the start cycle, so a strip reaches the limit before the next one starts
      if (!stage_busy_i[2]) begin
        strip_cycles_q <= '0;
      end else if (strip_start_i) begin
        strip_cycles_q <= 32'd1;
      end else begin
        strip_cycles_q <= strip_cycles_q + 32'd1;
      end
    end
  end

  assign render_abort_o = abort_now;
  assign render_wdog_o  = wdog_now && !abort_now;

  // Stage watchdogs on the check, load and warp stages
  // Stage watchdogs run to 16 times the strip limit; slot 2 counts the final drain
  localparam int unsigned STAGE_CNT_W = 36;

  logic [STAGE_CNT_W-1:0] stage_cycles_q[4];
  logic [            3:0] stage_active;
  logic [STAGE_CNT_W-1:0] stage_limit;
  logic                   check_expired;
  logic                   load_expired;
  logic                   drain_expired;
  logic                   warp_expired;

  assign stage_active = {stage_busy_i[3], drain_busy_i, stage_busy_i[1:0]};
  assign stage_limit  = {wdog_limit_i, 4'd0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < 4; s++) stage_cycles_q[s] <= '0;
    end else begin
      for (int s = 0; s < 4; s++) begin
        if (!stage_active[s]) begin
          stage_cycles_q[s] <= '0;
        end else if (stage_cycles_q[s] != '1) begin
          stage_cycles_q[s] <= stage_cycles_q[s] + STAGE_CNT_W'(1);
        end
      end
    end
  end

  assign check_expired = wdog_limit_i != '0 && stage_cycles_q[0] >= stage_limit;
  assign load_expired  = wdog_limit_i != '0 && stage_cycles_q[1] >= stage_limit;
  assign drain_expired = wdog_limit_i != '0 && stage_cycles_q[2] >= stage_limit;
  assign warp_expired  = wdog_limit_i != '0 && stage_cycles_q[3] >= stage_limit;

  // Sticky fatal status, first source kept
  logic   fatal_q;
  fatal_e fatal_src_q;
  fatal_e fatal_next;

  always_comb begin
    fatal_next = FATAL_NONE;
    if (tmo_vox0_i) fatal_next = FATAL_TMO_VOX0;
    else if (tmo_vox1_i) fatal_next = FATAL_TMO_VOX1;
    else if (tmo_shared_i) fatal_next = FATAL_TMO_SHARED;
    else if (check_expired) fatal_next = FATAL_WDOG_CHECK;
    else if (load_expired) fatal_next = FATAL_WDOG_LOAD;
    else if (warp_expired) fatal_next = FATAL_WDOG_WARP;
    else if (drain_expired) fatal_next = FATAL_WDOG_DRAIN;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fatal_q     <= 1'b0;
      fatal_src_q <= FATAL_NONE;
    end else if (!fatal_q && fatal_next != FATAL_NONE) begin
      fatal_q     <= 1'b1;
      fatal_src_q <= fatal_next;
    end
  end

  assign fatal_o     = fatal_q;
  assign fatal_src_o = fatal_src_q;

  // Error log: the picked event of a cycle is logged, the others are reported lost
  log_entry_t       log_q        [LOG_DEPTH];
  logic       [3:0] log_rd_q;
  logic       [3:0] log_wr_q;
  logic       [4:0] log_count_q;
  logic             log_pop;
  logic             log_overflow;
  logic      [31:0] lost_q;

  assign log_pop      = elog_pop_i && log_count_q != '0;
  assign log_overflow = log_push_q && log_count_q == 5'(LOG_DEPTH) && !log_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_rd_q    <= '0;
      log_wr_q    <= '0;
      log_count_q <= '0;
    end else begin
      if (log_push_q && !log_overflow) begin
        log_wr_q <= log_wr_q + 4'd1;
      end
      if (log_pop) begin
        log_rd_q <= log_rd_q + 4'd1;
      end
      log_count_q <= log_count_q + 5'(log_push_q && !log_overflow) - 5'(log_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (log_push_q && !log_overflow) begin
      log_q[log_wr_q] <= log_new_q;
    end
  end

  // Register the head of the log as it will be after this cycle
  // An entry written into an empty log is taken from the write data, because the array
  // holds it only after the edge.
  logic             log_push_ok;
  logic       [3:0] log_rd_next;
  logic       [4:0] log_count_next;
  log_entry_t       log_head;

  assign log_push_ok    = log_push_q && !log_overflow;
  assign log_rd_next    = log_rd_q + 4'(log_pop);
  assign log_count_next = log_count_q + 5'(log_push_ok) - 5'(log_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_head <= '0;
    end else if (log_count_next == '0) begin
      log_head <= '0;
    end else if (log_push_ok && log_rd_next == log_wr_q) begin
      log_head <= log_new_q;
    end else begin
      log_head <= log_q[log_rd_next];
    end
  end

  assign elog_count_o = log_count_q;
  assign elog_info_o  = {10'd0, log_head.kind, log_head.array_id, log_head.job_id};
  assign elog_index_o = log_head.index;

  // Report the events of the cycle that found no place in the log
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lost_q <= '0;
    else lost_q <= 32'(events_n_q) - 32'(log_push_q && !log_overflow);
  end

  assign elog_lost_o = lost_q;

  // Interrupt events
  // The fatal event leaves a cycle after the status it reports.
  logic fatal_irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fatal_irq_q <= 1'b0;
    else fatal_irq_q <= !fatal_q && fatal_next != FATAL_NONE;
  end

  always_comb begin
    irq_set_o                 = '0;
    irq_set_o[IRQ_ECC_CORR]   = any_corr_q;
    irq_set_o[IRQ_ECC_UNCORR] = any_uncorr_ecc_q;
    irq_set_o[IRQ_AXI_ERROR]  = any_axi_q;
    irq_set_o[IRQ_FATAL]      = fatal_irq_q;
    irq_set_o[IRQ_ELOG_OVF]   = log_overflow;
  end

`ifndef SYNTHESIS
  initial begin
    assert (COUNT_W >= 1 && COUNT_W <= 32)
    else $fatal(1, "stage counts must be 1 to 32 bits wide");
  end

  // Log pointers agree with the count
  a_log_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_count_q <= 5'(LOG_DEPTH));

  // The log takes an entry whenever there are events
  a_log_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_push_q == (events_n_q != '0));

  a_log_ptrs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (log_count_q == 5'(LOG_DEPTH)) || (4'(log_wr_q - log_rd_q) == log_count_q[3:0]));

  // The registered head is the oldest entry
  a_log_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    log_head == (log_count_q != '0 ? log_q[log_rd_q] : '0));

  // Fatal status is sticky
  a_fatal_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fatal_q |=> fatal_q && $stable(
      fatal_src_q
  ));

  // Stage counts only grow within a job, up to their largest value
  for (genvar s = 0; s < 3; s++) begin : g_count_check
    a_count_grows :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !clear_count_q[s] |-> corr_next[s] >= corr_q[s] && uncorr_next[s] >= uncorr_q[s]);
  end

  // Every source's events reach one stage's sums and job
  logic [CNT_W-1:0] corr_all;
  logic [CNT_W-1:0] uncorr_all;

  always_comb begin
    corr_all   = '0;
    uncorr_all = '0;
    for (int k = 0; k < N_ALL; k++) begin
      corr_all   = corr_all + CNT_W'(evt_q[k].corrected);
      uncorr_all = uncorr_all + CNT_W'(evt_q[k].uncorrected);
    end
  end

  a_corr_stages :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    corr_n[STAGE_LOAD] + corr_n[STAGE_RENDER] + corr_n[STAGE_WARP] == corr_all);

  a_uncorr_stages :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    uncorr_n[STAGE_LOAD] + uncorr_n[STAGE_RENDER] + uncorr_n[STAGE_WARP] == uncorr_all);

  for (genvar k = 0; k < N_ALL; k++) begin : g_stage_job_check
    a_stage_job :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      evt_stage[k] <= STAGE_WARP && pick[0][k].valid == (evt_q[k].corrected != '0 ||
      evt_q[k].uncorrected != '0));
  end

  // One abort per render job
  a_one_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_sent_q && !stage_clear_i[STAGE_RENDER] |-> !render_abort_o && !render_wdog_o);
`endif

endmodule
