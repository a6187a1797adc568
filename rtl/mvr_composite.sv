// Compositor

module mvr_composite #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  mvr_pkg::job_cfg_t                               job_i,
    input  logic                                            job_start_i,
    input  logic                                            abort_i,
    // Shaded samples and tokens
    input  logic                                            in_valid_i,
    input  mvr_pkg::lane_meta_t                             in_meta_i,
    input  mvr_pkg::lane_shade_t                            in_shade_i       [  CFG.npipe],
    // Strip descriptors
    input  logic                                            strip_desc_valid_i,
    output logic                                            strip_desc_ready_o,
    input  mvr_pkg::strip_desc_t                            strip_desc_i,
    // Accumulator ring
    output logic                 [  mvr_pkg::ACC_ROW_W-1:0] rows_ready_o,
    // Opaque flags
    input  logic                                            opq_query_valid_i,
    output logic                                            opq_query_ready_o,
    input  mvr_pkg::bp_coord_t                              opq_query_v_i,
    input  logic                 [mvr_pkg::STRIP_SEQ_W-1:0] opq_query_seq_i,
    output logic                                            opq_rsp_valid_o,
    output logic                 [             CFG.strip_w-1:0] opq_rsp_rays_o,
    output logic                                            opq_strip_done_o,
    output logic                 [mvr_pkg::STRIP_SEQ_W-1:0] opq_strip_done_seq_o,
    // Issue stage's questions
    input  logic                                            drop_query_valid_i,
    input  logic                                            drop_query_refresh_i,
    input  mvr_pkg::bp_coord_t                              drop_query_v_i,
    input  logic                 [mvr_pkg::STRIP_SEQ_W-1:0] drop_query_seq_i,
    output logic                                            drop_query_ready_o,
    output logic                                            drop_rsp_valid_o,
    // Base-plane writes
    output axi_req_t                                        bp_req_o,
    input  axi_rsp_t                                        bp_rsp_i,
    output logic                                            bp_writes_done_o,
    output logic                 [                    31:0] bp_signature_o,
    output logic                                            bp_axi_error_o,
    // Partial-result reads
    output axi_req_t                                        part_req_o,
    input  axi_rsp_t                                        part_rsp_i,
    output mvr_pkg::ecc_event_t                             part_evt_o,
    output logic                                            abort_done_o,
    output logic                                            poison_used_o,
    // Error events, two banks per lane
    output mvr_pkg::ecc_event_t                             ecc_acc_o        [2*CFG.npipe],
    output mvr_pkg::ecc_event_t                             ecc_opq_o,
    output mvr_pkg::ecc_event_t                             ecc_need_map_o
);

  import mvr_pkg::*;

  localparam int unsigned Npipe = CFG.npipe;
  localparam int unsigned StripW = CFG.strip_w;
  localparam int unsigned Groups = StripW / Npipe;
  localparam int unsigned GroupW = Groups > 1 ? $clog2(Groups) : 1;
  localparam int unsigned RingRows = 2 * CFG.max_dim;
  localparam int unsigned RowW = $clog2(RingRows);
  localparam int unsigned RayW = 4 * ACC_W;
  localparam int unsigned WordW = Groups * RayW;
  localparam int unsigned Parts = Groups % 2 == 0 ? 2 : 1;
  localparam int unsigned BufDepth = 4;

  // Pipeline stages: sample in, pass word at StWord, ray state at StBase, new alpha from
  // StEarly, colour read at StColor, merge into the row at StResult, row write at StWrite
  // The pass word waits one stage more when the read latency is odd, to keep StWrite odd.
  // A pass read and a row write in the same cycle then always fall in different banks.
  // Bank requests are registered once before the RAMs, so data returns a stage after the
  // RAM latency.
  localparam int unsigned StData = RAM_READ_LATENCY + 1;
  localparam int unsigned StWord = StData + 1;
  localparam int unsigned StBase = StWord + StData % 2;
  localparam int unsigned StEarly = StBase + 4;
  localparam int unsigned StColor = StBase + 6;
  localparam int unsigned StResult = StBase + 7;
  localparam int unsigned StWrite = StResult + 1;

  typedef logic [RowW-1:0] row_t;
  typedef logic [WordW-1:0] word_t;
  typedef logic [Groups-1:0] groups_t;

  typedef struct packed {
    logic                   valid;
    tok_kind_e              kind;
    row_t                   row;
    logic [GroupW-1:0]      group;
    logic [PLANE_W-1:0]     m;
    logic                   first;
    logic                   last;
    logic [STRIP_SEQ_W-1:0] seq;
    bp_coord_t              u0;
  } ctl_t;

  // ---------------------------------------------------------------------
  // Job copies
  // ---------------------------------------------------------------------

  // Copy the job fields that samples and row writes read
  // The copies lag the job by a cycle. A job's first sample enters at least a cycle after
  // its start, and the blend and the writer read these copies stages later still.
  render_mode_e mode_q;
  chan_t threshold_q;
  bp_coord_t bp_width_q;
  bp_coord_t bp_last_q;
  logic composite_q;
  logic trail_high_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mode_q       <= MODE_COMPOSITE;
      threshold_q  <= '0;
      bp_width_q   <= '0;
      bp_last_q    <= '0;
      composite_q  <= 1'b1;
      trail_high_q <= 1'b0;
    end else begin
      mode_q       <= job_i.desc.mode;
      threshold_q  <= job_i.desc.threshold;
      bp_width_q   <= job_i.setup.bp_width;
      bp_last_q    <= job_i.setup.bp_height - 1'b1;
      composite_q  <= job_i.desc.mode == MODE_COMPOSITE;
      trail_high_q <= job_i.setup.sy >= 0;
    end
  end

  // ---------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------

  ctl_t ctl_q[StWrite+1];
  logic aborting_q;
  logic flush;
  logic [StWrite:0] is_group;
  logic first_in;
  logic continues;

  assign flush = abort_i || aborting_q;

  for (genvar stage = 0; stage <= StWrite; stage++) begin : g_is_group
    assign is_group[stage] = ctl_q[stage].valid && ctl_q[stage].kind == TOK_GROUP;
  end

  // Find pass boundaries: a pass is a run of groups of one row on one plane
  assign first_in = is_group[0] && !(is_group[1] && ctl_q[1].row == ctl_q[0].row &&
      ctl_q[1].m == ctl_q[0].m);
  assign continues = is_group[0] && is_group[1] && ctl_q[1].row == ctl_q[0].row &&
      ctl_q[1].m == ctl_q[0].m;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage <= StWrite; stage++) ctl_q[stage] <= '0;
    end else begin
      ctl_q[0] <= '{
          valid: in_valid_i && !flush,
          kind: in_meta_i.kind,
          row: row_t'(in_meta_i.acc_row),
          group: GroupW'(in_meta_i.group),
          m: in_meta_i.m,
          first: 1'b0,
          last: 1'b0,
          seq: in_meta_i.strip_seq,
          u0: in_meta_i.u0
      };
      ctl_q[1] <= ctl_q[0];
      ctl_q[1].first <= first_in;
      ctl_q[1].valid <= ctl_q[0].valid && !flush;
      ctl_q[2] <= ctl_q[1];
      ctl_q[2].last <= !continues;
      ctl_q[2].valid <= ctl_q[1].valid && !flush;
      for (int unsigned stage = 3; stage <= StWrite; stage++) begin
        ctl_q[stage] <= ctl_q[stage-1];
        ctl_q[stage].valid <= ctl_q[stage-1].valid && !flush;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Trailing edges for the early strip stop
  // ---------------------------------------------------------------------

  groups_t asm_groups_q;
  bp_coord_t write_u_first;
  logic judge_write;
  row_t write_row;
  bp_coord_t judge_v;
  logic [StripW-1:0] rays_behind;
  logic signed [EDGE_W-1:0] floor_bound;
  logic strip_gone;
  logic [Npipe-1:0] in_take;

  for (genvar lane = 0; lane < Npipe; lane++) begin : g_take
    assign in_take[lane] = in_shade_i[lane].take;
  end

  mvr_co_bounds #(
      .CFG        (CFG),
      .STAGE_WRITE(StWrite)
  ) u_bounds (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush),
      .job_i          (job_i),
      .desc_valid_i   (strip_desc_valid_i),
      .desc_ready_i   (strip_desc_ready_o),
      .desc_i         (strip_desc_i),
      .in_valid_i     (in_valid_i),
      .in_meta_i      (in_meta_i),
      .in_take_i      (in_take),
      .judge_i        (judge_write),
      .judge_row_i    (write_row),
      .judge_seq_i    (ctl_q[StWrite].seq),
      .judge_groups_i (asm_groups_q),
      .judge_u_first_i(write_u_first),
      .judge_v_o      (judge_v),
      .rays_behind_o  (rays_behind),
      .floor_bound_o  (floor_bound),
      .strip_gone_o   (strip_gone)
  );

  // ---------------------------------------------------------------------
  // Fresh bits, write buffer and bank use
  // ---------------------------------------------------------------------

  groups_t fresh_q[RingRows];
  logic [BufDepth-1:0] buf_valid_q;
  row_t buf_row_q[BufDepth];
  word_t asm_q[Npipe];
  row_t asm_row_q;
  logic asm_valid_q;

  logic write_valid;
  logic read_now;
  row_t read_row;
  logic direct;
  logic push;
  logic retire;
  logic [$clog2(BufDepth)-1:0] retire_slot;
  logic [$clog2(BufDepth)-1:0] push_slot;
  logic push_hit;
  logic drain_read;
  row_t drain_row;
  logic drain_unwritten;
  logic drain_wanted;
  groups_t fresh_in;
  logic written_q;
  logic [1:0] bank_busy;
  logic [BufDepth-1:0] buf_blocked;
  logic [BufDepth-1:0] buf_hit_write;
  logic [BufDepth-1:0] buf_hit_drain;
  logic [BufDepth-1:0] buf_hit_read;
  logic row_freed;
  row_t freed_row;
  logic opaque_write;
  logic row_settled;
  logic load_valid;
  logic [ACC_ROW_W-1:0] load_position;
  logic [StripW*64-1:0] load_pixels;
  logic load_go;
  row_t load_row;
  word_t load_words[Npipe];
  logic load_poison;

  assign load_row = row_t'(load_position);

  // Split a loaded row into the lanes' words
  always_comb begin
    for (int unsigned lane = 0; lane < Npipe; lane++) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        load_words[lane][group*RayW+:RayW] = load_pixels[(group*Npipe+lane)*RayW+:RayW];
      end
    end
  end

  // Look up the fresh bits of an arriving row, with this cycle's updates
  // The lookup is registered beside the row so that no ring-wide select lies in front of
  // the bank controls.
  always_comb begin
    fresh_in = fresh_q[row_t'(in_meta_i.acc_row)];
    if (write_valid && write_row == row_t'(in_meta_i.acc_row)) fresh_in = fresh_in & ~asm_groups_q;
    if (flush || (row_freed && freed_row == row_t'(in_meta_i.acc_row))) fresh_in = '1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) written_q <= 1'b0;
    else written_q <= fresh_in != '1;
  end

  // Issue a pass read only when some group of the row is in the RAM: a row still in the
  // write buffer, or written in this cycle, is taken from there instead
  // Bank accesses leave out the abort input, which reaches them only in its own cycle. Such
  // an access is harmless because the abort resets the fresh bits, the write buffer and the
  // drain, and the input then stays off the paths to the bank controls.
  assign read_now = first_in && !aborting_q && written_q && buf_hit_read == '0 &&
      !(write_valid && write_row == ctl_q[0].row);
  assign read_row = ctl_q[0].row;
  assign write_valid = is_group[StWrite] && ctl_q[StWrite].last && !aborting_q;
  assign write_row = ctl_q[StWrite].row;

  // The read owns its bank, so a write that meets it waits in the buffer
  assign direct = write_valid && !(read_now && read_row[0] == write_row[0]);
  assign push = write_valid && !direct;

  // A buffered row is held while a pass read of the same row is in flight
  always_comb begin
    for (int unsigned slot = 0; slot < BufDepth; slot++) begin
      buf_hit_write[slot] = buf_valid_q[slot] && buf_row_q[slot] == write_row;
      buf_hit_drain[slot] = buf_valid_q[slot] && buf_row_q[slot] == drain_row;
      buf_hit_read[slot]  = buf_valid_q[slot] && buf_row_q[slot] == ctl_q[0].row;
      buf_blocked[slot]   = is_group[0] && first_in && ctl_q[0].row == buf_row_q[slot];
      for (int unsigned stage = 1; stage < StData; stage++) begin
        if (is_group[stage] && ctl_q[stage].first && ctl_q[stage].row == buf_row_q[slot]) begin
          buf_blocked[slot] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    bank_busy = '0;
    if (read_now) bank_busy[read_row[0]] = 1'b1;
    if (direct) bank_busy[write_row[0]] = 1'b1;
    retire = 1'b0;
    retire_slot = '0;
    for (int unsigned slot = 0; slot < BufDepth; slot++) begin
      if (!retire && buf_valid_q[slot] && !buf_blocked[slot] && !bank_busy[buf_row_q[slot][0]] &&
          !(direct && buf_hit_write[slot])) begin
        retire = 1'b1;
        retire_slot = slot[$clog2(BufDepth)-1:0];
      end
    end
    if (retire) bank_busy[buf_row_q[retire_slot][0]] = 1'b1;
    drain_read = drain_wanted && !bank_busy[drain_row[0]] && buf_hit_drain == '0;
    if (drain_read) bank_busy[drain_row[0]] = 1'b1;
    load_go = load_valid && !bank_busy[load_row[0]];
    push_hit   = 1'b0;
    push_slot  = '0;
    for (int unsigned slot = 0; slot < BufDepth; slot++) begin
      if (buf_hit_write[slot]) begin
        push_hit  = 1'b1;
        push_slot = slot[$clog2(BufDepth)-1:0];
      end
    end
    if (!push_hit) begin
      for (int unsigned slot = BufDepth; slot > 0; slot--) begin
        if (!buf_valid_q[slot-1] || (retire && 32'(retire_slot) == slot - 1)) begin
          push_slot = $clog2(BufDepth)'(slot - 1);
        end
      end
    end
  end

  // Keep one buffered word per row, the newest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q <= '0;
      for (int unsigned slot = 0; slot < BufDepth; slot++) buf_row_q[slot] <= '0;
    end else if (flush) begin
      buf_valid_q <= '0;
    end else begin
      if (retire) buf_valid_q[retire_slot] <= 1'b0;
      if (direct) buf_valid_q <= buf_valid_q & ~buf_hit_write & ~(BufDepth'(retire) << retire_slot);
      if (push) begin
        buf_valid_q[push_slot] <= 1'b1;
        buf_row_q[push_slot]   <= write_row;
      end
    end
  end

  // Mark groups written, and whole rows fresh again once drained
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned row = 0; row < RingRows; row++) fresh_q[row] <= '1;
    end else if (flush) begin
      for (int unsigned row = 0; row < RingRows; row++) fresh_q[row] <= '1;
    end else begin
      if (write_valid) fresh_q[write_row] <= fresh_q[write_row] & ~asm_groups_q;
      if (row_freed) fresh_q[freed_row] <= '1;
      if (load_go) fresh_q[load_row] <= '0;
    end
  end

  // ---------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------

  logic [StData-1:0] read_issue_q;
  row_t lookup_row;
  logic drain_bank;
  groups_t drain_data_fresh;
  groups_t merge_fresh;
  logic [StData:1] capture;
  word_t drain_word[Npipe];
  groups_t lane_opaque[Npipe];
  logic [StripW-1:0] rays_opaque;
  logic [Npipe-1:0] lane_taken;
  logic [Npipe-1:0] lane_poison;
  logic [Npipe-1:0] read_poison;
  logic ahead_poison;

  assign merge_fresh = fresh_q[ctl_q[StData].row];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_issue_q <= '0;
    else read_issue_q <= {read_issue_q[StData-2:0], read_now};
  end

  // Note writes of a row whose pass read is in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture <= '0;
    end else begin
      capture[1] <= write_valid && ctl_q[0].row == write_row;
      for (int unsigned stage = 2; stage <= StData; stage++) begin
        capture[stage] <= capture[stage-1] || (write_valid && ctl_q[stage-1].row == write_row);
      end
    end
  end

  // Split the control pipeline into fields for the lanes
  row_t stage_row[StWrite+1];
  logic [GroupW-1:0] stage_group[StWrite+1];
  logic [StWrite:0] stage_first;

  for (genvar stage = 0; stage <= StWrite; stage++) begin : g_stage
    assign stage_row[stage]   = ctl_q[stage].row;
    assign stage_group[stage] = ctl_q[stage].group;
    assign stage_first[stage] = ctl_q[stage].first;
  end

  for (genvar lane = 0; lane < Npipe; lane++) begin : g_lane
    ecc_event_t ecc[2];

    mvr_co_lane #(
        .CFG         (CFG),
        .LANE        (lane),
        .STAGE_DATA  (StData),
        .STAGE_WORD  (StWord),
        .STAGE_BASE  (StBase),
        .STAGE_EARLY (StEarly),
        .STAGE_COLOR (StColor),
        .STAGE_RESULT(StResult),
        .STAGE_WRITE (StWrite),
        .BUF_DEPTH   (BufDepth)
    ) u_lane (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .mode_i           (mode_q),
        .threshold_i      (threshold_q),
        .bp_width_i       (bp_width_q),
        .flush_i          (flush),
        .shade_i          (in_shade_i[lane]),
        .is_group_i       (is_group),
        .row_i            (stage_row),
        .group_i          (stage_group),
        .first_i          (stage_first),
        .read_issue_i     (read_issue_q[StData-1]),
        .capture_i        (capture[StData]),
        .merge_fresh_i    (merge_fresh),
        .asm_valid_i      (asm_valid_q),
        .asm_row_i        (asm_row_q),
        .read_now_i       (read_now),
        .read_row_i       (read_row),
        .write_valid_i    (write_valid),
        .direct_i         (direct),
        .write_row_i      (write_row),
        .retire_i         (retire),
        .retire_slot_i    (retire_slot),
        .push_i           (push),
        .push_slot_i      (push_slot),
        .buf_valid_i      (buf_valid_q),
        .buf_row_i        (buf_row_q),
        .drain_read_i     (drain_read),
        .drain_unwritten_i(drain_unwritten),
        .drain_row_i      (drain_row),
        .load_go_i        (load_go),
        .load_row_i       (load_row),
        .load_word_i      (load_words[lane]),
        .drain_bank_i     (drain_bank),
        .drain_fresh_i    (drain_data_fresh),
        .drain_word_o     (drain_word[lane]),
        .write_u_first_i  (write_u_first),
        .asm_o            (asm_q[lane]),
        .opaque_o         (lane_opaque[lane]),
        .read_poison_o    (read_poison[lane]),
        .taken_o          (lane_taken[lane]),
        .poison_o         (lane_poison[lane]),
        .ecc_o            (ecc)
    );

    assign ecc_acc_o[2*lane]   = ecc[0];
    assign ecc_acc_o[2*lane+1] = ecc[1];
  end

  // Track the row being assembled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_valid_q  <= 1'b0;
      asm_row_q    <= '0;
      asm_groups_q <= '0;
    end else if (flush) begin
      asm_valid_q <= 1'b0;
    end else if (is_group[StResult]) begin
      asm_valid_q <= 1'b1;
      asm_row_q <= ctl_q[StResult].row;
      asm_groups_q <= (ctl_q[StResult].first ? '0 : asm_groups_q) |
          (groups_t'(1) << ctl_q[StResult].group);
    end else if (ctl_q[StResult].valid && (ctl_q[StResult].kind == TOK_STRIP_END ||
                                           ctl_q[StResult].kind == TOK_JOB_END)) begin
      asm_valid_q <= 1'b0;
    end
  end

  // Find taken samples whose footprint meets a poisoned brick of the next layer
  mvr_co_ahead #(
      .CFG    (CFG),
      .LATENCY(StBase + 2)
  ) u_ahead (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .flush_i   (flush),
      .px_i      (job_i.setup.px),
      .in_valid_i(in_valid_i),
      .in_meta_i (in_meta_i),
      .taken_i   (lane_taken),
      .poison_o  (ahead_poison),
      .ecc_o     (ecc_need_map_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) poison_used_o <= 1'b0;
    else poison_used_o <= |lane_poison || |read_poison || load_poison || ahead_poison;
  end

  // Note bank reads whose error events have not yet left
  // A read's event leaves RAM_READ_LATENCY + 2 cycles after the read, so an abort ends only
  // once no read is that recent. Every event then counts for the aborted job.
  logic bank_read;
  logic [RAM_READ_LATENCY-1:0] bank_read_q;
  logic events_idle;

  assign bank_read = read_now || (drain_read && !drain_unwritten);
  assign events_idle = !bank_read && bank_read_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) bank_read_q <= '0;
    else bank_read_q <= {bank_read_q[RAM_READ_LATENCY-2:0], bank_read};
  end

  // ---------------------------------------------------------------------
  // Strips and base plane
  // ---------------------------------------------------------------------

  mvr_co_strips #(
      .CFG       (CFG),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .STAGE_DATA(StData)
  ) u_strips (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .job_i            (job_i),
      .job_start_i      (job_start_i),
      .abort_i          (abort_i),
      .aborting_o       (aborting_q),
      .desc_valid_i     (strip_desc_valid_i),
      .desc_ready_o     (strip_desc_ready_o),
      .desc_i           (strip_desc_i),
      .strip_end_i      (ctl_q[StWrite].valid && ctl_q[StWrite].kind == TOK_STRIP_END),
      .job_end_i        (ctl_q[StWrite].valid && ctl_q[StWrite].kind == TOK_JOB_END),
      .end_row_i        (ctl_q[StWrite].row),
      .end_u0_i         (ctl_q[StWrite].u0),
      .end_seq_i        (ctl_q[StWrite].seq),
      .drain_wanted_o   (drain_wanted),
      .drain_read_i     (drain_read),
      .drain_row_o      (drain_row),
      .drain_unwritten_o(drain_unwritten),
      .lookup_row_o     (lookup_row),
      .lookup_fresh_i   (fresh_q[lookup_row]),
      .drain_bank_o     (drain_bank),
      .drain_fresh_o    (drain_data_fresh),
      .drain_word_i     (drain_word),
      .row_freed_o      (row_freed),
      .freed_row_o      (freed_row),
      .load_valid_o     (load_valid),
      .load_position_o  (load_position),
      .load_pixels_o    (load_pixels),
      .load_go_i        (load_go),
      .load_poison_o    (load_poison),
      .rows_ready_o     (rows_ready_o),
      .bp_req_o         (bp_req_o),
      .bp_rsp_i         (bp_rsp_i),
      .bp_writes_done_o (bp_writes_done_o),
      .bp_signature_o   (bp_signature_o),
      .bp_axi_error_o   (bp_axi_error_o),
      .part_req_o       (part_req_o),
      .part_rsp_i       (part_rsp_i),
      .part_evt_o       (part_evt_o),
      .abort_done_o     (abort_done_o),
      .events_idle_i    (events_idle)
  );

  // ---------------------------------------------------------------------
  // Opaque flags
  // ---------------------------------------------------------------------

  logic query_valid;
  logic query_known;
  row_t query_row;
  logic [STRIP_SEQ_W-1:0] query_seq;
  logic rsp_valid;

  // Number the row's rays across the strip
  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        rays_opaque[group*Npipe+lane] = lane_opaque[lane][group];
      end
    end
  end

  assign opaque_write = write_valid && composite_q && rays_opaque != '0;
  assign judge_write = write_valid && composite_q;
  assign row_settled = (rays_opaque | rays_behind) == '1;
  assign write_u_first = ctl_q[StWrite].u0 - bp_coord_t'(32'(ctl_q[StWrite].group) * Npipe);

  // Take the fetch's and the issue stage's questions
  mvr_co_flag_port #(
      .CFG(CFG)
  ) u_flag_port (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .in_valid_i       (in_valid_i),
      .in_meta_i        (in_meta_i),
      .fetch_valid_i    (opq_query_valid_i),
      .fetch_ready_o    (opq_query_ready_o),
      .fetch_v_i        (opq_query_v_i),
      .fetch_seq_i      (opq_query_seq_i),
      .fetch_rsp_valid_o(opq_rsp_valid_o),
      .drop_valid_i     (drop_query_valid_i),
      .drop_refresh_i   (drop_query_refresh_i),
      .drop_v_i         (drop_query_v_i),
      .drop_seq_i       (drop_query_seq_i),
      .drop_ready_o     (drop_query_ready_o),
      .drop_rsp_valid_o (drop_rsp_valid_o),
      .query_valid_o    (query_valid),
      .query_known_o    (query_known),
      .query_row_o      (query_row),
      .query_seq_o      (query_seq),
      .rsp_valid_i      (rsp_valid)
  );

  mvr_co_opaque #(
      .CFG(CFG)
  ) u_opaque (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .bp_last_i    (bp_last_q),
      .strip_valid_i(strip_desc_valid_i && strip_desc_ready_o),
      .strip_i      (strip_desc_i),
      .strip_end_i  (ctl_q[StWrite].valid && ctl_q[StWrite].kind == TOK_STRIP_END),
      .strip_end_seq_i(ctl_q[StWrite].seq),
      .judge_i      (judge_write),
      .judge_seq_i  (ctl_q[StWrite].seq),
      .judge_v_i    (judge_v),
      .judge_settled_i(row_settled),
      .judge_floor_i(floor_bound),
      .judge_gone_i (strip_gone),
      .trail_high_i (trail_high_q),
      .set_i        (opaque_write),
      .set_row_i    (write_row),
      .set_seq_i    (ctl_q[StWrite].seq),
      .set_rays_i   (rays_opaque),
      .clear_i      (row_freed),
      .clear_row_i  (freed_row),
      .query_valid_i   (query_valid),
      .query_known_i   (query_known),
      .query_row_i     (query_row),
      .query_seq_i     (query_seq),
      .rsp_valid_o     (rsp_valid),
      .rsp_rays_o      (opq_rsp_rays_o),
      .strip_done_o    (opq_strip_done_o),
      .strip_done_seq_o(opq_strip_done_seq_o),
      .ecc_o           (ecc_opq_o)
  );

  logic unused_inputs;
  assign unused_inputs = ^{in_meta_i, job_i.ring_slot, load_position[ACC_ROW_W-1:RowW]};

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

`ifndef SYNTHESIS
  word_t shadow_q[RingRows][Npipe];
  acc_t alpha_shadow_q[RingRows][Groups][Npipe];
  logic [3*ACC_W-1:0] color_shadow_q[RingRows][Groups][Npipe];
  acc_t early_alpha_at[Npipe];
  logic [RayW-1:0] result_at[Npipe];
  logic [1:0] bank_uses[2];
  logic ray_poisoned_q[RingRows][Groups][Npipe];
  groups_t pass_poisoned[Npipe];
  groups_t drain_poisoned[Npipe];
  groups_t pass_fed[Npipe];

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      bank_uses[bank] = 2'(read_now && read_row[0] == bank[0]) +
          2'(direct && write_row[0] == bank[0]) +
          2'(retire && buf_row_q[retire_slot][0] == bank[0]) +
          2'(drain_read && drain_row[0] == bank[0] && !drain_unwritten) +
          2'(load_go && load_row[0] == bank[0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid) begin
      for (int unsigned lane = 0; lane < Npipe; lane++) shadow_q[write_row][lane] <= asm_q[lane];
    end
    if (load_go) begin
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        shadow_q[load_row][lane] <= load_words[lane];
      end
    end
  end

  function automatic word_t shadow_masked(word_t shadow, groups_t fresh);
    word_t word;
    word = shadow;
    for (int unsigned group = 0; group < Groups; group++) begin
      if (fresh[group]) word[group*RayW+:RayW] = '0;
    end
    return word;
  endfunction

  // Compare a word with the last write group by group
  // A group in an uncorrectable half may also read as zero, which is how such a half is used.
  function automatic logic word_matches(word_t word, word_t shadow, groups_t fresh,
                                        groups_t poisoned);
    word_t expected;
    expected = shadow_masked(shadow, fresh);
    for (int unsigned group = 0; group < Groups; group++) begin
      if (word[group*RayW+:RayW] != expected[group*RayW+:RayW] &&
          !(poisoned[group] && word[group*RayW+:RayW] == '0))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  for (genvar lane = 0; lane < Npipe; lane++) begin : g_check
    logic [Parts-1:0] part_poison[2];

    assign early_alpha_at[lane] = g_lane[lane].u_lane.early_alpha[0];
    assign result_at[lane] = g_lane[lane].u_lane.result;
    assign part_poison[0] = g_lane[lane].u_lane.g_bank[0].part_poison;
    assign part_poison[1] = g_lane[lane].u_lane.g_bank[1].part_poison;

    // Find the groups that a read took from an uncorrectable half
    always_comb begin
      for (int unsigned group = 0; group < Groups; group++) begin
        pass_poisoned[lane][group] = read_issue_q[StData-1] &&
            part_poison[ctl_q[StData].row[0]][group/(Groups/Parts)];
        drain_poisoned[lane][group] = part_poison[drain_bank][group/(Groups/Parts)];
      end
    end

    // Find the rays whose pass word lost its last write to such a half
    always_comb begin
      word_t expected;
      expected = shadow_masked(shadow_q[ctl_q[StData].row][lane], merge_fresh);
      for (int unsigned group = 0; group < Groups; group++) begin
        pass_fed[lane][group] = pass_poisoned[lane][group] &&
            !(write_valid && write_row == ctl_q[StData].row) &&
            g_lane[lane].u_lane.merged[group*RayW+:RayW] != expected[group*RayW+:RayW];
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        is_group[StData] && ctl_q[StData].first && !flush &&
        !(write_valid && write_row == ctl_q[StData].row) |->
        word_matches(
        g_lane[lane].u_lane.merged, shadow_q[ctl_q[StData].row][lane], merge_fresh, pass_poisoned[lane]
    ))
    else $error("lane %0d: pass read of row %0d missed a write in flight", lane, ctl_q[StData].row);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_strips.drain_live_q[StData] && !flush && drain_data_fresh != '1 |->
        drain_word[lane] == shadow_masked(
        shadow_q[u_strips.drain_row_q[StData]][lane], drain_data_fresh | drain_poisoned[lane]
    ))
    else $error("lane %0d: drained row %0d differs from its last write", lane,
             u_strips.drain_row_q[StData]);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        is_group[StBase] && !flush &&
        !ray_poisoned_q[ctl_q[StBase].row][ctl_q[StBase].group][lane] |->
        g_lane[lane].u_lane.state_alpha == ((is_group[StEarly] && ctl_q[StEarly].row == ctl_q[StBase].row &&
        ctl_q[StEarly].group == ctl_q[StBase].group) ? early_alpha_at[lane] :
        alpha_shadow_q[ctl_q[StBase].row][ctl_q[StBase].group][lane]))
    else
      $error(
          "lane %0d: alpha of ray (row %0d, group %0d) not forwarded",
          lane,
          ctl_q[StBase].row,
          ctl_q[StBase].group
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        is_group[StColor] && !flush &&
        !ray_poisoned_q[ctl_q[StColor].row][ctl_q[StColor].group][lane] |->
        g_lane[lane].u_lane.color_ray ==
        color_shadow_q[ctl_q[StColor].row][ctl_q[StColor].group][lane])
    else
      $error(
          "lane %0d: colour of ray (row %0d, group %0d) not forwarded",
          lane,
          ctl_q[StColor].row,
          ctl_q[StColor].group
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        is_group[StEarly] && !flush &&
        !ray_poisoned_q[ctl_q[StEarly].row][ctl_q[StEarly].group][lane] |->
        g_lane[lane].u_lane.early_alpha[0] >=
        alpha_shadow_q[ctl_q[StEarly].row][ctl_q[StEarly].group][lane] &&
        g_lane[lane].u_lane.early_alpha[0] <= ACC_ONE)
    else $error("lane %0d: ray alpha decreased or passed one", lane);
  end

  // Follow every ray's alpha and colour as the samples leave the blend
  // A ray whose pass word took zero from an uncorrectable half no longer follows its samples,
  // so the forwarding checks leave it out until its row drains.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      for (int unsigned row = 0; row < RingRows; row++) begin
        for (int unsigned group = 0; group < Groups; group++) begin
          for (int unsigned lane = 0; lane < Npipe; lane++) begin
            alpha_shadow_q[row][group][lane] <= '0;
            color_shadow_q[row][group][lane] <= '0;
            ray_poisoned_q[row][group][lane] <= 1'b0;
          end
        end
      end
    end else begin
      if (is_group[StData] && ctl_q[StData].first) begin
        for (int unsigned group = 0; group < Groups; group++) begin
          for (int unsigned lane = 0; lane < Npipe; lane++) begin
            if (pass_fed[lane][group]) ray_poisoned_q[ctl_q[StData].row][group][lane] <= 1'b1;
          end
        end
      end
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        if (is_group[StEarly]) begin
          alpha_shadow_q[ctl_q[StEarly].row][ctl_q[StEarly].group][lane] <= early_alpha_at[lane];
        end
        if (is_group[StResult]) begin
          color_shadow_q[ctl_q[StResult].row][ctl_q[StResult].group][lane] <=
              result_at[lane][0+:3*ACC_W];
        end
      end
      if (row_freed) begin
        for (int unsigned group = 0; group < Groups; group++) begin
          for (int unsigned lane = 0; lane < Npipe; lane++) begin
            alpha_shadow_q[freed_row][group][lane] <= '0;
            color_shadow_q[freed_row][group][lane] <= '0;
            ray_poisoned_q[freed_row][group][lane] <= 1'b0;
          end
        end
      end
      if (load_go) begin
        for (int unsigned group = 0; group < Groups; group++) begin
          for (int unsigned lane = 0; lane < Npipe; lane++) begin
            alpha_shadow_q[load_row][group][lane] <=
                load_words[lane][group*RayW+3*ACC_W+:ACC_W];
            color_shadow_q[load_row][group][lane] <= load_words[lane][group*RayW+:3*ACC_W];
          end
        end
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_uses[bank] <= 2'd1)
    else $error("accumulator bank %0d accessed twice in one cycle", bank);
  end

  // A ray may return no sooner than four cycles after its previous sample
  for (genvar ahead = 1; ahead < 4; ahead++) begin : g_return_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(is_group[StBase] && is_group[StBase+ahead] &&
        ctl_q[StBase+ahead].row == ctl_q[StBase].row &&
        ctl_q[StBase+ahead].group == ctl_q[StBase].group))
    else
      $error(
          "ray (row %0d, group %0d) returned after %0d cycles",
          ctl_q[StBase].row,
          ctl_q[StBase].group,
          ahead
      );
  end

  // Check that passes starting here in adjacent cycles have rows of opposite parity
  // A pass starts at its first group to arrive, so the rule covers passes whose leading
  // groups carried no sample. It keeps at most three row writes in the buffer. Without it a
  // repeated empty cycle and two starts in one bank fill a buffer of any depth.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_in && !flush && is_group[1] && ctl_q[1].first |-> ctl_q[0].row[0] != ctl_q[1].row[0])
  else
    $error(
        "pass of row %0d starts right after a pass of row %0d of the same parity",
        $sampled(
            ctl_q[0].row
        ),
        $sampled(
            ctl_q[1].row
        )
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> push_hit || buf_valid_q != '1 || retire)
  else $error("accumulator write buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(buf_valid_q) <= 3)
  else
    $error(
        "%0d row writes wait in the buffer, more than the parity rule allows",
        $countones(
            $sampled(buf_valid_q)
        )
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni) load_go |-> fresh_q[load_row] == '1)
  else $error("partial result loaded into a row in use");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_group[0] && job_i.desc.supervolume |-> fresh_q[ctl_q[0].row] != '1 || flush)
  else $error("sample for row %0d before its partial result was loaded", $sampled(ctl_q[0].row));

  row_t head_row;
  assign head_row = lookup_row;

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(is_group[0] && ctl_q[0].row == head_row && u_strips.strip_valid))
  else $error("sample for row %0d while it waits to drain", $sampled(head_row));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_read |-> drain_row == head_row && u_strips.drain_fresh == fresh_q[head_row])
  else $error("drain read of a stale row");

  initial begin
    assert (StripW % Npipe == 0 && Groups <= 16 && RingRows == (1 << RowW))
    else $fatal(1, "unsupported strip width, lane count or ring size");
  end

  // Check the plane floor of the early strip stop: no group of a strip may come back to
  // a plane at or below 6 * SS planes before a plane already written
  logic floor_known_q;
  logic [STRIP_SEQ_W-1:0] floor_seq_q;
  int floor_plane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      floor_known_q <= 1'b0;
    end else if (flush) begin
      floor_known_q <= 1'b0;
    end else if (write_valid) begin
      if (!floor_known_q || floor_seq_q != ctl_q[StWrite].seq ||
          int'(ctl_q[StWrite].m) - 6 * (1 << job_i.desc.ss_log2) > floor_plane_q) begin
        floor_plane_q <= int'(ctl_q[StWrite].m) - 6 * (1 << job_i.desc.ss_log2);
      end
      floor_known_q <= 1'b1;
      floor_seq_q   <= ctl_q[StWrite].seq;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   write_valid && floor_known_q && floor_seq_q == ctl_q[StWrite].seq |->
                   int'(ctl_q[StWrite].m) > floor_plane_q)
  else $error("group of plane %0d below the strip's plane floor %0d", ctl_q[StWrite].m,
              floor_plane_q);
`endif

endmodule
