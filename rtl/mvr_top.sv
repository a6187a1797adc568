// Mildura-VR top level

module mvr_top #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    parameter type apb_req_t = mvr_pkg::apb_req_t,
    parameter type apb_rsp_t = mvr_pkg::apb_rsp_t,
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    output axi_req_t vox0_req_o,
    input  axi_rsp_t vox0_rsp_i,
    output axi_req_t vox1_req_o,
    input  axi_rsp_t vox1_rsp_i,
    output axi_req_t shr_req_o,
    input  axi_rsp_t shr_rsp_i,
    output logic     irq_o
);

  import mvr_pkg::*;

  localparam int unsigned NPIPE = CFG.npipe;
  localparam int unsigned LANES = CFG.npipe + 2;
  localparam int unsigned N_SHARED = 8;
  localparam int unsigned N_RENDER_EVT = 7 + 2 * NPIPE + 4 * NPIPE + 2 * NPIPE + 7;
  localparam int unsigned N_WARP_EVT = 1 + WP_EVT_N;
  localparam int unsigned N_LOG_EVT = 2;
  localparam int unsigned BP_RESPONSES = 8;

  // Shared manager client numbers, equal to their AXI IDs
  localparam int unsigned CL_DESC = 0;
  localparam int unsigned CL_LUT = 1;
  localparam int unsigned CL_BP = 2;
  localparam int unsigned CL_PARTIAL = 3;
  localparam int unsigned CL_TILE = 4;
  localparam int unsigned CL_CRC = 5;
  localparam int unsigned CL_IMAGE = 6;
  localparam int unsigned CL_RECORD = 7;

  // ---------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------

  logic                  enable;
  logic                  soft_abort;
  axi_addr_t             ring_base;
  logic      [     15:0] ring_size;
  logic      [     15:0] ring_head;
  logic                  ring_reset;
  axi_addr_t             rec_base;
  axi_addr_t             win_base;
  axi_addr_t             win_limit;
  logic      [      1:0] abort_policy;
  logic      [     31:0] wdog_limit;
  logic      [     31:0] rsp_timeout;
  logic      [     15:0] scrub_ival;
  logic      [     15:0] ring_tail;
  logic                  fe_idle;
  logic      [      3:0] stage_busy;
  logic      [      3:0] stage_occupied;
  logic                  render_held;
  logic      [      3:0] recq_count;
  logic                  record_written;
  logic      [IRQ_W-1:0] fe_irq_set;
  logic      [IRQ_W-1:0] ras_irq_set;
  logic      [      4:0] elog_count;
  logic      [     31:0] elog_info;
  logic      [     31:0] elog_index;
  logic                  elog_pop;
  logic      [     31:0] elog_lost;
  logic                  strip_stopped;
  logic                  fatal;
  fatal_e                fatal_src;

  mvr_regs #(
      .CFG      (CFG),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_regs (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .apb_req_i       (apb_req_i),
      .apb_rsp_o       (apb_rsp_o),
      .enable_o        (enable),
      .soft_abort_o    (soft_abort),
      .ring_base_o     (ring_base),
      .ring_size_o     (ring_size),
      .ring_head_o     (ring_head),
      .ring_reset_o    (ring_reset),
      .rec_base_o      (rec_base),
      .win_base_o      (win_base),
      .win_limit_o     (win_limit),
      .abort_policy_o  (abort_policy),
      .wdog_limit_o    (wdog_limit),
      .rsp_timeout_o   (rsp_timeout),
      .scrub_ival_o    (scrub_ival),
      .ring_tail_i     (ring_tail),
      .idle_i          (fe_idle),
      .stage_busy_i    (stage_occupied),
      .recq_count_i    (recq_count),
      .fatal_i         (fatal),
      .fatal_src_i     (fatal_src),
      .record_written_i(record_written),
      .irq_set_i       (fe_irq_set | ras_irq_set),
      .elog_count_i    (elog_count),
      .elog_info_i     (elog_info),
      .elog_index_i    (elog_index),
      .elog_pop_o      (elog_pop),
      .elog_lost_i     (elog_lost),
      .strip_stopped_i (strip_stopped),
      .irq_o           (irq_o)
  );

  // ---------------------------------------------------------------------
  // Job front end
  // ---------------------------------------------------------------------

  axi_req_t            client_req           [N_SHARED];
  axi_rsp_t            client_rsp           [N_SHARED];
  logic [N_SHARED-1:0] shr_ar_accepted;
  logic [N_SHARED-1:0] shr_aw_presented;

  logic                setup_valid;
  logic                setup_ready;
  job_desc_t           setup_desc;
  view_matrix_t        setup_matrix;
  logic         [31:0] setup_bp_size;
  logic                setup_done;
  job_setup_t          setup_result;
  status_e             setup_status;

  logic                lut_we;
  lut_kind_e           lut_kind;
  logic                lut_bank;
  logic         [11:0] lut_index;
  logic         [63:0] lut_data;
  logic                lut_poison;
  logic                lut_active_bank;
  logic                classify_uncorr;
  logic                classify_uncorr_bank;
  logic                illum_uncorr;
  logic                illum_uncorr_bank;

  logic                render_start;
  job_cfg_t            render_cfg;
  logic                render_done;
  logic                abort_req;
  logic                abort_done;

  logic                warp_valid;
  logic                warp_ready;
  job_cfg_t            warp_cfg;
  logic                crc_valid;
  logic                crc_ready;
  logic         [31:0] crc_value;
  status_e             crc_status;

  logic                render_abort;
  logic                render_wdog;
  logic         [ 2:0] stage_clear;
  job_id_t             load_job;
  job_id_t             render_job;
  job_id_t             warp_job;
  logic         [31:0] corr_count           [       3];
  logic         [31:0] uncorr_count         [       3];
  logic         [ 1:0] vf_stray;
  logic                poison_used;
  ecc_event_t          load_evt;
  ecc_event_t          lut_evt;
  ecc_event_t          desc_evt;
  job_id_t             desc_job;
  ecc_event_t          recq_evt;
  job_id_t             recq_job;

  mvr_frontend #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_frontend (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .enable_i         (enable && !fatal),
      .soft_abort_i     (soft_abort),
      .ring_base_i      (ring_base),
      .ring_size_i      (ring_size),
      .ring_head_i      (ring_head),
      .ring_reset_i     (ring_reset),
      .rec_base_i       (rec_base),
      .win_base_i       (win_base),
      .win_limit_i      (win_limit),
      .abort_policy_i   (abort_policy),
      .ring_tail_o      (ring_tail),
      .idle_o           (fe_idle),
      .stage_busy_o     (stage_busy),
      .stage_occupied_o (stage_occupied),
      .render_held_o    (render_held),
      .recq_count_o     (recq_count),
      .record_written_o (record_written),
      .irq_set_o        (fe_irq_set),
      .desc_req_o       (client_req[CL_DESC]),
      .desc_rsp_i       (client_rsp[CL_DESC]),
      .lut_req_o        (client_req[CL_LUT]),
      .lut_rsp_i        (client_rsp[CL_LUT]),
      .rec_req_o        (client_req[CL_RECORD]),
      .rec_rsp_i        (client_rsp[CL_RECORD]),
      .desc_accepted_i  (shr_ar_accepted[CL_DESC]),
      .rec_presented_i  (shr_aw_presented[CL_RECORD]),
      .setup_valid_o    (setup_valid),
      .setup_ready_i    (setup_ready),
      .setup_desc_o     (setup_desc),
      .setup_matrix_o   (setup_matrix),
      .setup_bp_size_o  (setup_bp_size),
      .setup_done_i     (setup_done),
      .setup_i          (setup_result),
      .setup_status_i   (setup_status),
      .lut_we_o         (lut_we),
      .lut_kind_o       (lut_kind),
      .lut_bank_o       (lut_bank),
      .lut_index_o      (lut_index),
      .lut_data_o       (lut_data),
      .lut_poison_o     (lut_poison),
      .lut_active_bank_o(lut_active_bank),
      .lut_uncorr_i     (classify_uncorr || illum_uncorr),
      .lut_uncorr_bank_i(classify_uncorr ? classify_uncorr_bank : illum_uncorr_bank),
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
      .crc_i            (crc_value),
      .crc_status_i     (crc_status),
      .render_abort_i   (render_abort),
      .render_wdog_i    (render_wdog),
      .stage_clear_o    (stage_clear),
      .load_job_o       (load_job),
      .render_job_o     (render_job),
      .warp_job_o       (warp_job),
      .corr_count_i     (corr_count),
      .uncorr_count_i   (uncorr_count),
      .render_stray_i   (vf_stray),
      .render_poison_i  (poison_used),
      .load_evt_o       (load_evt),
      .lut_evt_o        (lut_evt),
      .desc_evt_o       (desc_evt),
      .desc_job_o       (desc_job),
      .recq_evt_o       (recq_evt),
      .recq_job_o       (recq_job)
  );

  // Base-plane height limit for the fit check: buffer size over pitch
  logic        limit_pending_q;
  logic        limit_ready_q;
  logic        limit_start;
  logic        limit_busy;
  logic        limit_done;
  logic [31:0] limit_rows;
  logic [31:0] limit_rows_q;
  logic [31:0] limit_remainder;

  assign limit_start = setup_valid && !limit_pending_q && !limit_ready_q;

  mvr_div #(
      .N_W(32),
      .D_W(32),
      .Q_W(32)
  ) u_bp_limit (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (limit_start),
      .dividend_i (setup_bp_size),
      .divisor_i  (setup_desc.bp_pitch),
      .busy_o     (limit_busy),
      .done_o     (limit_done),
      .quotient_o (limit_rows),
      .remainder_o(limit_remainder)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_pending_q <= 1'b0;
      limit_ready_q   <= 1'b0;
    end else begin
      if (limit_start) begin
        limit_pending_q <= 1'b1;
      end else if (limit_done) begin
        limit_pending_q <= 1'b0;
        limit_ready_q   <= 1'b1;
      end
      if (limit_ready_q && setup_valid && setup_ready) begin
        limit_ready_q <= 1'b0;
      end
    end
  end

  // A zero pitch gives an all-ones quotient, and the fit check then fails on the width
  always_ff @(posedge clk_i) begin
    if (limit_done) begin
      limit_rows_q <= limit_rows;
    end
  end

  logic unused_limit;
  assign unused_limit = limit_busy ^ (^limit_remainder);

  // ---------------------------------------------------------------------
  // Traversal sequencer
  // ---------------------------------------------------------------------

  logic         tr_setup_ready;
  logic         tr_abort_done;
  logic         tr_busy;
  logic         vf_blk_valid;
  logic         vf_blk_ready;
  block_cmd_t   vf_blk;
  logic         sb_blk_valid;
  logic         sb_blk_ready;
  block_cmd_t   sb_blk;
  logic         pc_valid;
  logic         pc_ready;
  plane_const_t pc;
  logic         abort_pulse;

  assign setup_ready = tr_setup_ready && limit_ready_q;

  mvr_traverse #(
      .CFG(CFG)
  ) u_traverse (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .setup_valid_i   (setup_valid && limit_ready_q),
      .setup_ready_o   (tr_setup_ready),
      .setup_desc_i    (setup_desc),
      .setup_matrix_i  (setup_matrix),
      .setup_bp_w_max_i({3'd0, setup_desc.bp_pitch[31:3]}),
      .setup_bp_h_max_i(limit_rows_q),
      .setup_done_o    (setup_done),
      .setup_o         (setup_result),
      .setup_status_o  (setup_status),
      .job_cfg_i       (render_cfg),
      .render_start_i  (render_start),
      .abort_i         (abort_pulse),
      .abort_done_o    (tr_abort_done),
      .busy_o          (tr_busy),
      .vf_blk_valid_o  (vf_blk_valid),
      .vf_blk_ready_i  (vf_blk_ready),
      .vf_blk_o        (vf_blk),
      .sb_blk_valid_o  (sb_blk_valid),
      .sb_blk_ready_i  (sb_blk_ready),
      .sb_blk_o        (sb_blk),
      .pc_valid_o      (pc_valid),
      .pc_ready_i      (pc_ready),
      .pc_o            (pc)
  );

  // ---------------------------------------------------------------------
  // Voxel fetch
  // ---------------------------------------------------------------------

  logic               brick_valid;
  logic               brick_ready;
  fetch_brick_t       brick;
  logic               vf_abort_done;
  logic               vf_idle;
  logic         [1:0] vf_fatal;
  ecc_event_t   [1:0] vf_axi_err;
  ecc_event_t   [1:0] vf_rob_ecc;
  ecc_event_t         vf_map_ecc;
  axi_req_t           vox0_req;
  axi_req_t           vox1_req;
  logic               opq_query_valid;
  bp_coord_t          opq_query_v;
  logic [STRIP_SEQ_W-1:0] opq_query_seq;
  logic               opq_rsp_valid;
  logic [CFG.strip_w-1:0] opq_rsp_rays;
  logic               opq_strip_done;
  logic [STRIP_SEQ_W-1:0] opq_strip_done_seq;
  logic               drop_query_valid;
  logic               drop_query_refresh;
  logic               opq_query_ready;
  bp_coord_t          drop_query_v;
  logic [STRIP_SEQ_W-1:0] drop_query_seq;
  logic               drop_query_ready;
  logic               drop_rsp_valid;
  logic               hold_yield;

  mvr_vfetch #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_vfetch (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_cfg_i    (render_cfg),
      .cmd_valid_i  (vf_blk_valid),
      .cmd_ready_o  (vf_blk_ready),
      .cmd_i        (vf_blk),
      .sb_take_i    (sb_blk_valid && sb_blk_ready),
      .hold_yield_i (hold_yield),
      .opq_query_valid_o(opq_query_valid),
      .opq_query_ready_i(opq_query_ready),
      .opq_query_v_o(opq_query_v),
      .opq_query_seq_o(opq_query_seq),
      .opq_rsp_valid_i(opq_rsp_valid),
      .opq_rsp_rays_i(opq_rsp_rays),
      .opq_strip_done_i(opq_strip_done),
      .opq_strip_done_seq_i(opq_strip_done_seq),
      .brick_valid_o(brick_valid),
      .brick_ready_i(brick_ready),
      .brick_o      (brick),
      .vox0_req_o   (vox0_req),
      .vox0_rsp_i   (vox0_rsp_i),
      .vox1_req_o   (vox1_req),
      .vox1_rsp_i   (vox1_rsp_i),
      .abort_i      (abort_pulse),
      .abort_done_o (vf_abort_done),
      .idle_o       (vf_idle),
      .rsp_timeout_i(rsp_timeout),
      .fatal_o      (vf_fatal),
      .axi_err_o    (vf_axi_err),
      .axi_stray_o  (vf_stray),
      .rob_ecc_o    (vf_rob_ecc),
      .map_ecc_o    (vf_map_ecc)
  );

  // ---------------------------------------------------------------------
  // Slice buffer and issue stage
  // ---------------------------------------------------------------------

  logic                          issue_valid;
  lane_meta_t                    issue_meta;
  sample_weights_t               issue_weights;
  sample_cell_t                  issue_lane    [LANES];
  ecc_event_t                    staging_ecc;
  ecc_event_t                    slice_ecc;
  ecc_event_t                    beam_ecc;
  logic          [ACC_ROW_W-1:0] rows_ready;
  logic                          strip_desc_valid;
  logic                          strip_desc_ready;
  strip_desc_t                   strip_desc;
  logic                          abort_hold_q;
  logic                          classify_scrub_request;
  logic                          illum_scrub_request;
  logic                          scrub_request_q;

  // Register the write-back requests on their way back to the issue stage
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) scrub_request_q <= 1'b0;
    else scrub_request_q <= classify_scrub_request || illum_scrub_request;
  end

  mvr_slicebuf #(
      .CFG(CFG)
  ) u_slicebuf (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abort_i        (abort_hold_q),
      .job_cfg_i      (render_cfg),
      .block_valid_i  (sb_blk_valid),
      .block_ready_o  (sb_blk_ready),
      .block_i        (sb_blk),
      .plane_valid_i  (pc_valid),
      .plane_ready_o  (pc_ready),
      .plane_i        (pc),
      .brick_valid_i  (brick_valid),
      .brick_ready_o  (brick_ready),
      .brick_i        (brick),
      .rows_ready_i   (rows_ready),
      .opaque_strip_i (opq_strip_done),
      .opaque_seq_i   (opq_strip_done_seq),
      .drop_query_valid_o(drop_query_valid),
      .drop_query_refresh_o(drop_query_refresh),
      .drop_query_v_o    (drop_query_v),
      .drop_query_seq_o  (drop_query_seq),
      .drop_query_ready_i(drop_query_ready),
      .drop_rsp_valid_i  (drop_rsp_valid),
      .drop_rsp_rays_i   (opq_rsp_rays),
      .scrub_ival_i   ({16'd0, scrub_ival}),
      .scrub_extra_i  (scrub_request_q),
      .strip_valid_o  (strip_desc_valid),
      .strip_ready_i  (strip_desc_ready),
      .strip_o        (strip_desc),
      .strip_stopped_o(strip_stopped),
      .hold_yield_o   (hold_yield),
      .issue_valid_o  (issue_valid),
      .issue_meta_o   (issue_meta),
      .issue_weights_o(issue_weights),
      .issue_lane_o   (issue_lane),
      .staging_ecc_o  (staging_ecc),
      .slice_ecc_o    (slice_ecc),
      .beam_ecc_o     (beam_ecc)
  );

  // ---------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------

  logic         ip_valid;
  lane_meta_t   ip_meta;
  lane_sample_t ip_lane  [LANES];

  mvr_interp #(
      .CFG(CFG)
  ) u_interp (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (issue_valid),
      .in_meta_i   (issue_meta),
      .in_weights_i(issue_weights),
      .in_lane_i   (issue_lane),
      .out_valid_o (ip_valid),
      .out_meta_o  (ip_meta),
      .out_lane_o  (ip_lane)
  );

  logic       gr_valid;
  lane_meta_t gr_meta;
  lane_grad_t gr_lane      [NPIPE];
  ecc_event_t gr_block_ecc;
  ecc_event_t gr_layer_ecc;

  mvr_gradient #(
      .CFG(CFG)
  ) u_gradient (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_cfg_i  (render_cfg),
      .abort_i    (abort_pulse),
      .in_valid_i (ip_valid),
      .in_meta_i  (ip_meta),
      .in_lane_i  (ip_lane),
      .out_valid_o(gr_valid),
      .out_meta_o (gr_meta),
      .out_lane_o (gr_lane),
      .block_ecc_o(gr_block_ecc),
      .layer_ecc_o(gr_layer_ecc)
  );

  logic        cl_valid;
  lane_meta_t  cl_meta;
  lane_class_t cl_lane  [NPIPE];
  ecc_event_t  ecc_color[NPIPE];
  ecc_event_t  ecc_gm   [NPIPE];

  mvr_classify #(
      .CFG(CFG)
  ) u_classify (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_i            (render_cfg),
      .active_bank_i    (lut_active_bank),
      .abort_i          (abort_pulse),
      .lut_we_i         (lut_we),
      .lut_kind_i       (lut_kind),
      .lut_bank_i       (lut_bank),
      .lut_index_i      (lut_index),
      .lut_data_i       (lut_data),
      .lut_poison_i     (lut_poison),
      .in_valid_i       (gr_valid),
      .in_meta_i        (gr_meta),
      .in_grad_i        (gr_lane),
      .out_valid_o      (cl_valid),
      .out_meta_o       (cl_meta),
      .out_class_o      (cl_lane),
      .ecc_color_o      (ecc_color),
      .ecc_gm_o         (ecc_gm),
      .lut_uncorr_o     (classify_uncorr),
      .lut_uncorr_bank_o(classify_uncorr_bank),
      .scrub_request_o  (classify_scrub_request)
  );

  logic        il_valid;
  lane_meta_t  il_meta;
  lane_shade_t il_lane  [  NPIPE];
  ecc_event_t  ecc_refl [4*NPIPE];

  mvr_illum #(
      .CFG(CFG)
  ) u_illum (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_i            (render_cfg),
      .active_bank_i    (lut_active_bank),
      .abort_i          (abort_pulse),
      .lut_we_i         (lut_we),
      .lut_kind_i       (lut_kind),
      .lut_bank_i       (lut_bank),
      .lut_index_i      (lut_index),
      .lut_data_i       (lut_data),
      .lut_poison_i     (lut_poison),
      .in_valid_i       (cl_valid),
      .in_meta_i        (cl_meta),
      .in_class_i       (cl_lane),
      .out_valid_o      (il_valid),
      .out_meta_o       (il_meta),
      .out_shade_o      (il_lane),
      .ecc_refl_o       (ecc_refl),
      .lut_uncorr_o     (illum_uncorr),
      .lut_uncorr_bank_o(illum_uncorr_bank),
      .scrub_request_o  (illum_scrub_request)
  );

  // ---------------------------------------------------------------------
  // Compositor
  // ---------------------------------------------------------------------

  logic                       bp_writes_done;
  logic       [         31:0] bp_signature;
  logic                       bp_axi_error;
  logic                       co_abort_done;
  ecc_event_t                 ecc_acc        [2*NPIPE];
  ecc_event_t                 ecc_opq;
  ecc_event_t                 ecc_need_map;
  ecc_event_t                 part_evt;

  mvr_composite #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_composite (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_i            (render_cfg),
      .job_start_i      (render_start),
      .abort_i          (abort_pulse),
      .in_valid_i       (il_valid),
      .in_meta_i        (il_meta),
      .in_shade_i       (il_lane),
      .strip_desc_valid_i(strip_desc_valid),
      .strip_desc_ready_o(strip_desc_ready),
      .strip_desc_i     (strip_desc),
      .rows_ready_o     (rows_ready),
      .opq_query_valid_i(opq_query_valid),
      .opq_query_ready_o(opq_query_ready),
      .opq_query_v_i(opq_query_v),
      .opq_query_seq_i  (opq_query_seq),
      .opq_rsp_valid_o  (opq_rsp_valid),
      .opq_rsp_rays_o (opq_rsp_rays),
      .opq_strip_done_o(opq_strip_done),
      .opq_strip_done_seq_o(opq_strip_done_seq),
      .drop_query_valid_i(drop_query_valid),
      .drop_query_refresh_i(drop_query_refresh),
      .drop_query_v_i    (drop_query_v),
      .drop_query_seq_i  (drop_query_seq),
      .drop_query_ready_o(drop_query_ready),
      .drop_rsp_valid_o  (drop_rsp_valid),
      .bp_req_o         (client_req[CL_BP]),
      .bp_rsp_i         (client_rsp[CL_BP]),
      .bp_writes_done_o (bp_writes_done),
      .bp_signature_o   (bp_signature),
      .bp_axi_error_o   (bp_axi_error),
      .part_req_o       (client_req[CL_PARTIAL]),
      .part_rsp_i       (client_rsp[CL_PARTIAL]),
      .part_evt_o       (part_evt),
      .abort_done_o     (co_abort_done),
      .poison_used_o    (poison_used),
      .ecc_acc_o        (ecc_acc),
      .ecc_opq_o        (ecc_opq),
      .ecc_need_map_o   (ecc_need_map)
  );

  // Keep each base-plane burst's first beat address until its write response, which
  // arrives in order because the drain uses one ID. The shared manager keeps at most eight
  // bursts outstanding, so the queue never fills.
  logic                                    bp_index_ready;
  logic                                    bp_index_valid;
  logic       [                      31:0] bp_index_head;
  logic       [$clog2(BP_RESPONSES+1)-1:0] bp_index_count;
  logic       [                      31:0] bp_error_index_q;
  ecc_event_t                              bp_evt;

  mvr_fifo #(
      .T    (logic [31:0]),
      .DEPTH(BP_RESPONSES)
  ) u_bp_index (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(client_req[CL_BP].aw_valid && client_rsp[CL_BP].aw_ready),
      .push_ready_o(bp_index_ready),
      .push_data_i (32'(client_req[CL_BP].aw.addr >> 4)),
      .pop_valid_o (bp_index_valid),
      .pop_ready_i (client_rsp[CL_BP].b_valid),
      .pop_data_o  (bp_index_head),
      .count_o     (bp_index_count)
  );

  // Line the address up with the drain's registered error flag
  always_ff @(posedge clk_i) begin
    if (client_rsp[CL_BP].b_valid) bp_error_index_q <= bp_index_head;
  end

  logic unused_bp_index;
  assign unused_bp_index = ^bp_index_count;

  always_comb begin
    bp_evt             = '0;
    bp_evt.uncorrected = ecc_count_t'(bp_axi_error);
    bp_evt.array_id    = ARR_AXI_SHARED;
    bp_evt.index       = bp_error_index_q;
  end

  // Render stage completion and signature for the CRC stage
  logic [31:0] signature_q;

  always_ff @(posedge clk_i) begin
    if (bp_writes_done) begin
      signature_q <= bp_signature;
    end
  end

  assign render_done = bp_writes_done;

  // ---------------------------------------------------------------------
  // Abort: one pulse to every render unit, held for the slice path
  // ---------------------------------------------------------------------

  logic       abort_req_q;
  logic [1:0] hold_count_q;
  logic       tr_done_q;
  logic       vf_done_q;
  logic       co_done_q;

  assign abort_pulse = abort_req && !abort_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_req_q  <= 1'b0;
      abort_hold_q <= 1'b0;
      hold_count_q <= '0;
      tr_done_q    <= 1'b0;
      vf_done_q    <= 1'b0;
      co_done_q    <= 1'b0;
    end else begin
      abort_req_q <= abort_req;
      if (abort_pulse) begin
        abort_hold_q <= 1'b1;
        hold_count_q <= '0;
        tr_done_q    <= 1'b0;
        vf_done_q    <= 1'b0;
        co_done_q    <= 1'b0;
      end else if (abort_hold_q) begin
        if (tr_abort_done) tr_done_q <= 1'b1;
        if (vf_abort_done) vf_done_q <= 1'b1;
        if (co_abort_done) co_done_q <= 1'b1;
        if (hold_count_q != 2'd3) hold_count_q <= hold_count_q + 2'd1;
        if (abort_done) abort_hold_q <= 1'b0;
      end
    end
  end

  // The slice buffer needs the abort held for at least four cycles to empty its queues
  assign abort_done = abort_hold_q && tr_done_q && vf_done_q && co_done_q && hold_count_q == 2'd3;

  // ---------------------------------------------------------------------
  // Warp and CRC stage
  // ---------------------------------------------------------------------

  logic       warp_busy;
  ecc_event_t warp_evt;
  ecc_event_t wp_evt    [WP_EVT_N];

  mvr_warp #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_warp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .job_valid_i     (warp_valid),
      .job_ready_o     (warp_ready),
      .job_i           (warp_cfg),
      .bp_writes_done_i(1'b1),
      .bp_signature_i  (signature_q),
      .abort_i         (1'b0),
      .crc_req_o       (client_req[CL_CRC]),
      .crc_rsp_i       (client_rsp[CL_CRC]),
      .tile_req_o      (client_req[CL_TILE]),
      .tile_rsp_i      (client_rsp[CL_TILE]),
      .img_req_o       (client_req[CL_IMAGE]),
      .img_rsp_i       (client_rsp[CL_IMAGE]),
      .crc_valid_o     (crc_valid),
      .crc_ready_i     (crc_ready),
      .crc_o           (crc_value),
      .crc_status_o    (crc_status),
      .evt_o           (warp_evt),
      .wp_evt_o        (wp_evt),
      .busy_o          (warp_busy)
  );

  logic unused_partial;
  assign unused_partial = warp_busy ^ vf_idle;

  // ---------------------------------------------------------------------
  // Shared manager
  // ---------------------------------------------------------------------

  logic     shr_timeout;
  axi_req_t shr_req;

  mvr_axi_shared #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .NCLIENT  (N_SHARED),
      .FAVOURED (CL_BP)
  ) u_axi_shared (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .client_req_i  (client_req),
      .client_rsp_o  (client_rsp),
      .mgr_req_o     (shr_req),
      .mgr_rsp_i     (shr_rsp_i),
      .rsp_timeout_i (rsp_timeout),
      .timeout_o     (shr_timeout),
      .ar_accepted_o (shr_ar_accepted),
      .aw_presented_o(shr_aw_presented)
  );

  // ---------------------------------------------------------------------
  // RAS
  // ---------------------------------------------------------------------

  ecc_event_t load_evts   [           2];
  ecc_event_t render_evts [N_RENDER_EVT];
  ecc_event_t warp_evts   [  N_WARP_EVT];
  ecc_event_t log_evts    [   N_LOG_EVT];
  job_id_t    log_jobs    [   N_LOG_EVT];
  logic       strip_start;
  logic       drain_busy;

  // Gather the events of each stage
  always_comb begin
    load_evts[0]   = load_evt;
    load_evts[1]   = lut_evt;
    render_evts[0] = vf_axi_err[0];
    render_evts[1] = vf_axi_err[1];
    render_evts[2] = vf_rob_ecc[0];
    render_evts[3] = vf_rob_ecc[1];
    render_evts[4] = staging_ecc;
    render_evts[5] = slice_ecc;
    render_evts[6] = beam_ecc;
    for (int l = 0; l < NPIPE; l++) begin
      render_evts[7+l]       = ecc_color[l];
      render_evts[7+NPIPE+l] = ecc_gm[l];
    end
    for (int k = 0; k < 4 * NPIPE; k++) begin
      render_evts[7+2*NPIPE+k] = ecc_refl[k];
    end
    for (int k = 0; k < 2 * NPIPE; k++) begin
      render_evts[7+6*NPIPE+k] = ecc_acc[k];
    end
    render_evts[7+8*NPIPE] = ecc_opq;
    render_evts[8+8*NPIPE] = gr_block_ecc;
    render_evts[9+8*NPIPE] = gr_layer_ecc;
    render_evts[10+8*NPIPE] = bp_evt;
    render_evts[11+8*NPIPE] = part_evt;
    render_evts[12+8*NPIPE] = vf_map_ecc;
    render_evts[13+8*NPIPE] = ecc_need_map;
    warp_evts[0] = warp_evt;
    for (int k = 0; k < WP_EVT_N; k++) begin
      warp_evts[1+k] = wp_evt[k];
    end
    log_evts[0] = desc_evt;
    log_jobs[0] = desc_job;
    log_evts[1] = recq_evt;
    log_jobs[1] = recq_job;
  end

  // A strip starts when its first block reaches the fetch
  // The strip watchdog is also held at a start while a finished render waits for the warp
  // stage, because that job has no strip left to time.
  assign strip_start = (vf_blk_valid && vf_blk_ready && vf_blk.first_layer && vf_blk.first_brow) ||
      render_held;

  // Time the drain after the traversal, but not a finished render's wait for the warp
  assign drain_busy = stage_busy[2] && !tr_busy && !render_held;

  mvr_ras #(
      .N_LOAD  (2),
      .N_RENDER(N_RENDER_EVT),
      .N_WARP  (N_WARP_EVT),
      .N_LOG   (N_LOG_EVT)
  ) u_ras (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .load_evt_i    (load_evts),
      .render_evt_i  (render_evts),
      .warp_evt_i    (warp_evts),
      .log_evt_i     (log_evts),
      .log_job_i     (log_jobs),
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
      .tmo_vox0_i    (vf_fatal[0]),
      .tmo_vox1_i    (vf_fatal[1]),
      .tmo_shared_i  (shr_timeout),
      .fatal_o       (fatal),
      .fatal_src_o   (fatal_src),
      .elog_pop_i    (elog_pop),
      .elog_count_o  (elog_count),
      .elog_info_o   (elog_info),
      .elog_index_o  (elog_index),
      .elog_lost_o   (elog_lost),
      .irq_set_o     (ras_irq_set)
  );

  // ---------------------------------------------------------------------
  // Manager ports: quiet in reset, and no new request after a fatal error
  // ---------------------------------------------------------------------

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Address valids already shown are held to their handshake even after a fatal error
  logic [2:0] ar_held_q;
  logic [2:0] aw_held_q;

  function automatic axi_req_t gate(axi_req_t req, logic active, logic stop, logic ar_held,
                                    logic aw_held);
    axi_req_t out;
    out          = req;
    // Every burst is modifiable and bufferable, whichever unit issued it
    out.ar.cache = 4'b0011;
    out.aw.cache = 4'b0011;
    out.ar_valid = req.ar_valid && active && (!stop || ar_held);
    out.aw_valid = req.aw_valid && active && (!stop || aw_held);
    out.w_valid  = req.w_valid && active;
    out.r_ready  = req.r_ready && active;
    // Write responses are always taken once out of reset
    out.b_ready  = rst_ni;
    return out;
  endfunction

  always_comb begin
    vox0_req_o = gate(vox0_req, active_q, fatal, ar_held_q[0], aw_held_q[0]);
    vox1_req_o = gate(vox1_req, active_q, fatal, ar_held_q[1], aw_held_q[1]);
    shr_req_o  = gate(shr_req, active_q, fatal, ar_held_q[2], aw_held_q[2]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q <= '0;
      aw_held_q <= '0;
    end else begin
      ar_held_q <= {
        shr_req_o.ar_valid && !shr_rsp_i.ar_ready,
        vox1_req_o.ar_valid && !vox1_rsp_i.ar_ready,
        vox0_req_o.ar_valid && !vox0_rsp_i.ar_ready
      };
      aw_held_q <= {
        shr_req_o.aw_valid && !shr_rsp_i.aw_ready,
        vox1_req_o.aw_valid && !vox1_rsp_i.aw_ready,
        vox0_req_o.aw_valid && !vox0_rsp_i.aw_ready
      };
    end
  end

`ifndef SYNTHESIS
  // Manager ports are quiet while in reset
  a_quiet_vox0 :
  assert property (@(posedge clk_i) !active_q |-> !vox0_req_o.ar_valid && !vox0_req_o.r_ready);

  a_quiet_shared :
  assert property (@(posedge clk_i) !active_q |->
    !shr_req_o.ar_valid && !shr_req_o.aw_valid && !shr_req_o.w_valid);

  // The shared port takes every write response, so the manager must always have room
  a_shared_b_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) shr_rsp_i.b_valid |-> shr_req.b_ready);

  // Voxel ports only read
  a_vox_read_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !vox0_req_o.aw_valid && !vox0_req_o.w_valid && !vox1_req_o.aw_valid && !vox1_req_o.w_valid);

  // Every base-plane write response finds its burst address
  a_bp_index_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    client_req[CL_BP].aw_valid && client_rsp[CL_BP].aw_ready |-> bp_index_ready);

  a_bp_index_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    client_rsp[CL_BP].b_valid |-> bp_index_valid);

  // An abort completes before the next job renders
  a_abort_before_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni) render_start |-> !abort_hold_q);
`endif

endmodule
