// Job front end

module mvr_frontend #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Registers
    input  logic                                    enable_i,
    input  logic                                    soft_abort_i,
    input  mvr_pkg::axi_addr_t                      ring_base_i,
    input  logic               [              15:0] ring_size_i,
    input  logic               [              15:0] ring_head_i,
    input  logic                                    ring_reset_i,
    input  mvr_pkg::axi_addr_t                      rec_base_i,
    input  mvr_pkg::axi_addr_t                      win_base_i,
    input  mvr_pkg::axi_addr_t                      win_limit_i,
    input  logic               [               1:0] abort_policy_i,
    output logic               [              15:0] ring_tail_o,
    output logic                                    idle_o,
    output logic               [               3:0] stage_busy_o,
    output logic               [               3:0] stage_occupied_o,
    output logic                                    render_held_o,
    output logic               [               3:0] recq_count_o,
    output logic                                    record_written_o,
    output logic               [mvr_pkg::IRQ_W-1:0] irq_set_o,

    // Shared manager clients
    output axi_req_t desc_req_o,
    input  axi_rsp_t desc_rsp_i,
    output axi_req_t lut_req_o,
    input  axi_rsp_t lut_rsp_i,
    output axi_req_t rec_req_o,
    input  axi_rsp_t rec_rsp_i,
    input  logic     desc_accepted_i,
    input  logic     rec_presented_i,

    // Setup engine
    output logic                         setup_valid_o,
    input  logic                         setup_ready_i,
    output mvr_pkg::job_desc_t           setup_desc_o,
    output mvr_pkg::view_matrix_t        setup_matrix_o,
    output logic                  [31:0] setup_bp_size_o,
    input  logic                         setup_done_i,
    input  mvr_pkg::job_setup_t          setup_i,
    input  mvr_pkg::status_e             setup_status_i,

    // LUT writes to the lanes
    output logic                      lut_we_o,
    output mvr_pkg::lut_kind_e        lut_kind_o,
    output logic                      lut_bank_o,
    output logic               [11:0] lut_index_o,
    output logic               [63:0] lut_data_o,
    output logic                      lut_poison_o,
    output logic                      lut_active_bank_o,
    input  logic                      lut_uncorr_i,
    input  logic                      lut_uncorr_bank_i,

    // Render units
    output logic              render_start_o,
    output mvr_pkg::job_cfg_t render_cfg_o,
    input  logic              render_done_i,
    output logic              abort_req_o,
    input  logic              abort_done_i,

    // Warp
    output logic                     warp_valid_o,
    input  logic                     warp_ready_i,
    output mvr_pkg::job_cfg_t        warp_cfg_o,
    input  logic                     crc_valid_i,
    output logic                     crc_ready_o,
    input  logic              [31:0] crc_i,
    input  mvr_pkg::status_e         crc_status_i,

    // Error handling
    input  logic                       render_abort_i,
    input  logic                       render_wdog_i,
    output logic                [ 2:0] stage_clear_o,
    output mvr_pkg::job_id_t           load_job_o,
    output mvr_pkg::job_id_t           render_job_o,
    output mvr_pkg::job_id_t           warp_job_o,
    input  logic                [31:0] corr_count_i  [3],
    input  logic                [31:0] uncorr_count_i[3],
    input  logic                [ 1:0] render_stray_i,
    input  logic                       render_poison_i,
    output mvr_pkg::ecc_event_t        load_evt_o,
    output mvr_pkg::ecc_event_t        lut_evt_o,
    output mvr_pkg::ecc_event_t        desc_evt_o,
    output mvr_pkg::job_id_t           desc_job_o,
    output mvr_pkg::ecc_event_t        recq_evt_o,
    output mvr_pkg::job_id_t           recq_job_o
);

  import mvr_pkg::*;

  localparam int unsigned StageLoad = 0;
  localparam int unsigned StageRender = 1;
  localparam int unsigned StageWarp = 2;
  localparam int unsigned PostCheck = 0;
  localparam int unsigned PostLoad = 1;
  localparam int unsigned PostRender = 2;
  localparam int unsigned PostWarp = 3;
  localparam int unsigned NumPost = 4;
  localparam int unsigned EndW = 49;
  localparam int unsigned BeatCountW = 12;

  typedef logic [EndW-1:0] end_t;

  typedef enum logic [1:0] {
    LOAD_REQ,
    LOAD_WAIT,
    LOAD_READY,
    LOAD_DRAIN
  } load_state_e;

  typedef enum logic [1:0] {
    RENDER_RUN,
    RENDER_ABORT,
    RENDER_DONE
  } render_state_e;

  // Address range [lo, hi) against another
  function automatic logic overlaps(input axi_addr_t lo_a, input end_t hi_a, input axi_addr_t lo_b,
                                    input end_t hi_b);
    return end_t'(lo_a) < hi_b && end_t'(lo_b) < hi_a;
  endfunction

  // Ring fetch to check
  logic ring_valid;
  logic ring_ready;
  desc_words_t ring_words;
  logic [15:0] ring_slot;
  rec_idx_t ring_index;
  logic ring_error;
  logic ring_busy;
  logic alloc_valid;
  logic alloc_ready;
  logic [15:0] alloc_slot;
  rec_idx_t alloc_index;

  // Check to load
  logic pass_valid;
  logic pass_ready;
  job_cfg_t pass_cfg;
  rec_idx_t pass_index;
  end_t pass_bp_end;
  end_t pass_img_end;
  logic check_busy;
  logic check_working;

  // Record queue posts
  logic post_valid[NumPost];
  fe_done_t post[NumPost];

  // LUT DMA
  logic dma_req_valid;
  logic dma_req_ready;
  logic dma_abort;
  logic dma_done;
  logic dma_bank;
  logic dma_loaded;
  logic dma_error;
  logic dma_error_beat;
  logic [31:0] dma_errors;
  logic [1:0] set_valid;
  lut_set_t [1:0] set_tag;
  logic dma_busy;

  // Load stage
  logic load_valid_q;
  load_state_e load_state_q;
  job_cfg_t load_cfg_q;
  rec_idx_t load_index_q;
  end_t load_bp_end_q;
  end_t load_img_end_q;
  logic load_bank_q;
  logic load_loaded_q;
  logic load_error_q;
  logic [BeatCountW-1:0] lut_beat_q;
  axi_addr_t lut_beat_addr;
  logic [31:0] load_uncorr;

  // Render stage
  logic render_valid_q;
  render_state_e render_state_q;
  job_cfg_t render_cfg_q;
  rec_idx_t render_index_q;
  end_t render_bp_end_q;
  end_t render_img_end_q;
  logic render_loaded_q;
  logic render_error_q;
  logic render_poison_q;
  logic render_poisoned;
  logic [31:0] render_corr_q;
  logic [31:0] render_uncorr_q;
  status_e render_abort_status_q;
  logic render_start_q;
  logic lut_active_q;

  // Warp stage
  logic warp_valid_q;
  rec_idx_t warp_index_q;
  job_id_t warp_job_q;
  axi_addr_t warp_bp_base_q;
  end_t warp_bp_end_q;
  axi_addr_t warp_img_base_q;
  end_t warp_img_end_q;
  logic warp_loaded_q;
  logic warp_error_q;
  logic warp_poison_q;
  logic [31:0] warp_corr_q;
  logic [31:0] warp_uncorr_q;
  logic [15:0] warp_bp_width_q;
  logic [15:0] warp_bp_height_q;

  logic [2:0] stage_clear_q;
  ecc_event_t load_evt_q;
  logic load_post_q;
  fe_done_t load_post_data_q;
  logic render_post_q;
  fe_done_t render_post_data_q;
  logic warp_post_q;
  fe_done_t warp_post_data_q;

  logic load_post;
  logic load_leave;
  logic render_enter;
  logic render_event;
  status_e render_event_status;
  logic render_abort_end;
  logic warp_enter;
  logic warp_overlap;
  logic [31:0] warp_corr_total;
  logic [31:0] warp_uncorr_total;
  status_e warp_final;

  // Stage exits waiting for their counts, with what the counts are read against
  typedef struct packed {
    logic       load_post;
    logic       render_enter;
    logic       render_post;
    logic       warp_enter;
    logic       warp_post;
    logic       dma_error;
    logic       poison;
    logic       warp_error;
    status_e    crc_status;
    logic       render_clear;
  } exit_t;

  exit_t exit_now;
  exit_t exit_q[RAS_COUNT_LAG];
  exit_t exit_late;

  // Descriptor ring
  mvr_fe_ring #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_ring (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ring_reset_i (ring_reset_i),
      .enable_i     (enable_i),
      .ring_base_i  (ring_base_i),
      .ring_size_i  (ring_size_i),
      .ring_head_i  (ring_head_i),
      .check_free_i (!check_busy),
      .alloc_valid_o(alloc_valid),
      .alloc_ready_i(alloc_ready),
      .alloc_slot_o (alloc_slot),
      .alloc_index_i(alloc_index),
      .axi_req_o    (desc_req_o),
      .axi_rsp_i    (desc_rsp_i),
      .out_valid_o  (ring_valid),
      .out_ready_i  (ring_ready),
      .out_words_o  (ring_words),
      .out_slot_o   (ring_slot),
      .out_index_o  (ring_index),
      .out_error_o  (ring_error),
      .evt_o        (desc_evt_o),
      .evt_job_o    (desc_job_o),
      .busy_o       (ring_busy)
  );

  // Check stage
  mvr_fe_check #(
      .CFG(CFG)
  ) u_check (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .in_valid_i     (ring_valid),
      .in_ready_o     (ring_ready),
      .in_words_i     (ring_words),
      .in_slot_i      (ring_slot),
      .in_index_i     (ring_index),
      .in_error_i     (ring_error),
      .win_base_i     (win_base_i),
      .win_limit_i    (win_limit_i),
      .ring_base_i    (ring_base_i),
      .ring_size_i    (ring_size_i),
      .rec_base_i     (rec_base_i),
      .setup_valid_o  (setup_valid_o),
      .setup_ready_i  (setup_ready_i),
      .setup_desc_o   (setup_desc_o),
      .setup_matrix_o (setup_matrix_o),
      .setup_bp_size_o(setup_bp_size_o),
      .setup_done_i   (setup_done_i),
      .setup_i        (setup_i),
      .setup_status_i (setup_status_i),
      .pass_valid_o   (pass_valid),
      .pass_ready_i   (pass_ready),
      .pass_cfg_o     (pass_cfg),
      .pass_index_o   (pass_index),
      .pass_bp_end_o  (pass_bp_end),
      .pass_img_end_o (pass_img_end),
      .done_valid_o   (post_valid[PostCheck]),
      .done_o         (post[PostCheck]),
      .busy_o         (check_busy),
      .working_o      (check_working)
  );

  // LUT sets and DMA
  mvr_fe_lutdma #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_lutdma (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (dma_req_valid),
      .req_ready_o  (dma_req_ready),
      .req_base_i   (load_cfg_q.desc.lut_base),
      .req_set_i    (load_cfg_q.desc.lut_set),
      .req_reload_i (load_cfg_q.desc.reload),
      .active_bank_i(lut_active_q),
      .abort_i      (dma_abort),
      .uncorr_i     (lut_uncorr_i),
      .uncorr_bank_i(lut_uncorr_bank_i),
      .done_valid_o (dma_done),
      .done_bank_o  (dma_bank),
      .done_loaded_o(dma_loaded),
      .done_error_o (dma_error),
      .done_errors_o(dma_errors),
      .error_o      (dma_error_beat),
      .evt_o        (lut_evt_o),
      .axi_req_o    (lut_req_o),
      .axi_rsp_i    (lut_rsp_i),
      .lut_we_o     (lut_we_o),
      .lut_kind_o   (lut_kind_o),
      .lut_bank_o   (lut_bank_o),
      .lut_index_o  (lut_index_o),
      .lut_data_o   (lut_data_o),
      .lut_poison_o (lut_poison_o),
      .set_valid_o  (set_valid),
      .set_tag_o    (set_tag),
      .busy_o       (dma_busy)
  );

  // Load stage
  assign pass_ready = !load_valid_q;
  assign dma_req_valid = load_valid_q && load_state_q == LOAD_REQ;
  assign dma_abort = load_valid_q && load_state_q == LOAD_WAIT &&
      ((dma_error_beat && abort_policy_i[POLICY_ABORT_AXI]) ||
       (lut_evt_o.uncorrected != '0 && abort_policy_i[POLICY_ABORT_ECC]));

  // An aborted load stays until the DMA has taken its last beat, so that erroring beats
  // of the drain are counted for it and not for the next job
  assign load_post = load_valid_q && load_state_q == LOAD_DRAIN && !dma_busy;

  // Render may start when its stage is free and the warp reads none of its outputs
  assign warp_overlap = warp_valid_q && (overlaps(
      load_cfg_q.desc.bp_base, load_bp_end_q, warp_bp_base_q, warp_bp_end_q
  ) || overlaps(
      load_cfg_q.desc.bp_base, load_bp_end_q, warp_img_base_q, warp_img_end_q
  ) || overlaps(
      load_cfg_q.desc.img_base, load_img_end_q, warp_bp_base_q, warp_bp_end_q
  ) || overlaps(
      load_cfg_q.desc.img_base, load_img_end_q, warp_img_base_q, warp_img_end_q
  ));
  assign render_enter = load_valid_q && load_state_q == LOAD_READY && !render_valid_q &&
      !warp_overlap;
  assign load_leave = load_post || render_enter;

  // Address of the LUT beat now arriving
  assign lut_beat_addr = load_cfg_q.desc.lut_base + axi_addr_t'({lut_beat_q, 4'h0});

  // Add the erroring beat, which reaches the RAS a cycle later
  assign load_uncorr = add_saturating(uncorr_count_i[StageLoad], 32'(exit_late.dma_error));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_valid_q <= 1'b0;
      load_state_q <= LOAD_REQ;
      load_post_q  <= 1'b0;
      load_evt_q   <= '0;
      lut_beat_q   <= '0;
    end else begin
      load_post_q <= exit_late.load_post;
      load_evt_q  <= '0;
      if (dma_error_beat) begin
        load_evt_q.uncorrected <= ecc_count_t'(1);
        load_evt_q.array_id    <= ARR_AXI_SHARED;
        load_evt_q.index       <= lut_beat_addr[35:4];
      end

      // Count the beats of the load, dropped ones included. Bursts of one ID return in order.
      if (dma_req_valid && dma_req_ready) lut_beat_q <= '0;
      else if (lut_req_o.r_ready && lut_rsp_i.r_valid) lut_beat_q <= lut_beat_q + 1'b1;

      if (pass_valid && pass_ready) begin
        load_valid_q <= 1'b1;
        load_state_q <= LOAD_REQ;
      end else if (load_leave) begin
        load_valid_q <= 1'b0;
      end else if (dma_abort) begin
        load_state_q <= LOAD_DRAIN;
      end else if (load_valid_q) begin
        unique case (load_state_q)
          LOAD_REQ:  if (dma_req_ready) load_state_q <= LOAD_WAIT;
          LOAD_WAIT: if (dma_done) load_state_q <= LOAD_READY;
          default:   ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pass_valid && pass_ready) begin
      load_cfg_q     <= pass_cfg;
      load_index_q   <= pass_index;
      load_bp_end_q  <= pass_bp_end;
      load_img_end_q <= pass_img_end;
      load_loaded_q  <= 1'b0;
      load_error_q   <= 1'b0;
    end
    if (load_valid_q && load_state_q == LOAD_WAIT && dma_done) begin
      load_bank_q   <= dma_bank;
      load_loaded_q <= dma_loaded;
      load_error_q  <= dma_error || dma_errors != '0;
    end
    if (load_post) begin
      load_post_data_q        <= '0;
      load_post_data_q.index  <= load_index_q;
      load_post_data_q.job_id <= load_cfg_q.desc.job_id;
      load_post_data_q.status <= ST_ABORTED;
    end
    if (exit_late.load_post) begin
      load_post_data_q.corrected                <= corr_count_i[StageLoad];
      load_post_data_q.uncorrected              <= load_uncorr;
    end
  end

  // Delay the stage exits by the lag of the RAS counts
  // Each exit writes the fields that do not depend on the counts at once, and its counts,
  // poisoned flag and final status RAS_COUNT_LAG cycles later, when the counts hold the
  // exit cycle's events. The record is posted in the next cycle.
  always_comb begin
    exit_now              = '0;
    exit_now.load_post    = load_post;
    exit_now.render_enter = render_enter;
    exit_now.render_post  = render_abort_end;
    exit_now.warp_enter   = warp_enter;
    exit_now.warp_post    = warp_valid_q && crc_valid_i;
    exit_now.dma_error    = dma_error_beat;
    exit_now.poison       = render_poison_i;
    exit_now.warp_error   = warp_error_q;
    exit_now.crc_status   = crc_status_i;
    exit_now.render_clear = stage_clear_q[StageRender];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 0; stage < RAS_COUNT_LAG; stage++) exit_q[stage] <= '0;
    end else begin
      exit_q[0] <= exit_now;
      for (int stage = 1; stage < RAS_COUNT_LAG; stage++) exit_q[stage] <= exit_q[stage-1];
    end
  end

  assign exit_late = exit_q[RAS_COUNT_LAG-1];

  // Mark the record poisoned when the compositor used poisoned data
  // The compositor's events travel with the stage clear as the RAS events do, so the flag
  // read at a delayed render exit holds exactly the job's events up to its exit cycle.
  assign render_poisoned = (!exit_late.render_clear && render_poison_q) || exit_late.poison;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) render_poison_q <= 1'b0;
    else render_poison_q <= render_poisoned;
  end

  // Render stage
  always_comb begin
    render_event = 1'b0;
    render_event_status = ST_ABORTED;
    if (render_valid_q) begin
      if (render_wdog_i) begin
        render_event        = 1'b1;
        render_event_status = ST_WATCHDOG;
      end else if (soft_abort_i || render_abort_i) begin
        render_event = 1'b1;
      end
    end
  end

  // An abort while running waits for the render units; otherwise the job leaves at once
  // The units hold an abort until all report done, so a last response that arrives during
  // the abort must not end the job.
  assign render_abort_end = render_valid_q && (
      (render_state_q == RENDER_RUN && render_event && render_done_i) ||
      (render_state_q == RENDER_ABORT && abort_done_i) ||
      (render_state_q == RENDER_DONE && render_event && !warp_enter));
  assign warp_enter = render_valid_q && render_state_q == RENDER_DONE && warp_ready_i &&
      !warp_valid_q && !render_event;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      render_valid_q <= 1'b0;
      render_state_q <= RENDER_RUN;
      render_start_q <= 1'b0;
      render_post_q  <= 1'b0;
      lut_active_q   <= 1'b0;
    end else begin
      render_start_q <= render_enter;
      render_post_q  <= exit_late.render_post;
      if (render_enter) begin
        render_valid_q <= 1'b1;
        render_state_q <= RENDER_RUN;
        lut_active_q   <= load_bank_q;
      end else if (render_abort_end || warp_enter) begin
        render_valid_q <= 1'b0;
      end else if (render_valid_q) begin
        unique case (render_state_q)
          RENDER_RUN: begin
            if (render_event) render_state_q <= RENDER_ABORT;
            else if (render_done_i) render_state_q <= RENDER_DONE;
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (render_enter) begin
      render_cfg_q     <= load_cfg_q;
      render_index_q   <= load_index_q;
      render_bp_end_q  <= load_bp_end_q;
      render_img_end_q <= load_img_end_q;
      render_loaded_q  <= load_loaded_q;
      render_error_q   <= load_error_q;
    end
    if (exit_late.render_enter) begin
      render_corr_q   <= corr_count_i[StageLoad];
      render_uncorr_q <= uncorr_count_i[StageLoad];
    end
    if (render_event && render_state_q != RENDER_ABORT)
      render_abort_status_q <= render_event_status;
    if (render_abort_end) begin
      render_post_data_q <= '0;
      render_post_data_q.index <= render_index_q;
      render_post_data_q.job_id <= render_cfg_q.desc.job_id;
      render_post_data_q.status  <= render_state_q == RENDER_ABORT ? render_abort_status_q :
                                                                     render_event_status;
      render_post_data_q.flags[REC_FLAG_LUT_LOADED] <= render_loaded_q;
    end
    if (exit_late.render_post) begin
      render_post_data_q.flags[REC_FLAG_POISONED] <= render_poisoned;
      render_post_data_q.corrected <= add_saturating(render_corr_q, corr_count_i[StageRender]);
      render_post_data_q.uncorrected <= add_saturating(
          render_uncorr_q, uncorr_count_i[StageRender]
      );
    end
  end

  // Warp stage
  assign warp_corr_total = add_saturating(warp_corr_q, corr_count_i[StageWarp]);
  assign warp_uncorr_total = add_saturating(warp_uncorr_q, uncorr_count_i[StageWarp]);
  always_comb begin
    if (exit_late.warp_error || warp_uncorr_total != '0) warp_final = ST_ERROR;
    else warp_final = exit_late.crc_status;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      warp_valid_q  <= 1'b0;
      warp_post_q   <= 1'b0;
      stage_clear_q <= '0;
    end else begin
      warp_post_q   <= exit_late.warp_post;
      stage_clear_q <= {warp_enter, render_enter, pass_valid && pass_ready};
      if (warp_enter) warp_valid_q <= 1'b1;
      else if (crc_valid_i) warp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (warp_enter) begin
      warp_index_q     <= render_index_q;
      warp_job_q       <= render_cfg_q.desc.job_id;
      warp_bp_base_q   <= render_cfg_q.desc.bp_base;
      warp_bp_end_q    <= render_bp_end_q;
      warp_img_base_q  <= render_cfg_q.desc.img_base;
      warp_img_end_q   <= render_img_end_q;
      warp_loaded_q    <= render_loaded_q;
      warp_error_q     <= render_error_q;
      warp_bp_width_q  <= 16'(render_cfg_q.setup.bp_width);
      warp_bp_height_q <= 16'(render_cfg_q.setup.bp_height);
    end
    if (exit_late.warp_enter) begin
      warp_poison_q <= render_poisoned;
      warp_corr_q   <= add_saturating(render_corr_q, corr_count_i[StageRender]);
      warp_uncorr_q <= add_saturating(render_uncorr_q, uncorr_count_i[StageRender]);
    end
    if (warp_valid_q && crc_valid_i) begin
      warp_post_data_q                            <= '0;
      warp_post_data_q.index                      <= warp_index_q;
      warp_post_data_q.job_id                     <= warp_job_q;
      warp_post_data_q.flags[REC_FLAG_LUT_LOADED] <= warp_loaded_q;
      warp_post_data_q.crc                        <= crc_i;
      warp_post_data_q.bp_width                   <= warp_bp_width_q;
      warp_post_data_q.bp_height                  <= warp_bp_height_q;
    end
    if (exit_late.warp_post) begin
      warp_post_data_q.status                   <= warp_final;
      warp_post_data_q.flags[REC_FLAG_POISONED] <= warp_poison_q;
      warp_post_data_q.corrected                <= warp_corr_total;
      warp_post_data_q.uncorrected              <= warp_uncorr_total;
    end
  end

  assign post_valid[PostLoad]   = load_post_q;
  assign post[PostLoad]         = load_post_data_q;
  assign post_valid[PostRender] = render_post_q;
  assign post[PostRender]       = render_post_data_q;
  assign post_valid[PostWarp]   = warp_post_q;
  assign post[PostWarp]         = warp_post_data_q;

  // Record queue
  mvr_fe_recq #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .NUM_POST (NumPost)
  ) u_recq (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ring_reset_i    (ring_reset_i),
      .rec_base_i      (rec_base_i),
      .ring_size_i     (ring_size_i),
      .alloc_valid_i   (alloc_valid),
      .alloc_ready_o   (alloc_ready),
      .alloc_slot_i    (alloc_slot),
      .alloc_index_o   (alloc_index),
      .desc_accepted_i (desc_accepted_i),
      .rec_presented_i (rec_presented_i),
      .post_valid_i    (post_valid),
      .post_i          (post),
      .axi_req_o       (rec_req_o),
      .axi_rsp_i       (rec_rsp_i),
      .tail_o          (ring_tail_o),
      .count_o         (recq_count_o),
      .record_written_o(record_written_o),
      .irq_set_o       (irq_set_o),
      .ecc_evt_o       (recq_evt_o),
      .ecc_job_o       (recq_job_o)
  );

  // Outputs
  assign render_start_o = render_start_q;
  assign render_cfg_o = render_cfg_q;
  assign abort_req_o = render_valid_q && render_state_q == RENDER_ABORT;
  assign lut_active_bank_o = lut_active_q;

  assign warp_valid_o = render_valid_q && render_state_q == RENDER_DONE && !warp_valid_q &&
      !render_event;
  assign warp_cfg_o = render_cfg_q;
  assign crc_ready_o = warp_valid_q;

  assign stage_clear_o = stage_clear_q;
  assign load_job_o = load_cfg_q.desc.job_id;
  assign render_job_o = render_cfg_q.desc.job_id;
  assign warp_job_o = warp_job_q;
  assign load_evt_o = load_evt_q;

  // Stages holding a job, read in STATUS
  assign stage_occupied_o = {warp_valid_q, render_valid_q, load_valid_q, ring_busy || check_busy};

  // Stages with work in progress, counted by the stage watchdogs
  // A checked job that waits for the load stage, and a loaded job that waits for the render
  // stage or for an overlapping warp, are left out. The render bit covers the whole stay,
  // because the RAS also applies the abort policy with it.
  assign stage_busy_o = {
    warp_valid_q,
    render_valid_q,
    load_valid_q && load_state_q != LOAD_READY,
    ring_busy || check_working
  };

  // Finished render waiting for the warp stage, which the drain and strip watchdogs skip
  assign render_held_o = render_valid_q && render_state_q == RENDER_DONE;

  assign idle_o = !ring_busy && !check_busy && !load_valid_q && !render_valid_q &&
      !warp_valid_q && recq_count_o == '0;

  // Set tags, DMA state and the beat address outside the log index are not needed here.
  // Stray beats count only through the RAS events, and the testbench watches them here at the
  // render exit.
  logic unused;
  assign unused = ^{set_valid, set_tag, dma_busy, lut_beat_addr[39:36], lut_beat_addr[3:0],
                    render_stray_i};

`ifndef SYNTHESIS
  // At most one job per stage
  assert property (@(posedge clk_i) disable iff (!rst_ni) render_enter |-> !render_valid_q)
  else $error("render stage entered while occupied");

  assert property (@(posedge clk_i) disable iff (!rst_ni) warp_enter |-> !warp_valid_q)
  else $error("warp stage entered while occupied");

  // An exit's record fields are complete before the same kind of exit comes again
  for (genvar stage = 0; stage < RAS_COUNT_LAG; stage++) begin : g_exit_apart
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(exit_q[stage].load_post && load_post) && !(exit_q[stage].render_post && render_abort_end) &&
        !(exit_q[stage].warp_post && warp_valid_q && crc_valid_i) &&
        !(exit_q[stage].render_enter && render_enter) && !(exit_q[stage].warp_enter && warp_enter))
    else $error("stage exit within the lag of the RAS counts of the one before");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_valid && pass_ready |-> !load_valid_q)
  else $error("load stage entered while occupied");

  // New LUT reads only for the live job in the load stage, which passed its checks
  assert property (@(posedge clk_i) disable iff (!rst_ni) lut_req_o.ar_valid && !$past(
      lut_req_o.ar_valid && !lut_rsp_i.ar_ready
  ) |-> load_valid_q && load_state_q == LOAD_WAIT && !dma_abort)
  else $error("LUT read without a live load job");

  // Render configuration held while the job renders
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      render_valid_q && !render_enter |=> $stable(
      render_cfg_o
  ))
  else $error("render configuration changed during the job");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      render_start_o |-> render_valid_q && render_state_q == RENDER_RUN)
  else $error("render start without a job");

  // Warp hand-over held until accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      warp_valid_o && !warp_ready_i && !render_event |=> warp_valid_o && $stable(
      warp_cfg_o
  ))
  else $error("warp hand-over dropped or changed");

  // Work in progress only in a stage that holds a job
  assert property (@(posedge clk_i) disable iff (!rst_ni) (stage_busy_o & ~stage_occupied_o) == '0)
  else $error("stage work in progress without a job");

  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_done_i |-> abort_req_o)
  else $error("abort done without a request");

  assert property (@(posedge clk_i) disable iff (!rst_ni) crc_valid_i |-> warp_valid_q)
  else $error("CRC result without a job in the warp stage");

  // Each job posts its final values exactly once, from one stage
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(render_abort_end && warp_enter))
  else $error("render job both aborted and handed on");

  // Records follow acceptance order: count allocations and writes
  logic [31:0] accepted_q;
  logic [31:0] written_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      written_q  <= '0;
    end else begin
      if (alloc_valid && alloc_ready) accepted_q <= accepted_q + 1;
      if (record_written_o) written_q <= written_q + 1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) written_q <= accepted_q)
  else $error("more records than accepted descriptors");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_req_o.aw_valid |-> rec_req_o.aw.addr == rec_base_i + {19'h0, ring_tail_o, 5'h00})
  else $error("record written out of ring order");
`endif

endmodule
