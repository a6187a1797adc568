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
    output mvr_pkg::ecc_event_t                             ecc_opq_o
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

  typedef logic signed [EDGE_W-1:0] edge_t;

  typedef struct packed {
    bp_coord_t v;
    logic      row_gone;
    logic      row_left;
    logic      strip_gone;
    edge_t     ray_bound;
    edge_t     ray_limit;
    edge_t     floor_bound;
  } judge_t;

  // Trailing bounds of a strip's subvolume
  // A position is rounded at the volume's own edges and truncated at inner tile edges.
  // The plane bound is the first plane past the owned planes.
  typedef struct packed {
    edge_t                  x_edge;
    logic                   x_round;
    edge_t                  y_edge;
    logic                   y_round;
    logic [PLANE_W-1:0]     plane_end;
  } bounds_t;

  localparam int unsigned BoundsDepth = 8;
  localparam int unsigned BoundsW = $clog2(BoundsDepth);

  bounds_t bounds_fifo_q[BoundsDepth];
  logic [STRIP_SEQ_W-1:0] bounds_seq_q[BoundsDepth];
  logic [BoundsW-1:0] bounds_read_q;
  logic [BoundsW-1:0] bounds_write_q;
  logic [BoundsW:0] bounds_count_q;
  bounds_t bounds_new;
  bounds_t bounds_whole;
  bounds_t bounds_head;
  logic bounds_hit;
  logic bounds_pop;
  bounds_t bounds_q;
  logic [DIM_W:0] x_end;
  logic [DIM_W:0] y_end;
  logic [DIM_W:0] z_end;

  pos_t fx_here_q;
  pos_t fy_here_q;
  pos_t fx_next_q;
  pos_t fy_next_q;
  pos_t fx_floor_q;
  pos_t fy_floor_q;
  bp_coord_t v_in_q;
  bp_coord_t u_first_in_q;
  logic [PLANE_W-1:0] m_in_q;
  judge_t judge_q[1:StWrite];
  pos_t floor_step_x;
  pos_t floor_step_y;
  logic sx_neg;
  logic sy_neg;
  edge_t nx_edge;
  edge_t ny_edge;
  edge_t xh;
  edge_t yh;
  edge_t xr;
  edge_t yr;
  edge_t xf;
  edge_t yf;
  logic past_planes;
  judge_t judge_in;

  assign sx_neg  = job_i.setup.sx < 0;
  assign sy_neg  = job_i.setup.sy < 0;
  assign nx_edge = edge_t'(job_i.setup.px);
  assign ny_edge = edge_t'(job_i.setup.py);

  // Round to the nearest ray at a volume edge, truncate at an inner tile edge
  function automatic edge_t to_edge(pos_t position, logic round);
    return round ? edge_t'(pos_round(position)) : edge_t'(position >>> POS_FRAC);
  endfunction

  // Find the trailing bounds of a new strip
  // A plain strip takes the whole volume, whatever its descriptor's subvolume field holds.
  always_comb begin
    bounds_whole = '{
        x_edge: sx_neg ? '0 : nx_edge,
        x_round: 1'b1,
        y_edge: sy_neg ? '0 : ny_edge,
        y_round: 1'b1,
        plane_end: PLANE_W'(job_i.setup.pz) << job_i.desc.ss_log2
    };
    x_end = (DIM_W + 1)'(strip_desc_i.subvol.org_x) + (DIM_W + 1)'(strip_desc_i.subvol.size_x);
    y_end = (DIM_W + 1)'(strip_desc_i.subvol.org_y) + (DIM_W + 1)'(strip_desc_i.subvol.size_y);
    z_end = (DIM_W + 1)'(strip_desc_i.subvol.org_z) + (DIM_W + 1)'(strip_desc_i.subvol.size_z);
    bounds_new = bounds_whole;
    if (strip_desc_i.partial) begin
      bounds_new.x_edge  = sx_neg ? edge_t'(strip_desc_i.subvol.org_x) : edge_t'(x_end);
      bounds_new.x_round = sx_neg ? strip_desc_i.subvol.org_x == '0 :
          x_end == (DIM_W + 1)'(job_i.setup.px);
      bounds_new.y_edge  = sy_neg ? edge_t'(strip_desc_i.subvol.org_y) : edge_t'(y_end);
      bounds_new.y_round = sy_neg ? strip_desc_i.subvol.org_y == '0 :
          y_end == (DIM_W + 1)'(job_i.setup.py);
      if (z_end != (DIM_W + 1)'(job_i.setup.pz)) begin
        bounds_new.plane_end = (PLANE_W'(z_end) << job_i.desc.ss_log2) +
            (PLANE_W'(1 << job_i.desc.ss_log2) >> 1);
      end
    end
  end

  // Queue the bounds of the strips announced, up to the strip entering the lanes
  assign bounds_head = bounds_fifo_q[bounds_read_q];
  assign bounds_hit = bounds_count_q != '0 && bounds_seq_q[bounds_read_q] == in_meta_i.strip_seq;
  assign bounds_pop = in_valid_i && in_meta_i.kind == TOK_STRIP_END && bounds_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bounds_read_q  <= '0;
      bounds_write_q <= '0;
      bounds_count_q <= '0;
    end else if (flush) begin
      bounds_read_q  <= '0;
      bounds_write_q <= '0;
      bounds_count_q <= '0;
    end else begin
      if (strip_desc_valid_i && strip_desc_ready_o) bounds_write_q <= bounds_write_q + 1'b1;
      if (bounds_pop) bounds_read_q <= bounds_read_q + 1'b1;
      bounds_count_q <= bounds_count_q + (BoundsW + 1)'(strip_desc_valid_i && strip_desc_ready_o) -
          (BoundsW + 1)'(bounds_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (strip_desc_valid_i && strip_desc_ready_o) begin
      bounds_fifo_q[bounds_write_q] <= bounds_new;
      bounds_seq_q[bounds_write_q]  <= strip_desc_i.strip_seq;
    end
  end

  // Step the floor back 6 * SS planes from the sample's plane
  assign floor_step_x = ((job_i.setup.dax <<< 2) + (job_i.setup.dax <<< 1)) <<< job_i.desc.ss_log2;
  assign floor_step_y = ((job_i.setup.day <<< 2) + (job_i.setup.day <<< 1)) <<< job_i.desc.ss_log2;

  // Take the shear terms of this plane, the next one and the floor, with the strip's bounds
  // A strip without a descriptor in the queue is judged against the whole volume, which
  // finishes no ray that its subvolume would not.
  always_ff @(posedge clk_i) begin
    fx_here_q    <= in_meta_i.fx_exact;
    fy_here_q    <= in_meta_i.fy_exact;
    fx_next_q    <= in_meta_i.fx_exact + job_i.setup.dax;
    fy_next_q    <= in_meta_i.fy_exact + job_i.setup.day;
    fx_floor_q   <= in_meta_i.fx_exact - floor_step_x;
    fy_floor_q   <= in_meta_i.fy_exact - floor_step_y;
    v_in_q       <= in_meta_i.v;
    u_first_in_q <= in_meta_i.u0 - bp_coord_t'(32'(in_meta_i.group) * Npipe);
    m_in_q       <= in_meta_i.m;
    bounds_q     <= bounds_hit ? bounds_head : bounds_whole;
  end

  // Round them to rays and rows and compare with the bounds
  // The next plane judges the rays of the groups that the row's write carries. Other rays
  // of the row may still get a sample of this plane from a later pass, as when a bubble
  // splits a pass, so they are judged on this plane and never by the last-plane rule.
  always_comb begin
    xh = to_edge(fx_here_q, bounds_q.x_round);
    yh = to_edge(fy_here_q, bounds_q.y_round);
    xr = to_edge(fx_next_q, bounds_q.x_round);
    yr = to_edge(fy_next_q, bounds_q.y_round);
    xf = to_edge(fx_floor_q, bounds_q.x_round);
    yf = to_edge(fy_floor_q, bounds_q.y_round);
    past_planes = (PLANE_W + 1)'(m_in_q) + 1'b1 >= (PLANE_W + 1)'(bounds_q.plane_end);
    judge_in.v = v_in_q;
    judge_in.row_gone = past_planes ||
        (sy_neg ? edge_t'(v_in_q) + yr < bounds_q.y_edge : edge_t'(v_in_q) + yr >= bounds_q.y_edge);
    judge_in.row_left = sy_neg ? edge_t'(v_in_q) + yh < bounds_q.y_edge :
        edge_t'(v_in_q) + yh >= bounds_q.y_edge;
    judge_in.strip_gone = sx_neg ?
        edge_t'(u_first_in_q) + edge_t'(StripW - 1) + xf < bounds_q.x_edge :
        edge_t'(u_first_in_q) + xf >= bounds_q.x_edge;
    judge_in.ray_bound = bounds_q.x_edge - xr;
    judge_in.ray_limit = bounds_q.x_edge - xh;
    judge_in.floor_bound = bounds_q.y_edge - yf;
  end

  always_ff @(posedge clk_i) begin
    judge_q[1] <= judge_in;
    for (int unsigned stage = 2; stage <= StWrite; stage++) judge_q[stage] <= judge_q[stage-1];
  end

  // ---------------------------------------------------------------------
  // Fresh bits, write buffer and bank use
  // ---------------------------------------------------------------------

  groups_t fresh_q[RingRows];
  logic [BufDepth-1:0] buf_valid_q;
  row_t buf_row_q[BufDepth];
  word_t asm_q[Npipe];
  row_t asm_row_q;
  logic asm_valid_q;
  groups_t asm_groups_q;

  logic write_valid;
  row_t write_row;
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
  logic judge_write;
  logic row_settled;
  logic [StripW-1:0] rays_behind;
  logic signed [EDGE_W-1:0] ray_offset;
  logic signed [EDGE_W-1:0] ray_margin;
  bp_coord_t write_u_first;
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
  logic [Npipe-1:0] lane_poison;
  logic [Npipe-1:0] read_poison;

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
        .mode_i           (job_i.desc.mode),
        .threshold_i      (job_i.desc.threshold),
        .bp_width_i       (job_i.setup.bp_width),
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
    end else if (ctl_q[StResult].valid && ctl_q[StResult].kind != TOK_GROUP &&
                 ctl_q[StResult].kind != TOK_SCRUB) begin
      asm_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) poison_used_o <= 1'b0;
    else poison_used_o <= |lane_poison || |read_poison || load_poison;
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

  logic query_valid_q;
  logic query_known_q;
  row_t query_row_q;
  logic [STRIP_SEQ_W-1:0] query_seq_q;
  logic query_drop;
  logic query_fetch;
  logic query_both;
  logic drop_turn_q;
  logic [RAM_READ_LATENCY:0] query_fetch_q;
  logic [RAM_READ_LATENCY:0] query_drop_q;
  bp_coord_t query_v;
  logic [STRIP_SEQ_W-1:0] query_seq;
  logic rsp_valid;
  logic in_known_q;
  logic [STRIP_SEQ_W-1:0] in_seq_q;
  row_t in_base_q;
  row_t in_base;

  // Number the row's rays across the strip
  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        rays_opaque[group*Npipe+lane] = lane_opaque[lane][group];
      end
    end
  end

  assign opaque_write = write_valid && job_i.desc.mode == MODE_COMPOSITE && rays_opaque != '0;
  assign judge_write = write_valid && job_i.desc.mode == MODE_COMPOSITE;

  // Find the rays of the written row behind the trailing edge
  assign ray_offset = judge_q[StWrite].ray_bound - edge_t'(write_u_first);
  assign ray_margin = judge_q[StWrite].ray_limit - edge_t'(write_u_first);

  always_comb begin
    for (int unsigned ray = 0; ray < StripW; ray++) begin
      if (asm_groups_q[ray/Npipe]) begin
        rays_behind[ray] = judge_q[StWrite].row_gone ||
            (sx_neg ? edge_t'(ray) < ray_offset : edge_t'(ray) >= ray_offset);
      end else begin
        rays_behind[ray] = judge_q[StWrite].row_left ||
            (sx_neg ? edge_t'(ray) < ray_margin : edge_t'(ray) >= ray_margin);
      end
    end
  end

  assign row_settled = (rays_opaque | rays_behind) == '1;
  assign write_u_first = ctl_q[StWrite].u0 - bp_coord_t'(32'(ctl_q[StWrite].group) * Npipe);

  // Note the ring row of beam 0 of the strip entering
  // The fetch names a row by its strip and beam, and only the strip now arriving can be
  // translated. A query for any other strip answers not opaque.
  assign in_base = row_t'(in_meta_i.acc_row) - row_t'(in_meta_i.v);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_known_q <= 1'b0;
      in_seq_q   <= '0;
      in_base_q  <= '0;
    end else if (flush) begin
      in_known_q <= 1'b0;
    end else if (in_valid_i && in_meta_i.kind == TOK_GROUP) begin
      in_known_q <= 1'b1;
      in_seq_q   <= in_meta_i.strip_seq;
      in_base_q  <= in_base;
    end
  end

  // Take the fetch's and the issue stage's questions in turn when both ask
  // A refresh of a beam the issue stage already holds waits for a cycle without a fetch
  // question.
  assign query_both = opq_query_valid_i && drop_query_valid_i && !drop_query_refresh_i;
  assign opq_query_ready_o = !(query_both && drop_turn_q);
  assign drop_query_ready_o = !opq_query_valid_i || (query_both && drop_turn_q);
  assign query_fetch = opq_query_valid_i && opq_query_ready_o;
  assign query_drop = drop_query_valid_i && drop_query_ready_o;
  assign query_v = query_fetch ? opq_query_v_i : drop_query_v_i;
  assign query_seq = query_fetch ? opq_query_seq_i : drop_query_seq_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drop_turn_q <= 1'b0;
    else if (query_both) drop_turn_q <= !drop_turn_q;
  end

  // Register the query with its asker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_valid_q <= 1'b0;
      query_known_q <= 1'b0;
      query_fetch_q <= '0;
      query_drop_q  <= '0;
    end else begin
      query_valid_q <= query_fetch || query_drop;
      query_known_q <= in_known_q && !flush && query_seq == in_seq_q;
      query_fetch_q <= {query_fetch_q[RAM_READ_LATENCY-1:0], query_fetch};
      query_drop_q  <= {query_drop_q[RAM_READ_LATENCY-1:0], query_drop};
    end
  end

  // Register the query's ring row
  // The ring holds a power of two rows, so the sum wraps by itself.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_row_q <= '0;
      query_seq_q <= '0;
    end else begin
      query_row_q <= in_base_q + row_t'(query_v);
      query_seq_q <= query_seq;
    end
  end

  // Send each answer to the side that asked
  // The askers' own delay lines drive the valids, which match the flags' answer exactly.
  assign opq_rsp_valid_o  = query_fetch_q[RAM_READ_LATENCY];
  assign drop_rsp_valid_o = query_drop_q[RAM_READ_LATENCY];

  mvr_co_opaque #(
      .CFG(CFG)
  ) u_opaque (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .bp_height_i  (job_i.setup.bp_height),
      .strip_valid_i(strip_desc_valid_i && strip_desc_ready_o),
      .strip_i      (strip_desc_i),
      .strip_end_i  (ctl_q[StWrite].valid && ctl_q[StWrite].kind == TOK_STRIP_END),
      .strip_end_seq_i(ctl_q[StWrite].seq),
      .judge_i      (judge_write),
      .judge_seq_i  (ctl_q[StWrite].seq),
      .judge_v_i    (judge_q[StWrite].v),
      .judge_settled_i(row_settled),
      .judge_floor_i(judge_q[StWrite].floor_bound),
      .judge_gone_i (judge_q[StWrite].strip_gone),
      .trail_high_i (!sy_neg),
      .set_i        (opaque_write),
      .set_row_i    (write_row),
      .set_seq_i    (ctl_q[StWrite].seq),
      .set_rays_i   (rays_opaque),
      .clear_i      (row_freed),
      .clear_row_i  (freed_row),
      .query_valid_i   (query_valid_q),
      .query_known_i   (query_known_q),
      .query_row_i     (query_row_q),
      .query_seq_i     (query_seq_q),
      .rsp_valid_o     (rsp_valid),
      .rsp_rays_o      (opq_rsp_rays_o),
      .strip_done_o    (opq_strip_done_o),
      .strip_done_seq_o(opq_strip_done_seq_o),
      .ecc_o           (ecc_opq_o)
  );

  logic unused_inputs;
  assign unused_inputs = ^{in_meta_i, query_v, job_i.ring_slot,
                           load_position[ACC_ROW_W-1:RowW], rsp_valid};

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

`ifndef SYNTHESIS
  // Check that each answer comes back with its asker
  logic [RAM_READ_LATENCY:0] query_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) query_sent_q <= '0;
    else query_sent_q <= {query_sent_q[RAM_READ_LATENCY-1:0], query_fetch || query_drop};
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid == query_sent_q[RAM_READ_LATENCY])
  else $error("flag answer without its question");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(query_fetch && query_drop))
  else $error("flag port took both questions in one cycle");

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

  // Check every taken sample against its strip's trailing bounds
  bounds_t bounds_in;
  assign bounds_in = bounds_hit ? bounds_head : bounds_whole;

  always_ff @(posedge clk_i) begin
    if (rst_ni && !flush && in_valid_i && in_meta_i.kind == TOK_GROUP) begin
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        edge_t ray;
        edge_t x_cell;
        edge_t y_cell;
        ray    = edge_t'(in_meta_i.u0) + edge_t'(lane);
        x_cell = ray + to_edge(in_meta_i.fx_exact, bounds_in.x_round);
        y_cell = edge_t'(in_meta_i.v) + to_edge(in_meta_i.fy_exact, bounds_in.y_round);
        if (in_shade_i[lane].take &&
            ((sx_neg ? x_cell < bounds_in.x_edge : x_cell >= bounds_in.x_edge) ||
             (sy_neg ? y_cell < bounds_in.y_edge : y_cell >= bounds_in.y_edge) ||
             (PLANE_W + 1)'(in_meta_i.m) >= (PLANE_W + 1)'(bounds_in.plane_end))) begin
          $error("sample of ray (%0d, %0d) on plane %0d taken past its strip's bounds", ray,
                 in_meta_i.v, in_meta_i.m);
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   strip_desc_valid_i && strip_desc_ready_o |->
                   bounds_count_q < (BoundsW + 1)'(BoundsDepth) || bounds_pop)
  else $error("strip bounds queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush)
                   strip_desc_valid_i && strip_desc_i.partial |->
                   strip_desc_i.subvol.size_x != '0 && strip_desc_i.subvol.size_y != '0 &&
                   strip_desc_i.subvol.size_z != '0 && x_end <= (DIM_W + 1)'(job_i.setup.px) &&
                   y_end <= (DIM_W + 1)'(job_i.setup.py) && z_end <= (DIM_W + 1)'(job_i.setup.pz))
  else $error("partial strip descriptor with a subvolume outside the volume");

  // Check that no ray, row or strip found finished by the bounds takes a later sample
  logic [StripW-1:0] finished_rays_q[RingRows];
  logic [STRIP_SEQ_W-1:0] finished_seq_q[RingRows];
  logic [RingRows-1:0] finished_known_q;
  logic gone_known_q;
  logic [STRIP_SEQ_W-1:0] gone_seq_q;
  logic floor_edge_known_q;
  logic [STRIP_SEQ_W-1:0] floor_edge_seq_q;
  edge_t floor_edge_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_known_q   <= '0;
      gone_known_q       <= 1'b0;
      floor_edge_known_q <= 1'b0;
    end else if (flush) begin
      finished_known_q   <= '0;
      gone_known_q       <= 1'b0;
      floor_edge_known_q <= 1'b0;
    end else if (judge_write) begin
      finished_known_q[write_row] <= 1'b1;
      finished_seq_q[write_row]   <= ctl_q[StWrite].seq;
      finished_rays_q[write_row]  <= rays_behind |
          (finished_known_q[write_row] && finished_seq_q[write_row] == ctl_q[StWrite].seq ?
           finished_rays_q[write_row] : '0);
      if (judge_q[StWrite].strip_gone) begin
        gone_known_q <= 1'b1;
        gone_seq_q   <= ctl_q[StWrite].seq;
      end
      if (!floor_edge_known_q || floor_edge_seq_q != ctl_q[StWrite].seq ||
          (sy_neg ? judge_q[StWrite].floor_bound > floor_edge_q :
           judge_q[StWrite].floor_bound < floor_edge_q)) begin
        floor_edge_q <= judge_q[StWrite].floor_bound;
      end
      floor_edge_known_q <= 1'b1;
      floor_edge_seq_q   <= ctl_q[StWrite].seq;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !flush && in_valid_i && in_meta_i.kind == TOK_GROUP) begin
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        logic [$clog2(StripW)-1:0] ray;
        row_t row;
        ray = $clog2(StripW)'(32'(in_meta_i.group) * Npipe + lane);
        row = row_t'(in_meta_i.acc_row);
        if (in_shade_i[lane].take) begin
          if (finished_known_q[row] && finished_seq_q[row] == in_meta_i.strip_seq &&
              finished_rays_q[row][ray]) begin
            $error("ray %0d of row %0d takes a sample on plane %0d after the bounds finished it",
                   in_meta_i.u0 + bp_coord_t'(lane), in_meta_i.v, in_meta_i.m);
          end
          if (gone_known_q && gone_seq_q == in_meta_i.strip_seq) begin
            $error("strip %0d takes a sample on plane %0d after no ray was left in its bounds",
                   in_meta_i.strip_seq, in_meta_i.m);
          end
          if (floor_edge_known_q && floor_edge_seq_q == in_meta_i.strip_seq &&
              (sy_neg ? edge_t'(in_meta_i.v) < floor_edge_q :
               edge_t'(in_meta_i.v) >= floor_edge_q)) begin
            $error("row %0d takes a sample on plane %0d behind its strip's floor", in_meta_i.v,
                   in_meta_i.m);
          end
        end
      end
    end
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
