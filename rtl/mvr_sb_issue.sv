// Slice buffer group issue

module mvr_sb_issue #(
    parameter  mvr_pkg::cfg_t CFG   = mvr_pkg::CFG_DEFAULT,
    localparam int unsigned   LANES = CFG.npipe + 2,
    localparam int unsigned   COL_W = $clog2(CFG.strip_w + 14),
    localparam int unsigned   SEQ_W = mvr_pkg::STRIP_SEQ_W
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              abort_i,
    input  mvr_pkg::job_cfg_t                                 job_cfg_i,
    input  logic                                              desc_valid_i,
    output logic                                              desc_pop_o,
    input  mvr_pkg::sb_plane_t                                desc_i,
    input  logic                     [                   1:0] staged_i,
    input  logic                     [                   1:0] live_i,
    input  mvr_pkg::block_poison_t                            half_poison_i  [2],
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
    output logic                                              release_o,
    output logic                                              release_half_o,
    output logic                                              read_o,
    output logic                                              read_half_o,
    output logic                                              slot_valid_o,
    output mvr_pkg::lane_meta_t                               slot_meta_o,
    output mvr_pkg::sample_weights_t                          slot_weights_o,
    output logic                     [                   2:0] slot_row_a_o,
    output logic                     [                   2:0] slot_row_b_o,
    output logic                     [                   2:0] slot_slice_a_o,
    output logic                     [                   2:0] slot_slice_b_o,
    output logic                     [             COL_W-1:0] slot_col_a_o   [LANES],
    output logic                     [             COL_W-1:0] slot_col_b_o   [LANES],
    output logic                                              slot_exists_o  [LANES],
    output logic                                              slot_owned_o   [LANES],
    output logic                     [                   2:0] slot_row_lo_o,
    output logic                     [                   2:0] slot_row_hi_o,
    output logic                     [                   2:0] slot_slice_lo_o,
    output logic                     [                   2:0] slot_slice_hi_o,
    output mvr_pkg::neighbours_t                              slot_near_o,
    output logic                     [             COL_W-1:0] slot_col_lo_o  [LANES],
    output logic                     [             COL_W-1:0] slot_col_hi_o  [LANES]
);

  import mvr_pkg::*;

  localparam int unsigned WideW = COORD_W + 3;
  localparam int unsigned RingRows = 2 * CFG.max_dim;
  localparam int unsigned RowW = $clog2(RingRows);
  localparam int unsigned History = 3;
  localparam int unsigned NpipeLog2 = $clog2(CFG.npipe);
  localparam int unsigned StagedCols = 4 * ((CFG.strip_w + 14) / 4);
  localparam int unsigned ScrubGap = 4;
  localparam int unsigned Groups = CFG.strip_w / CFG.npipe;

  typedef logic signed [WideW-1:0] wide_t;

  typedef struct packed {
    logic                      valid;
    logic signed [COORD_W-1:0] v;
    bp_coord_t                 u0;
  } pass_t;

  // Walk state
  logic                          walking_q;
  logic signed [    COORD_W-1:0] v_q;
  logic        [GROUP_IDX_W-1:0] g_q;
  logic                          tokens_q;
  logic                          strip_sent_q;
  logic                          job_sent_q;
  logic        [           31:0] scrub_count_q;
  logic                          scrub_extra_q;
  logic        [            1:0] scrub_gap_q;
  pass_t                         history_q     [History];
  logic        [  ACC_ROW_W-1:0] strip_base_q;
  logic        [  ACC_ROW_W-1:0] ring_base;
  logic                          strip_told_q;
  logic                          dark;
  logic                          dark_pass;
  logic                          strip_live;
  plane_idx_t                    prev_m_q;
  logic                          prev_parity_q;
  logic                          parity_clash;
  logic                          pass_start;
  logic                          prev_start_q;
  logic                          prev_left_q;

  // Decision
  logic signed [    COORD_W-1:0] v_now;
  logic        [GROUP_IDX_W-1:0] g_walk;
  logic        [GROUP_IDX_W-1:0] g_now;
  bp_coord_t                     u0_now;
  logic                          scrub_due;
  logic                          hazard;
  logic        [  ACC_ROW_W-1:0] rows_ahead;
  logic        [  ACC_ROW_W-1:0] rows_usable;
  logic                          rows_free;
  logic                          can_issue;
  logic                          walk_ready;
  logic                          can_skip;
  logic                          skip_beam;
  logic                          step_walk;
  logic                          stopped;
  logic                          groups_left;
  logic                          dropping;
  logic                          dropped_q;
  logic                          issue_group;
  logic                          issue_token;
  tok_kind_e                     token_kind;
  logic                          group_done;
  logic                          plane_done;
  logic                          token_phase;
  logic                          token_last;
  logic                          emit;
  logic                          report_only;
  lane_meta_t                    meta;
  logic        [  ACC_ROW_W-1:0] acc_row;
  wide_t                         acc_wide;
  logic        [  ACC_ROW_W-1:0] strip_rows;
  logic                          row_in_strip;
  pos_t                          fx_centre;
  wide_t                         x_centre;
  logic                          left_now;
  logic                          owns_centre;

  // Group dropping
  logic        [     Groups-1:0] dropped;
  logic                          found;
  logic                          beam_done;
  logic                          centre_wait;
  logic                          centre_off;

  // Lane geometry
  wide_t                         nx;
  wide_t                         ny;
  wide_t                         v_centre;
  logic                          beam_exists;
  wide_t                         iy;
  wide_t                         row_a;
  wide_t                         row_b;
  wide_t                         ix_lane;
  wide_t                         u_lane;
  wide_t                         col_a         [  LANES];
  wide_t                         col_b         [  LANES];
  logic                          exists        [  LANES];
  logic                          beam_owned;
  logic                          owned         [  LANES];

  // Footprint of each lane
  wide_t                         row_lo;
  wide_t                         row_hi;
  wide_t                         brick_y;
  logic                          row_near_lo;
  logic                          row_near_hi;
  neighbours_t                   near_mask;
  wide_t                         col_lo        [  LANES];
  wide_t                         col_hi        [  LANES];

  assign nx = wide_t'(job_cfg_i.setup.px);
  assign ny = wide_t'(job_cfg_i.setup.py);

  // Pick the group in walking order
  assign v_now = walking_q ? v_q : desc_i.v_first;
  assign g_walk = walking_q ? g_q : desc_i.g_first;
  assign u0_now = desc_i.u_first + (bp_coord_t'(g_now) << NpipeLog2);

  // Leave out groups whose rays are opaque
  mvr_sb_drop #(
      .CFG(CFG)
  ) u_drop (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .abort_i             (abort_i),
      .job_cfg_i           (job_cfg_i),
      .desc_valid_i        (desc_valid_i),
      .desc_i              (desc_i),
      .v_i                 (v_now),
      .g_walk_i            (g_walk),
      .step_i              (step_walk),
      .g_o                 (g_now),
      .found_o             (found),
      .beam_done_o         (beam_done),
      .dropped_o           (dropped),
      .centre_wait_o       (centre_wait),
      .centre_off_o        (centre_off),
      .wait_bricks_i       (desc_valid_i && !staged_i[desc_i.half]),
      .hold_yield_o        (hold_yield_o),
      .drop_query_valid_o  (drop_query_valid_o),
      .drop_query_refresh_o(drop_query_refresh_o),
      .drop_query_v_o      (drop_query_v_o),
      .drop_query_seq_o    (drop_query_seq_o),
      .drop_query_ready_i  (drop_query_ready_i),
      .drop_rsp_valid_i    (drop_rsp_valid_i),
      .drop_rsp_rays_i     (drop_rsp_rays_i)
  );

  // Keep every ray four cycles from its previous pass
  always_comb begin
    hazard = 1'b0;
    for (int unsigned slot = 0; slot < History; slot++) begin
      if (history_q[slot].valid && history_q[slot].v == v_now && history_q[slot].u0 == u0_now)
        hazard = 1'b1;
    end
  end

  // Count the ring rows ready from the strip's first row on
  // A partial strip can end before its last rows are loaded, when no sample reaches them.
  // The next strip then starts ahead of the loader, and the difference wraps past the ring
  // size, which is read as no rows.
  assign rows_ahead = rows_ready_i - strip_base_q;
  assign rows_usable = rows_ahead > ACC_ROW_W'(RingRows) ? '0 : rows_ahead;

  // Check the row of the ray whose gradient the slot carries, one beam back
  // The free count starts at the strip's first accumulator row, row 0 without tiling.
  assign v_centre = desc_i.reverse ? wide_t'(v_now) + wide_t'(1) : wide_t'(v_now) - wide_t'(1);
  assign row_in_strip = v_centre >= wide_t'(desc_i.rows_first) &&
      v_centre <= wide_t'(desc_i.rows_last);
  assign rows_free = !row_in_strip ||
      v_centre - wide_t'(desc_i.rows_first) < wide_t'({1'b0, rows_usable});

  // Hold back a partial strip's descriptor until a block of it has a fetched brick
  // Until then the strip is dark. The groups of its staged blocks still pass, so that the
  // gradient unit stores every sample, but they carry no owned centre and so never reach
  // the compositor. Every voxel they read is skipped, and the centres they drop are skipped
  // too. A strip that ends dark is announced with live clear, and the compositor neither
  // loads nor stores it.
  assign dark = desc_i.partial && !strip_told_q;
  assign strip_live = !desc_i.partial || live_i[desc_i.half];
  assign dark_pass = dark && !live_i[desc_i.half] && !desc_i.strip_end && !desc_i.job_end;

  // Tell the compositor about each strip before its first group or token
  assign strip_valid_o = desc_valid_i && !strip_told_q && !abort_i && (strip_live ||
      ((desc_i.strip_end || desc_i.job_end) && staged_i[desc_i.half]));

  always_comb begin
    strip_o               = '0;
    strip_o.strip_seq     = desc_i.strip_seq;
    strip_o.strip         = desc_i.strip;
    strip_o.u_first       = desc_i.u_first;
    strip_o.u_last        = desc_i.u_last;
    strip_o.v_first       = desc_i.rows_first;
    strip_o.v_last        = desc_i.rows_last;
    strip_o.acc_row_first = ring_base;
    strip_o.partial       = desc_i.partial;
    strip_o.live          = strip_live;
    strip_o.subvol        = '{
        org_x: desc_i.org_x,
        org_y: desc_i.org_y,
        org_z: desc_i.org_z,
        size_x: desc_i.size_x,
        size_y: desc_i.size_y,
        size_z: desc_i.size_z
    };
  end

  // Space scrub bubbles at least four cycles apart, so that every scrub read has returned
  // and any corrected word is held for write-back before the next bubble reaches its table
  assign scrub_due = scrub_gap_q == 2'(ScrubGap - 1) &&
      (scrub_extra_q || (scrub_ival_i != '0 && scrub_count_q >= scrub_ival_i));
  // Drop the remaining groups of a strip whose rays are all opaque, keeping its tokens
  assign stopped = job_cfg_i.desc.term_skip && opaque_strip_i && opaque_seq_i == desc_i.strip_seq;
  assign groups_left = desc_i.groups && !stopped;

  // Note a strip that loses groups to the stop, for the stop count
  // A plane whose groups were all issued can still wait for its end tokens, so only a
  // plane that has not reached its tokens counts as dropped.
  assign dropping = desc_valid_i && (strip_told_q || dark_pass) && staged_i[desc_i.half] &&
      desc_i.groups && stopped && !tokens_q && !abort_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dropped_q       <= 1'b0;
      strip_stopped_o <= 1'b0;
    end else begin
      strip_stopped_o <= issue_token && token_kind == TOK_STRIP_END && (dropped_q || dropping);
      if (abort_i || (issue_token && token_kind == TOK_STRIP_END)) dropped_q <= 1'b0;
      else if (dropping) dropped_q <= 1'b1;
    end
  end

  assign token_phase = desc_valid_i && (strip_told_q || dark_pass) &&
      (tokens_q || !groups_left) && staged_i[desc_i.half];
  assign walk_ready = desc_valid_i && (strip_told_q || dark_pass) && groups_left && !tokens_q &&
      staged_i[desc_i.half];
  assign can_issue = walk_ready && (rows_free || dark) && !hazard && !parity_clash && found &&
      !centre_wait;
  assign can_skip = walk_ready && !found;

  // Start back-to-back row passes in rows of opposite parity, because the compositor's two
  // row-parity banks can take only one read and one write a cycle
  // The rule must hold for the groups that reach the compositor. A group wholly left of the
  // volume on the plane whose gradients it carries sends no sample, so the next group of its
  // pass arrives there as a pass start and counts as one here.
  assign pass_start = !(history_q[0].valid && history_q[0].v == v_now && prev_m_q == desc_i.m);
  assign parity_clash = prev_start_q && history_q[0].valid && pass_start &&
      acc_row[0] == prev_parity_q;

  // Choose this cycle's slot
  always_comb begin
    issue_group = 1'b0;
    issue_token = 1'b0;
    skip_beam   = 1'b0;
    token_kind  = TOK_SCRUB;
    token_last  = 1'b0;
    if (abort_i) begin
      token_last = 1'b0;
    end else if (scrub_due) begin
      issue_token = 1'b1;
    end else if (can_issue) begin
      issue_group = 1'b1;
    end else if (can_skip) begin
      skip_beam = 1'b1;
    end else if (token_phase) begin
      if (desc_i.strip_end && !strip_sent_q) begin
        issue_token = 1'b1;
        token_kind  = TOK_STRIP_END;
        token_last  = !desc_i.job_end;
      end else if (desc_i.job_end && !job_sent_q) begin
        issue_token = 1'b1;
        token_kind  = TOK_JOB_END;
        token_last  = 1'b1;
      end else begin
        token_last = 1'b1;
      end
    end
  end

  assign group_done = beam_done;
  assign plane_done = group_done && v_now == desc_i.v_last;
  assign step_walk  = issue_group || skip_beam;

  // Retire descriptors
  always_comb begin
    desc_pop_o     = 1'b0;
    release_o      = 1'b0;
    release_half_o = desc_i.half;
    if (step_walk && plane_done && !(desc_i.block_last && (desc_i.strip_end || desc_i.job_end)))
    begin
      desc_pop_o = 1'b1;
      release_o  = desc_i.block_last;
    end
    if (!abort_i && !scrub_due && token_phase && token_last) begin
      desc_pop_o = 1'b1;
      release_o  = desc_i.block_last;
    end
  end

  // Send the released block's poisoned bricks with this cycle's slot
  // A release cycle without a group or token sends a report slot of its own, so a report
  // never waits and takes no cycle from a group.
  assign report_only = release_o && half_poison_i[desc_i.half].valid &&
      half_poison_i[desc_i.half].mask != '0 && !issue_group && !issue_token;
  assign emit = issue_group || issue_token || report_only;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q     <= 1'b0;
      v_q           <= '0;
      g_q           <= '0;
      tokens_q      <= 1'b0;
      strip_sent_q  <= 1'b0;
      job_sent_q    <= 1'b0;
      scrub_count_q <= '0;
      scrub_extra_q <= 1'b0;
      scrub_gap_q   <= 2'(ScrubGap - 1);
      strip_base_q  <= '0;
      strip_told_q  <= 1'b0;
      prev_m_q      <= '0;
      prev_parity_q <= 1'b0;
      prev_start_q  <= 1'b0;
      prev_left_q   <= 1'b0;
      for (int unsigned slot = 0; slot < History; slot++) history_q[slot] <= '0;
    end else begin
      // Advance beams and groups
      if (step_walk) begin
        walking_q <= !plane_done;
        if (group_done) begin
          g_q <= desc_i.g_first;
          v_q <= desc_i.reverse ? v_now - 1'b1 : v_now + 1'b1;
        end else begin
          g_q <= g_now + 1'b1;
          v_q <= v_now;
        end
        if (plane_done && desc_i.block_last && (desc_i.strip_end || desc_i.job_end))
          tokens_q <= 1'b1;
      end

      // End the walk of a dropped plane
      if (desc_pop_o) walking_q <= 1'b0;

      // Drop the walk on an abort
      if (abort_i) begin
        walking_q    <= 1'b0;
        tokens_q     <= 1'b0;
        strip_sent_q <= 1'b0;
        job_sent_q   <= 1'b0;
      end

      // Track end tokens
      if (issue_token && token_kind == TOK_STRIP_END) strip_sent_q <= 1'b1;
      if (issue_token && token_kind == TOK_JOB_END) job_sent_q <= 1'b1;
      if (desc_pop_o) begin
        tokens_q     <= 1'b0;
        strip_sent_q <= 1'b0;
        job_sent_q   <= 1'b0;
      end

      // Send one strip descriptor per strip
      if (abort_i || (desc_pop_o && desc_i.strip_end)) strip_told_q <= 1'b0;
      else if (strip_valid_o && strip_ready_i) strip_told_q <= 1'b1;

      // Move the ring count on at each strip end, and restart it after an abort
      if (abort_i) begin
        strip_base_q <= '0;
      end else if (issue_token && token_kind == TOK_STRIP_END) begin
        strip_base_q <= strip_base_q + strip_rows;
      end

      // Count issue cycles between scrub bubbles
      if (issue_token && token_kind == TOK_SCRUB) scrub_gap_q <= '0;
      else if (scrub_gap_q != 2'(ScrubGap - 1)) scrub_gap_q <= scrub_gap_q + 1'b1;
      if (scrub_due) begin
        if (scrub_extra_q) scrub_extra_q <= scrub_extra_i;
        else scrub_count_q <= '0;
      end else begin
        if (scrub_extra_i) scrub_extra_q <= 1'b1;
        if (issue_group && scrub_count_q != '1) scrub_count_q <= scrub_count_q + 1'b1;
      end

      // Remember recent passes
      prev_m_q           <= desc_i.m;
      prev_parity_q      <= acc_row[0];
      prev_left_q        <= issue_group && (left_now || !owns_centre || dark || centre_off);
      prev_start_q       <= issue_group && (pass_start || prev_left_q);
      history_q[0].valid <= issue_group;
      history_q[0].v     <= v_now;
      history_q[0].u0    <= u0_now;
      for (int unsigned slot = 1; slot < History; slot++) history_q[slot] <= history_q[slot-1];
    end
  end

  // Find whether a cell of the slot's gradient centre lies in the subvolume
  // The gradient unit drops a tiled strip's slot without one, so its neighbours need not
  // have been issued.
  assign owns_centre = !desc_i.partial || (desc_i.prev_own &&
      v_centre >= wide_t'(desc_i.prev_v_first) && v_centre <= wide_t'(desc_i.prev_v_last) &&
      wide_t'(u0_now) + wide_t'(CFG.npipe - 1) >= wide_t'(desc_i.prev_u_first) &&
      wide_t'(u0_now) <= wide_t'(desc_i.prev_u_last));

  // Find a group wholly left of the volume on the previous plane, as the gradient unit rounds
  assign fx_centre = desc_i.fx_exact - job_cfg_i.setup.dax;
  assign x_centre = wide_t'(pos_round(fx_centre));
  assign left_now = wide_t'(u0_now) + wide_t'(CFG.npipe - 1) + x_centre < 0;

  // Address the accumulator ring
  // The strip base counts rows modulo 2^ACC_ROW_W, like the compositor's counts, and the
  // ring size is a power of two, so the ring row is its low bits.
  assign strip_rows = ACC_ROW_W'(desc_i.rows_last - desc_i.rows_first) + 1'b1;
  assign ring_base = ACC_ROW_W'(strip_base_q[RowW-1:0]);

  // Trigger beams may lie a few rows before the strip's first row, so the sum is signed.
  always_comb begin
    acc_wide = wide_t'({1'b0, ring_base}) + wide_t'(v_now) - wide_t'(desc_i.rows_first);
    if (acc_wide < 0) acc_wide = acc_wide + wide_t'(RingRows);
    else if (acc_wide >= wide_t'(RingRows)) acc_wide = acc_wide - wide_t'(RingRows);
    acc_row = ACC_ROW_W'(acc_wide);
  end

  // Build the slot's metadata
  always_comb begin
    meta                    = '0;
    meta.kind               = issue_group ? TOK_GROUP : (issue_token ? token_kind : TOK_REPORT);
    meta.strip              = desc_i.strip;
    meta.strip_seq          = desc_i.strip_seq;
    meta.block_poison       = half_poison_i[desc_i.half];
    meta.block_poison.valid = release_o && half_poison_i[desc_i.half].valid;
    if (issue_group) begin
      meta.m           = PLANE_W'(desc_i.m);
      meta.v           = bp_coord_t'(v_now);
      meta.u0          = u0_now;
      meta.group       = g_now;
      meta.acc_row     = acc_row;
      meta.fx_exact    = desc_i.fx_exact;
      meta.fy_exact    = desc_i.fy_exact;
      meta.first_plane = desc_i.first_plane;
      meta.last_plane  = desc_i.last_plane;
      meta.owns_centre = owns_centre && !dark && !centre_off;
      meta.org_y       = desc_i.org_y;
      meta.org_z       = desc_i.org_z;
    end

    // A strip end names the strip's first ring row and first column for its drain
    if (!issue_group && token_kind == TOK_STRIP_END) begin
      meta.acc_row = ring_base;
      meta.u0      = desc_i.u_first;
    end
  end

  // Locate each lane's cell in the staged columns
  // Slots of the appended plane read no voxels, so their cells point at column and row 0.
  assign beam_exists = !desc_i.trigger_only && wide_t'(v_now) + wide_t'(desc_i.y_round) >= 0 &&
      wide_t'(v_now) + wide_t'(desc_i.y_round) <= ny - 1;

  assign beam_owned = desc_i.own_plane && wide_t'(v_now) >= wide_t'(desc_i.own_v_first) &&
      wide_t'(v_now) <= wide_t'(desc_i.own_v_last);

  always_comb begin
    iy = wide_t'(desc_i.iy0) + wide_t'(v_now);
    row_a = iy < 0 ? wide_t'(0) : (iy > ny - 1 ? ny - 1 : iy);
    row_b = iy + 1 < 0 ? wide_t'(0) : (iy + 1 > ny - 1 ? ny - 1 : iy + 1);
    row_a = row_a - wide_t'(desc_i.y_base);
    row_b = row_b - wide_t'(desc_i.y_base);
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      ix_lane = wide_t'(desc_i.ix0) + (wide_t'(g_now) <<< NpipeLog2) + wide_t'(lane) - 1;
      u_lane = wide_t'(u0_now) + wide_t'(lane) - 1;
      col_a[lane] = ix_lane < 0 ? wide_t'(0) : (ix_lane > nx - 1 ? nx - 1 : ix_lane);
      col_b[lane] = ix_lane + 1 < 0 ? wide_t'(0) : (ix_lane + 1 > nx - 1 ? nx - 1 : ix_lane + 1);
      col_a[lane] = col_a[lane] - wide_t'(desc_i.col_base);
      col_b[lane] = col_b[lane] - wide_t'(desc_i.col_base);

      // Clamp a tiled strip's lanes to the staged columns
      // Its window ends one brick past its tile, and the slots beyond hold no voxels of the
      // block. Lanes there are never owned, and no owned sample takes them as gradient
      // neighbours.
      if (desc_i.partial) begin
        if (col_a[lane] < 0) col_a[lane] = '0;
        if (col_b[lane] < 0) col_b[lane] = '0;
        if (col_a[lane] > wide_t'(desc_i.col_last)) col_a[lane] = wide_t'(desc_i.col_last);
        if (col_b[lane] > wide_t'(desc_i.col_last)) col_b[lane] = wide_t'(desc_i.col_last);
      end
      exists[lane] = beam_exists && u_lane + wide_t'(desc_i.x_round) >= 0 &&
          u_lane + wide_t'(desc_i.x_round) <= nx - 1;
      owned[lane] = exists[lane] && beam_owned && u_lane >= wide_t'(desc_i.own_u_first) &&
          u_lane <= wide_t'(desc_i.own_u_last);
      if (desc_i.trigger_only) begin
        col_a[lane] = '0;
        col_b[lane] = '0;
      end
    end
    if (desc_i.trigger_only) begin
      row_a = '0;
      row_b = '0;
    end
  end

  // Read the staged half and register the slot
  assign read_o      = issue_group;
  assign read_half_o = desc_i.half;

  // Bound each lane's footprint, x0 - 1 to x0 + 2 on every axis after clamping
  // Rows and slices are saturated to the staged span, and a footprint that runs past the
  // block's own brick row or layer is named in the mask of neighbouring bricks.
  always_comb begin
    row_lo = iy - 1 < 0 ? wide_t'(0) : (iy - 1 > ny - 1 ? ny - 1 : iy - 1);
    row_hi = iy + 2 < 0 ? wide_t'(0) : (iy + 2 > ny - 1 ? ny - 1 : iy + 2);
    brick_y = wide_t'(desc_i.y_base) + (desc_i.reverse ? wide_t'(0) : wide_t'(1));
    row_near_lo = row_lo < brick_y;
    row_near_hi = row_hi >= brick_y + wide_t'(BRICK_W);
    row_lo = row_lo - wide_t'(desc_i.y_base);
    row_hi = row_hi - wide_t'(desc_i.y_base);
    if (row_lo < 0) row_lo = '0;
    if (row_hi > wide_t'(SB_SPAN - 1)) row_hi = wide_t'(SB_SPAN - 1);

    near_mask = '0;
    for (int dz = -1; dz <= 1; dz++) begin
      for (int dy = -1; dy <= 1; dy++) begin
        logic z_in;
        logic y_in;
        int   dz_object;
        z_in = dz == 0 || (dz < 0 && desc_i.layer_near[0]) || (dz > 0 && desc_i.layer_near[1]);
        y_in = dy == 0 || (dy < 0 && row_near_lo) || (dy > 0 && row_near_hi);
        dz_object = job_cfg_i.setup.dir_neg ? -dz : dz;
        if (z_in && y_in) near_mask[3*(dz_object+1)+dy+1] = 1'b1;
      end
    end

    for (int unsigned lane = 0; lane < LANES; lane++) begin
      wide_t ix_base;
      ix_base = wide_t'(desc_i.ix0) + (wide_t'(g_now) <<< NpipeLog2) + wide_t'(lane) - 1;
      col_lo[lane] = ix_base - 1 < 0 ? wide_t'(0) : (ix_base - 1 > nx - 1 ? nx - 1 : ix_base - 1);
      col_hi[lane] = ix_base + 2 < 0 ? wide_t'(0) : (ix_base + 2 > nx - 1 ? nx - 1 : ix_base + 2);
      col_lo[lane] = col_lo[lane] - wide_t'(desc_i.col_base);
      col_hi[lane] = col_hi[lane] - wide_t'(desc_i.col_base);
      // Guard lanes feed only gradients, so their footprint is kept inside the staging
      if (col_lo[lane] < 0) col_lo[lane] = '0;
      if (col_hi[lane] < 0) col_hi[lane] = '0;
      if (col_lo[lane] > wide_t'(StagedCols - 1)) begin
        col_lo[lane] = wide_t'(StagedCols - 1);
      end
      if (col_hi[lane] > wide_t'(StagedCols - 1)) begin
        col_hi[lane] = wide_t'(StagedCols - 1);
      end
      if (desc_i.partial && col_lo[lane] > wide_t'(desc_i.col_last)) begin
        col_lo[lane] = wide_t'(desc_i.col_last);
      end
      if (desc_i.partial && col_hi[lane] > wide_t'(desc_i.col_last)) begin
        col_hi[lane] = wide_t'(desc_i.col_last);
      end
    end

    if (desc_i.trigger_only) begin
      row_lo    = '0;
      row_hi    = '0;
      near_mask = '0;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        col_lo[lane] = '0;
        col_hi[lane] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slot_valid_o <= 1'b0;
    else slot_valid_o <= emit;
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      slot_meta_o    <= meta;
      slot_weights_o <= desc_i.weights;
      slot_row_a_o   <= 3'(row_a);
      slot_row_b_o   <= 3'(row_b);
      slot_slice_a_o <= desc_i.slice_a;
      slot_slice_b_o <= desc_i.slice_b;
      slot_row_lo_o <= 3'(row_lo);
      slot_row_hi_o <= 3'(row_hi);
      slot_slice_lo_o <= desc_i.trigger_only ? 3'd0 : desc_i.slice_lo;
      slot_slice_hi_o <= desc_i.trigger_only ? 3'd0 : desc_i.slice_hi;
      slot_near_o <= near_mask;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        slot_col_a_o[lane]  <= COL_W'(col_a[lane]);
        slot_col_b_o[lane]  <= COL_W'(col_b[lane]);
        slot_exists_o[lane] <= issue_group && exists[lane];
        slot_owned_o[lane]  <= issue_group && owned[lane];
        slot_col_lo_o[lane] <= COL_W'(col_lo[lane]);
        slot_col_hi_o[lane] <= COL_W'(col_hi[lane]);
      end
    end
  end

  // Fields read elsewhere
  logic unused_inputs;
  assign unused_inputs = ^job_cfg_i;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_group |-> staged_i[desc_i.half])
  else $error("group issued before its voxels were staged");

  assert property (@(posedge clk_i) disable iff (!rst_ni) emit && meta.kind != TOK_SCRUB |->
                   strip_told_q || issue_group && !meta.owns_centre)
  else $error("owned group, strip token or report before the strip descriptor");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (issue_group || desc_pop_o) && dark |->
                   staged_i[desc_i.half] && !live_i[desc_i.half])
  else $error("group of a live block issued before its strip descriptor");

  initial begin
    assert (RingRows == (1 << RowW) && RowW < ACC_ROW_W)
    else $fatal(1, "accumulator ring size not a power of two below 2^ACC_ROW_W");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
                   strip_valid_o && !strip_ready_i |=> strip_valid_o && $stable(
      strip_o
  ))
  else $error("strip descriptor changed while waiting");

  // Check that a requested write-back bubble follows within the bubble spacing
  int unsigned extra_wait_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) extra_wait_q <= 0;
    else if (abort_i || !scrub_extra_q || (issue_token && token_kind == TOK_SCRUB))
      extra_wait_q <= 0;
    else extra_wait_q <= extra_wait_q + 1;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) extra_wait_q < ScrubGap)
  else $error("requested scrub write-back bubble not issued");

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_group |-> !hazard)
  else $error("ray passes closer than four cycles");

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_group |->
                   row_a >= 0 && row_b <= wide_t'(SB_SPAN - 1))
  else $error("beam cell outside the staged rows");

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_group && !desc_i.partial |->
                   col_a[0] >= 0 && col_b[LANES-1] < wide_t'(4 * ((CFG.strip_w + 14) / 4)))
  else $error("lane cell outside the staged columns");

  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_group && group_done &&
                   !plane_done |-> (desc_i.reverse ? v_now > desc_i.v_last :
                   v_now < desc_i.v_last))
  else $error("beam walk overran the plane");

  // Check the groups left out
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_group |->
                   ((dropped >> g_now) & Groups'(1)) == '0 && !centre_wait)
  else $error("group issued that was left out or waits for its centre beam");
`endif

endmodule
