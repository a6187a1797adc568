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

  // Count this cycle's events per stage
  logic [CNT_W-1:0] corr_n            [4];
  logic [CNT_W-1:0] uncorr_n          [4];
  logic [CNT_W-1:0] events_n;
  logic             any_corr;
  logic             any_uncorr_ecc;
  logic             any_axi;
  logic             render_uncorr_ecc;
  logic             render_axi;

  always_comb begin
    for (int s = 0; s < 4; s++) begin
      corr_n[s]   = '0;
      uncorr_n[s] = '0;
    end
    events_n          = '0;
    any_corr          = 1'b0;
    any_uncorr_ecc    = 1'b0;
    any_axi           = 1'b0;
    render_uncorr_ecc = 1'b0;
    render_axi        = 1'b0;
    for (int k = 0; k < N_ALL; k++) begin
      corr_n[evt_stage[k]] = corr_n[evt_stage[k]] + CNT_W'(evt[k].corrected);
      uncorr_n[evt_stage[k]] = uncorr_n[evt_stage[k]] + CNT_W'(evt[k].uncorrected);
      events_n = events_n + CNT_W'(evt[k].corrected) + CNT_W'(evt[k].uncorrected);
      if (evt[k].corrected != '0) any_corr = 1'b1;
      if (evt[k].uncorrected != '0) begin
        if (is_axi(evt[k].array_id)) begin
          any_axi = 1'b1;
          render_axi = render_axi || evt_stage[k] == STAGE_RENDER;
        end else begin
          any_uncorr_ecc = 1'b1;
          render_uncorr_ecc = render_uncorr_ecc || evt_stage[k] == STAGE_RENDER;
        end
      end
    end
    for (int k = 0; k < N_LOG; k++) begin
      events_n = events_n + CNT_W'(log_evt_i[k].corrected) + CNT_W'(log_evt_i[k].uncorrected);
      if (log_evt_i[k].corrected != '0) any_corr = 1'b1;
      if (log_evt_i[k].uncorrected != '0) begin
        if (is_axi(log_evt_i[k].array_id)) any_axi = 1'b1;
        else any_uncorr_ecc = 1'b1;
      end
    end
  end

  // Per-stage counters, cleared when a job enters the stage
  // The outputs include this cycle's events, so that a job leaving its stage takes the
  // events of its last cycle with it. The counts stop at their largest value.
  localparam int unsigned SUM_W = (COUNT_W > CNT_W ? COUNT_W : CNT_W) + 1;

  logic [COUNT_W-1:0] corr_q     [3];
  logic [COUNT_W-1:0] uncorr_q   [3];
  logic [COUNT_W-1:0] corr_next  [3];
  logic [COUNT_W-1:0] uncorr_next[3];
  logic [  SUM_W-1:0] corr_sum   [3];
  logic [  SUM_W-1:0] uncorr_sum [3];

  always_comb begin
    for (int s = 0; s < 3; s++) begin
      corr_sum[s] = SUM_W'(stage_clear_i[s] ? '0 : corr_q[s]) + SUM_W'(corr_n[s]);
      uncorr_sum[s] = SUM_W'(stage_clear_i[s] ? '0 : uncorr_q[s]) + SUM_W'(uncorr_n[s]);
      corr_next[s] = corr_sum[s][SUM_W-1:COUNT_W] != '0 ? '1 : corr_sum[s][COUNT_W-1:0];
      uncorr_next[s] = uncorr_sum[s][SUM_W-1:COUNT_W] != '0 ? '1 : uncorr_sum[s][COUNT_W-1:0];
      corr_count_o[s] = 32'(corr_next[s]);
      uncorr_count_o[s] = 32'(uncorr_next[s]);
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

  // Error log: the first event of a cycle is logged, the others are reported lost
  log_entry_t       log_q        [LOG_DEPTH];
  logic       [3:0] log_rd_q;
  logic       [3:0] log_wr_q;
  logic       [4:0] log_count_q;
  logic             log_push;
  logic             log_pop;
  logic             log_overflow;
  log_entry_t       log_new;

  always_comb begin
    log_push = 1'b0;
    log_new  = '0;
    // Log the lowest array of the cycle, the lowest source on a tie
    for (int k = 0; k < N_ALL; k++) begin
      if ((evt[k].corrected != '0 || evt[k].uncorrected != '0) &&
          (!log_push || evt[k].array_id < log_new.array_id)) begin
        log_push         = 1'b1;
        log_new.array_id = evt[k].array_id;
        log_new.index    = evt[k].index;
        log_new.kind     = evt[k].uncorrected != '0 ? (is_axi(evt[k].array_id) ? 2'd3 : 2'd2) :
            2'd1;
        unique case (evt_stage[k])
          STAGE_LOAD:   log_new.job_id = load_job_i;
          STAGE_RENDER: log_new.job_id = render_job_i;
          default:      log_new.job_id = warp_job_i;
        endcase
      end
    end
    for (int k = 0; k < N_LOG; k++) begin
      if ((log_evt_i[k].corrected != '0 || log_evt_i[k].uncorrected != '0) &&
          (!log_push || log_evt_i[k].array_id < log_new.array_id)) begin
        log_push = 1'b1;
        log_new.array_id = log_evt_i[k].array_id;
        log_new.index = log_evt_i[k].index;
        log_new.kind = log_evt_i[k].uncorrected != '0 ?
            (is_axi(log_evt_i[k].array_id) ? 2'd3 : 2'd2) : 2'd1;
        log_new.job_id = log_job_i[k];
      end
    end
  end

  assign log_pop      = elog_pop_i && log_count_q != '0;
  assign log_overflow = log_push && log_count_q == 5'(LOG_DEPTH) && !log_pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      log_rd_q    <= '0;
      log_wr_q    <= '0;
      log_count_q <= '0;
    end else begin
      if (log_push && !log_overflow) begin
        log_wr_q <= log_wr_q + 4'd1;
      end
      if (log_pop) begin
        log_rd_q <= log_rd_q + 4'd1;
      end
      log_count_q <= log_count_q + 5'(log_push && !log_overflow) - 5'(log_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (log_push && !log_overflow) begin
      log_q[log_wr_q] <= log_new;
    end
  end

  log_entry_t log_head;
  assign log_head     = log_count_q != '0 ? log_q[log_rd_q] : '0;
  assign elog_count_o = log_count_q;
  assign elog_info_o  = {10'd0, log_head.kind, log_head.array_id, log_head.job_id};
  assign elog_index_o = log_head.index;

  // Report the events of this cycle that found no place in the log
  assign elog_lost_o  = 32'(events_n) - 32'(log_push && !log_overflow);

  // Interrupt events
  always_comb begin
    irq_set_o                 = '0;
    irq_set_o[IRQ_ECC_CORR]   = any_corr;
    irq_set_o[IRQ_ECC_UNCORR] = any_uncorr_ecc;
    irq_set_o[IRQ_AXI_ERROR]  = any_axi;
    irq_set_o[IRQ_FATAL]      = !fatal_q && fatal_next != FATAL_NONE;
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) log_push == (events_n != '0));

  a_log_ptrs :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (log_count_q == 5'(LOG_DEPTH)) || (4'(log_wr_q - log_rd_q) == log_count_q[3:0]));

  // Fatal status is sticky
  a_fatal_sticky :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fatal_q |=> fatal_q && $stable(
      fatal_src_q
  ));

  // Stage counts only grow within a job, up to their largest value
  for (genvar s = 0; s < 3; s++) begin : g_count_check
    a_count_grows :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stage_clear_i[s] |-> corr_next[s] >= corr_q[s] && uncorr_next[s] >= uncorr_q[s]);
  end

  // One abort per render job
  a_one_abort :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    abort_sent_q && !stage_clear_i[STAGE_RENDER] |-> !render_abort_o && !render_wdog_o);
`endif

endmodule
