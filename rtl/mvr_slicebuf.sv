// Slice and beam buffers

module mvr_slicebuf #(
    parameter  mvr_pkg::cfg_t CFG   = mvr_pkg::CFG_DEFAULT,
    localparam int unsigned   LANES = CFG.npipe + 2,
    localparam int unsigned   SEQ_W = mvr_pkg::STRIP_SEQ_W
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              abort_i,
    input  mvr_pkg::job_cfg_t                                 job_cfg_i,
    input  logic                                              block_valid_i,
    output logic                                              block_ready_o,
    input  mvr_pkg::block_cmd_t                               block_i,
    input  logic                                              plane_valid_i,
    output logic                                              plane_ready_o,
    input  mvr_pkg::plane_const_t                             plane_i,
    input  logic                                              brick_valid_i,
    output logic                                              brick_ready_o,
    input  mvr_pkg::fetch_brick_t                             brick_i,
    input  logic                     [mvr_pkg::ACC_ROW_W-1:0] rows_ready_i,
    input  logic                                              opaque_strip_i,
    input  logic                     [             SEQ_W-1:0] opaque_seq_i,
    output logic                                              drop_query_valid_o,
    output logic                                              drop_query_refresh_o,
    output mvr_pkg::bp_coord_t                                drop_query_v_o,
    output logic                     [             SEQ_W-1:0] drop_query_seq_o,
    input  logic                                              drop_query_ready_i,
    input  logic                                              drop_rsp_valid_i,
    input  logic                     [      CFG.strip_w-1:0] drop_rsp_rays_i,
    input  logic                     [                  31:0] scrub_ival_i,
    input  logic                                              scrub_extra_i,
    output logic                                              strip_valid_o,
    input  logic                                              strip_ready_i,
    output mvr_pkg::strip_desc_t                              strip_o,
    output logic                                              strip_stopped_o,
    output logic                                              hold_yield_o,
    output logic                                              issue_valid_o,
    output mvr_pkg::lane_meta_t                               issue_meta_o,
    output mvr_pkg::sample_weights_t                          issue_weights_o,
    output mvr_pkg::sample_cell_t                             issue_lane_o   [LANES],
    output mvr_pkg::ecc_event_t                               staging_ecc_o,
    output mvr_pkg::ecc_event_t                               slice_ecc_o,
    output mvr_pkg::ecc_event_t                               beam_ecc_o
);

  import mvr_pkg::*;

  localparam int unsigned SLOTS = (CFG.strip_w + 14) / 4;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned COL_W = $clog2(CFG.strip_w + 14);
  localparam int unsigned CmdDepth = 2;
  localparam int unsigned PlaneDepth = 4;

  // Staging banks, each holding every StageBanks-th column of both halves
  // A group's lanes and footprints span LANES + 3 columns, which lie in WindowSlots slots.
  localparam int unsigned WindowSlots = (LANES + 5) / 4 + 1;
  localparam int unsigned StageBanks = 2 ** $clog2(WindowSlots);
  localparam int unsigned BankW = $clog2(StageBanks);

  // Columns of one half in a bank, and its address width with the half on top
  function automatic int unsigned bank_slots(int unsigned bank);
    return (SLOTS - bank + StageBanks - 1) / StageBanks;
  endfunction

  function automatic int unsigned stage_addr_w(int unsigned bank);
    return $clog2(bank_slots(bank)) + 1;
  endfunction

  // Number the staging words over every bank, the shallow banks first and each bank's
  // words from a multiple of its depth, so that an index is unique and its low bits
  // give the word
  function automatic int unsigned stage_word_base(int unsigned bank, int unsigned slice);
    int unsigned depth;
    int unsigned base;
    depth = 2 ** stage_addr_w(bank);
    base  = 0;
    for (int unsigned other = StageBanks - 1; other > bank; other--) begin
      base += SB_SPAN * 2 ** stage_addr_w(other);
    end
    return (base + depth - 1) / depth * depth + slice * depth;
  endfunction

  typedef struct packed {
    block_cmd_t cmd;
    logic       half;
  } staged_cmd_t;

  // Fill side
  logic                         cmd_push;
  logic                         cmd_push_ready;
  logic                         cmd_half;
  logic                         cmd_valid;
  logic                         cmd_pop;
  staged_cmd_t                  cmd_head;
  logic            [       1:0] staged;
  logic            [       1:0] live;
  logic                         stage_we;
  logic                         stage_half;
  logic            [SLOT_W-1:0] stage_slot;
  sb_slice_t                    stage_wdata        [         SB_SPAN];

  // Plane and issue side
  logic                         desc_push;
  logic                         desc_push_ready;
  sb_plane_t                    desc_in;
  logic                         desc_valid;
  logic                         desc_pop;
  sb_plane_t                    desc_head;
  logic                         fifo_valid;
  logic                         head_load;
  sb_plane_t                    fifo_head;
  logic                         release_half;
  logic                         release_which;
  logic                         read;
  logic                         read_half;
  logic                         slot_valid;
  lane_meta_t                   slot_meta;
  sample_weights_t              slot_weights;
  logic            [       2:0] slot_row_a;
  logic            [       2:0] slot_row_b;
  logic            [       2:0] slot_slice_a;
  logic            [       2:0] slot_slice_b;
  logic            [ COL_W-1:0] slot_col_a         [           LANES];
  logic            [ COL_W-1:0] slot_col_b         [           LANES];
  logic                         slot_exists        [           LANES];
  logic                         slot_owned         [           LANES];
  logic            [       2:0] slot_row_lo;
  logic            [       2:0] slot_row_hi;
  logic            [       2:0] slot_slice_lo;
  logic            [       2:0] slot_slice_hi;
  neighbours_t                  slot_near;
  logic            [ COL_W-1:0] slot_col_lo        [           LANES];
  logic            [ COL_W-1:0] slot_col_hi        [           LANES];
  neighbours_t                  stage_near         [               2] [  SLOTS];
  block_poison_t                half_poison        [               2];
  neighbours_t                  near_read_q        [RAM_READ_LATENCY] [  SLOTS];

  // Staging banks
  logic                         read_q;
  logic                         read_half_q;
  logic            [  SLOT_W:0] read_count_q;
  logic            [  SLOT_W:0] window_slot;
  logic            [  SLOT_W:0] read_slot          [      StageBanks];
  logic                         stage_rvalid       [      StageBanks];
  sb_slice_t                    stage_rdata        [      StageBanks] [SB_SPAN];
  logic                         stage_poison       [      StageBanks] [SB_SPAN];
  logic                         stage_corr         [      StageBanks] [SB_SPAN];
  logic                         stage_uncorr       [      StageBanks] [SB_SPAN];
  logic            [      31:0] stage_index        [      StageBanks] [SB_SPAN];
  logic            [  SLOT_W:0] stage_count        [               2];
  logic                         slice_rvalid       [      StageBanks] [SB_SPAN];
  ecc_event_t                   staging_ecc;
  ecc_event_t                   slice_ecc;
  ecc_event_t                   beam_ecc;
  logic            [       1:0] unused_cmd_count;
  logic            [       2:0] unused_plane_count;

  mvr_sb_fill #(
      .CFG(CFG)
  ) u_fill (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .abort_i       (abort_i),
      .job_cfg_i     (job_cfg_i),
      .block_valid_i (block_valid_i),
      .block_ready_o (block_ready_o),
      .block_i       (block_i),
      .cmd_push_o    (cmd_push),
      .cmd_ready_i   (cmd_push_ready),
      .cmd_half_o    (cmd_half),
      .brick_valid_i (brick_valid_i),
      .brick_ready_o (brick_ready_o),
      .brick_i       (brick_i),
      .release_i     (release_half),
      .release_half_i(release_which),
      .staged_o      (staged),
      .live_o        (live),
      .stage_count_o (stage_count),
      .stage_we_o    (stage_we),
      .stage_half_o  (stage_half),
      .stage_slot_o  (stage_slot),
      .stage_data_o  (stage_wdata),
      .stage_near_o  (stage_near),
      .half_poison_o (half_poison),
      .slice_ecc_o   (slice_ecc),
      .beam_ecc_o    (beam_ecc)
  );

  // Hand blocks to the plane stage in fill order
  mvr_fifo #(
      .T    (staged_cmd_t),
      .DEPTH(CmdDepth)
  ) u_cmd_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(cmd_push),
      .push_ready_o(cmd_push_ready),
      .push_data_i ('{cmd: block_i, half: cmd_half}),
      .pop_valid_o (cmd_valid),
      .pop_ready_i (cmd_pop || abort_i),
      .pop_data_o  (cmd_head),
      .count_o     (unused_cmd_count)
  );

  mvr_sb_plane #(
      .CFG(CFG)
  ) u_plane (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .abort_i      (abort_i),
      .job_cfg_i    (job_cfg_i),
      .cmd_valid_i  (cmd_valid),
      .cmd_pop_o    (cmd_pop),
      .cmd_i        (cmd_head.cmd),
      .cmd_half_i   (cmd_head.half),
      .plane_valid_i(plane_valid_i),
      .plane_ready_o(plane_ready_o),
      .plane_i      (plane_i),
      .out_valid_o  (desc_push),
      .out_ready_i  (desc_push_ready),
      .out_o        (desc_in)
  );

  mvr_fifo #(
      .T    (sb_plane_t),
      .DEPTH(PlaneDepth)
  ) u_plane_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(desc_push),
      .push_ready_o(desc_push_ready),
      .push_data_i (desc_in),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (head_load || abort_i),
      .pop_data_o  (fifo_head),
      .count_o     (unused_plane_count)
  );

  // Hold the plane FIFO's head in a register
  // The issue stage works out the column and row bounds of a group from the descriptor, and
  // after the FIFO's read multiplexer that did not fit the period. The register takes the
  // next head in the cycle the issue stage pops the current one, and an abort empties it.
  assign head_load = fifo_valid && (!desc_valid || desc_pop) && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) desc_valid <= 1'b0;
    else if (abort_i) desc_valid <= 1'b0;
    else if (head_load) desc_valid <= 1'b1;
    else if (desc_pop) desc_valid <= 1'b0;
  end

  always_ff @(posedge clk_i) begin
    if (head_load) desc_head <= fifo_head;
  end

  mvr_sb_issue #(
      .CFG(CFG)
  ) u_issue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abort_i        (abort_i),
      .job_cfg_i      (job_cfg_i),
      .desc_valid_i   (desc_valid),
      .desc_pop_o     (desc_pop),
      .desc_i         (desc_head),
      .staged_i       (staged),
      .live_i         (live),
      .half_poison_i  (half_poison),
      .rows_ready_i   (rows_ready_i),
      .opaque_strip_i (opaque_strip_i),
      .opaque_seq_i   (opaque_seq_i),
      .drop_query_valid_o(drop_query_valid_o),
      .drop_query_refresh_o(drop_query_refresh_o),
      .drop_query_v_o    (drop_query_v_o),
      .drop_query_seq_o  (drop_query_seq_o),
      .drop_query_ready_i(drop_query_ready_i),
      .drop_rsp_valid_i  (drop_rsp_valid_i),
      .drop_rsp_rays_i   (drop_rsp_rays_i),
      .scrub_ival_i   (scrub_ival_i),
      .scrub_extra_i  (scrub_extra_i),
      .strip_valid_o  (strip_valid_o),
      .strip_ready_i  (strip_ready_i),
      .strip_o        (strip_o),
      .strip_stopped_o(strip_stopped_o),
      .hold_yield_o   (hold_yield_o),
      .release_o      (release_half),
      .release_half_o (release_which),
      .read_o         (read),
      .read_half_o    (read_half),
      .slot_valid_o   (slot_valid),
      .slot_meta_o    (slot_meta),
      .slot_weights_o (slot_weights),
      .slot_row_a_o   (slot_row_a),
      .slot_row_b_o   (slot_row_b),
      .slot_slice_a_o (slot_slice_a),
      .slot_slice_b_o (slot_slice_b),
      .slot_col_a_o   (slot_col_a),
      .slot_col_b_o   (slot_col_b),
      .slot_exists_o  (slot_exists),
      .slot_owned_o   (slot_owned),
      .slot_row_lo_o  (slot_row_lo),
      .slot_row_hi_o  (slot_row_hi),
      .slot_slice_lo_o(slot_slice_lo),
      .slot_slice_hi_o(slot_slice_hi),
      .slot_near_o    (slot_near),
      .slot_col_lo_o  (slot_col_lo),
      .slot_col_hi_o  (slot_col_hi)
  );

  // Read the staging a cycle after the issue stage decides
  // The group's columns come from the issue stage's slot registers, and the lowest slot of
  // lane 0's footprint starts the window of slots that the banks deliver.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_q <= 1'b0;
    else read_q <= read && !abort_i;
  end

  always_ff @(posedge clk_i) begin
    if (read) begin
      read_half_q  <= read_half;
      read_count_q <= stage_count[read_half];
    end
  end

  assign window_slot = (SLOT_W + 1)'(slot_col_lo[0] >> 2);

  // One bank per window position and slice, so a brick lands in one cycle and a group
  // reads each bank once
  for (genvar bank = 0; bank < StageBanks; bank++) begin : g_bank
    localparam int unsigned AddrW = stage_addr_w(bank);
    logic [AddrW-1:0] write_addr;
    logic [AddrW-1:0] read_addr;
    logic [AddrW-1:0] ecc_addr[SB_SPAN];

    // Find the window's slot of this bank
    assign read_slot[bank] = window_slot +
        (SLOT_W + 1)'(BankW'(BankW'(bank) - window_slot[BankW-1:0]));

    if (AddrW == 1) begin : g_single
      assign write_addr = stage_half;
      assign read_addr  = read_half_q;
    end else begin : g_columns
      assign write_addr = {stage_half, (AddrW - 1)'(stage_slot >> BankW)};
      assign read_addr  = {read_half_q, (AddrW - 1)'(read_slot[bank] >> BankW)};
    end

    for (genvar slice = 0; slice < SB_SPAN; slice++) begin : g_slice
      mvr_ram_dp #(
          .DEPTH   (2 ** AddrW),
          .DATA_W  ($bits(sb_slice_t)),
          .ARRAY_ID(ARR_STAGING)
      ) u_bank (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .we_i        (stage_we && stage_slot[BankW-1:0] == BankW'(bank)),
          .waddr_i     (write_addr),
          .wdata_i     (stage_wdata[slice]),
          .re_i        (read_q && read_slot[bank] < read_count_q),
          .raddr_i     (read_addr),
          .rvalid_o    (slice_rvalid[bank][slice]),
          .rdata_o     (stage_rdata[bank][slice]),
          .rpoison_o   (stage_poison[bank][slice]),
          .ecc_corr_o  (stage_corr[bank][slice]),
          .ecc_uncorr_o(stage_uncorr[bank][slice]),
          .ecc_addr_o  (ecc_addr[slice])
      );

      assign stage_index[bank][slice] = 32'(stage_word_base(bank, slice)) + 32'(ecc_addr[slice]);
    end

    assign stage_rvalid[bank] = slice_rvalid[bank][0];
  end

  // Read the neighbour bits in step with the staging banks
  // The last groups of a block are still in the read pipeline when its half is released
  // and refilled, so the bits are taken at the read, as the banks take their words.
  always_ff @(posedge clk_i) begin
    near_read_q[0] <= stage_near[read_half];
    for (int unsigned stage = 1; stage < RAM_READ_LATENCY; stage++) begin
      near_read_q[stage] <= near_read_q[stage-1];
    end
  end

  mvr_sb_select #(
      .CFG(CFG)
  ) u_select (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .abort_i        (abort_i),
      .job_cfg_i      (job_cfg_i),
      .slot_valid_i   (slot_valid),
      .slot_meta_i    (slot_meta),
      .slot_weights_i (slot_weights),
      .slot_row_a_i   (slot_row_a),
      .slot_row_b_i   (slot_row_b),
      .slot_slice_a_i (slot_slice_a),
      .slot_slice_b_i (slot_slice_b),
      .slot_col_a_i   (slot_col_a),
      .slot_col_b_i   (slot_col_b),
      .slot_exists_i  (slot_exists),
      .slot_owned_i   (slot_owned),
      .slot_row_lo_i  (slot_row_lo),
      .slot_row_hi_i  (slot_row_hi),
      .slot_slice_lo_i(slot_slice_lo),
      .slot_slice_hi_i(slot_slice_hi),
      .slot_near_i    (slot_near),
      .slot_col_lo_i  (slot_col_lo),
      .slot_col_hi_i  (slot_col_hi),
      .stage_near_i   (near_read_q[RAM_READ_LATENCY-1]),
      .stage_valid_i  (stage_rvalid),
      .stage_data_i   (stage_rdata),
      .stage_poison_i (stage_poison),
      .issue_valid_o  (issue_valid_o),
      .issue_meta_o   (issue_meta_o),
      .issue_weights_o(issue_weights_o),
      .issue_lane_o   (issue_lane_o)
  );

  // Report staging errors, first bank first, with a count over all banks
  always_comb begin
    staging_ecc          = '0;
    staging_ecc.array_id = ARR_STAGING;
    for (int bank = StageBanks - 1; bank >= 0; bank--) begin
      for (int slice = SB_SPAN - 1; slice >= 0; slice--) begin
        if (stage_corr[bank][slice] || stage_uncorr[bank][slice]) begin
          staging_ecc.index = stage_index[bank][slice];
        end
        staging_ecc.corrected += ecc_count_t'(stage_corr[bank][slice]);
        staging_ecc.uncorrected += ecc_count_t'(stage_uncorr[bank][slice]);
      end
    end
  end

  // Register the error events
  // The staging sum merges every bank's flags, so it ends in a register here and does not
  // run on into the RAS input register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staging_ecc_o <= '{array_id: ARR_STAGING, default: '0};
      slice_ecc_o   <= '{array_id: ARR_SLICE, default: '0};
      beam_ecc_o    <= '{array_id: ARR_BEAM, default: '0};
    end else begin
      staging_ecc_o <= staging_ecc;
      slice_ecc_o   <= slice_ecc;
      beam_ecc_o    <= beam_ecc;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (StageBanks * SB_SPAN < 2 ** ECC_CNT_W)
    else $fatal(1, "staging event count too narrow for the strip width");
    assert (StageBanks <= SLOTS)
    else $fatal(1, "more staging banks than staged columns");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      abort_i
  ) |-> !cmd_valid && !fifo_valid && !desc_valid)
  else $error("abort released before the queues drained");

  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_push |-> cmd_push_ready)
  else $error("block command queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) read |-> !stage_we ||
                   stage_half != read_half)
  else $error("staging half read while it fills");

  assert property (@(posedge clk_i) disable iff (!rst_ni) read_q |-> !stage_we ||
                   stage_half != read_half_q)
  else $error("staging half read while it fills");
`endif

endmodule
