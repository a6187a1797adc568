// Early strip stop bounds

module mvr_co_bounds #(
    parameter  mvr_pkg::cfg_t CFG         = mvr_pkg::CFG_DEFAULT,
    parameter  int unsigned   STAGE_WRITE = 13,
    localparam int unsigned   ROW_W       = $clog2(2 * CFG.max_dim),
    localparam int unsigned   GROUPS      = CFG.strip_w / CFG.npipe
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           flush_i,
    input  mvr_pkg::job_cfg_t                              job_i,
    // Strip descriptors
    input  logic                                           desc_valid_i,
    input  logic                                           desc_ready_i,
    input  mvr_pkg::strip_desc_t                           desc_i,
    // Samples entering the compositor
    input  logic                                           in_valid_i,
    input  mvr_pkg::lane_meta_t                            in_meta_i,
    input  logic                [           CFG.npipe-1:0] in_take_i,
    // Row written, with its groups and first ray
    input  logic                                           judge_i,
    input  logic                [               ROW_W-1:0] judge_row_i,
    input  logic                [mvr_pkg::STRIP_SEQ_W-1:0] judge_seq_i,
    input  logic                [              GROUPS-1:0] judge_groups_i,
    input  mvr_pkg::bp_coord_t                             judge_u_first_i,
    // Judgement of the written row
    output mvr_pkg::bp_coord_t                             judge_v_o,
    output logic                [         CFG.strip_w-1:0] rays_behind_o,
    output logic signed         [  mvr_pkg::EDGE_W-1:0]    floor_bound_o,
    output logic                                           strip_gone_o
);

  import mvr_pkg::*;

  localparam int unsigned Npipe = CFG.npipe;
  localparam int unsigned StripW = CFG.strip_w;
  localparam int unsigned RingRows = 2 * CFG.max_dim;
  localparam int unsigned StWrite = STAGE_WRITE;

  typedef logic [ROW_W-1:0] row_t;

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
  pos_t dax_q;
  pos_t day_q;
  logic [1:0] ss_log2_q;
  logic sx_neg_q;
  logic sy_neg_q;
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
    x_end = (DIM_W + 1)'(desc_i.subvol.org_x) + (DIM_W + 1)'(desc_i.subvol.size_x);
    y_end = (DIM_W + 1)'(desc_i.subvol.org_y) + (DIM_W + 1)'(desc_i.subvol.size_y);
    z_end = (DIM_W + 1)'(desc_i.subvol.org_z) + (DIM_W + 1)'(desc_i.subvol.size_z);
    bounds_new = bounds_whole;
    if (desc_i.partial) begin
      bounds_new.x_edge  = sx_neg ? edge_t'(desc_i.subvol.org_x) : edge_t'(x_end);
      bounds_new.x_round = sx_neg ? desc_i.subvol.org_x == '0 :
          x_end == (DIM_W + 1)'(job_i.setup.px);
      bounds_new.y_edge  = sy_neg ? edge_t'(desc_i.subvol.org_y) : edge_t'(y_end);
      bounds_new.y_round = sy_neg ? desc_i.subvol.org_y == '0 :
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
    end else if (flush_i) begin
      bounds_read_q  <= '0;
      bounds_write_q <= '0;
      bounds_count_q <= '0;
    end else begin
      if (desc_valid_i && desc_ready_i) bounds_write_q <= bounds_write_q + 1'b1;
      if (bounds_pop) bounds_read_q <= bounds_read_q + 1'b1;
      bounds_count_q <= bounds_count_q + (BoundsW + 1)'(desc_valid_i && desc_ready_i) -
          (BoundsW + 1)'(bounds_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_valid_i && desc_ready_i) begin
      bounds_fifo_q[bounds_write_q] <= bounds_new;
      bounds_seq_q[bounds_write_q]  <= desc_i.strip_seq;
    end
  end

  // Copy the shear steps and signs that samples read
  // The copies lag the job by a cycle, which is safe because a job's first sample enters
  // at least a cycle after its start. Strip descriptors still read the job itself.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dax_q     <= '0;
      day_q     <= '0;
      ss_log2_q <= '0;
      sx_neg_q  <= 1'b0;
      sy_neg_q  <= 1'b0;
    end else begin
      dax_q     <= job_i.setup.dax;
      day_q     <= job_i.setup.day;
      ss_log2_q <= job_i.desc.ss_log2;
      sx_neg_q  <= sx_neg;
      sy_neg_q  <= sy_neg;
    end
  end

  // Step the floor back 6 * SS planes from the sample's plane
  assign floor_step_x = ((dax_q <<< 2) + (dax_q <<< 1)) <<< ss_log2_q;
  assign floor_step_y = ((day_q <<< 2) + (day_q <<< 1)) <<< ss_log2_q;

  // Take the shear terms of this plane, the next one and the floor, with the strip's bounds
  // A strip without a descriptor in the queue is judged against the whole volume, which
  // finishes no ray that its subvolume would not.
  always_ff @(posedge clk_i) begin
    fx_here_q    <= in_meta_i.fx_exact;
    fy_here_q    <= in_meta_i.fy_exact;
    fx_next_q    <= in_meta_i.fx_exact + dax_q;
    fy_next_q    <= in_meta_i.fy_exact + day_q;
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
        (sy_neg_q ? edge_t'(v_in_q) + yr < bounds_q.y_edge :
         edge_t'(v_in_q) + yr >= bounds_q.y_edge);
    judge_in.row_left = sy_neg_q ? edge_t'(v_in_q) + yh < bounds_q.y_edge :
        edge_t'(v_in_q) + yh >= bounds_q.y_edge;
    judge_in.strip_gone = sx_neg_q ?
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

  // Find the rays of the written row behind the trailing edge
  edge_t ray_offset;
  edge_t ray_margin;

  assign ray_offset = judge_q[StWrite].ray_bound - edge_t'(judge_u_first_i);
  assign ray_margin = judge_q[StWrite].ray_limit - edge_t'(judge_u_first_i);

  always_comb begin
    for (int unsigned ray = 0; ray < StripW; ray++) begin
      if (judge_groups_i[ray/Npipe]) begin
        rays_behind_o[ray] = judge_q[StWrite].row_gone ||
            (sx_neg_q ? edge_t'(ray) < ray_offset : edge_t'(ray) >= ray_offset);
      end else begin
        rays_behind_o[ray] = judge_q[StWrite].row_left ||
            (sx_neg_q ? edge_t'(ray) < ray_margin : edge_t'(ray) >= ray_margin);
      end
    end
  end

  assign judge_v_o     = judge_q[StWrite].v;
  assign floor_bound_o = judge_q[StWrite].floor_bound;
  assign strip_gone_o  = judge_q[StWrite].strip_gone;

  logic unused_inputs;
  assign unused_inputs = ^{in_meta_i, in_take_i, judge_i, judge_row_i, judge_seq_i, desc_i.strip,
                           desc_i.u_first, desc_i.u_last, desc_i.v_first, desc_i.v_last,
                           desc_i.acc_row_first, desc_i.live, job_i.ring_slot};

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

`ifndef SYNTHESIS
  // Check every taken sample against its strip's trailing bounds
  bounds_t bounds_in;
  assign bounds_in = bounds_hit ? bounds_head : bounds_whole;

  always_ff @(posedge clk_i) begin
    if (rst_ni && !flush_i && in_valid_i && in_meta_i.kind == TOK_GROUP) begin
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        edge_t ray;
        edge_t x_cell;
        edge_t y_cell;
        ray    = edge_t'(in_meta_i.u0) + edge_t'(lane);
        x_cell = ray + to_edge(in_meta_i.fx_exact, bounds_in.x_round);
        y_cell = edge_t'(in_meta_i.v) + to_edge(in_meta_i.fy_exact, bounds_in.y_round);
        if (in_take_i[lane] &&
            ((sx_neg ? x_cell < bounds_in.x_edge : x_cell >= bounds_in.x_edge) ||
             (sy_neg ? y_cell < bounds_in.y_edge : y_cell >= bounds_in.y_edge) ||
             (PLANE_W + 1)'(in_meta_i.m) >= (PLANE_W + 1)'(bounds_in.plane_end))) begin
          $error("sample of ray (%0d, %0d) on plane %0d taken past its strip's bounds", ray,
                 in_meta_i.v, in_meta_i.m);
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
                   desc_valid_i && desc_ready_i |->
                   bounds_count_q < (BoundsW + 1)'(BoundsDepth) || bounds_pop)
  else $error("strip bounds queue overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
                   desc_valid_i && desc_i.partial |->
                   desc_i.subvol.size_x != '0 && desc_i.subvol.size_y != '0 &&
                   desc_i.subvol.size_z != '0 && x_end <= (DIM_W + 1)'(job_i.setup.px) &&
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
    end else if (flush_i) begin
      finished_known_q   <= '0;
      gone_known_q       <= 1'b0;
      floor_edge_known_q <= 1'b0;
    end else if (judge_i) begin
      finished_known_q[judge_row_i] <= 1'b1;
      finished_seq_q[judge_row_i]   <= judge_seq_i;
      finished_rays_q[judge_row_i]  <= rays_behind_o |
          (finished_known_q[judge_row_i] && finished_seq_q[judge_row_i] == judge_seq_i ?
           finished_rays_q[judge_row_i] : '0);
      if (judge_q[StWrite].strip_gone) begin
        gone_known_q <= 1'b1;
        gone_seq_q   <= judge_seq_i;
      end
      if (!floor_edge_known_q || floor_edge_seq_q != judge_seq_i ||
          (sy_neg ? judge_q[StWrite].floor_bound > floor_edge_q :
           judge_q[StWrite].floor_bound < floor_edge_q)) begin
        floor_edge_q <= judge_q[StWrite].floor_bound;
      end
      floor_edge_known_q <= 1'b1;
      floor_edge_seq_q   <= judge_seq_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && !flush_i && in_valid_i && in_meta_i.kind == TOK_GROUP) begin
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        logic [$clog2(StripW)-1:0] ray;
        row_t row;
        ray = $clog2(StripW)'(32'(in_meta_i.group) * Npipe + lane);
        row = row_t'(in_meta_i.acc_row);
        if (in_take_i[lane]) begin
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
`endif

endmodule
