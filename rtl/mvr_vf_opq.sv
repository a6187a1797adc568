// Opacity query of block commands

module mvr_vf_opq #(
    parameter  mvr_pkg::cfg_t CFG   = mvr_pkg::CFG_DEFAULT,
    localparam int unsigned   RAYS  = CFG.strip_w,
    localparam int unsigned   SLOTS = (CFG.strip_w + 14) / 4
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           flush_i,
    input  mvr_pkg::job_cfg_t                              job_cfg_i,
    // Block commands in
    input  logic                                           cmd_valid_i,
    output logic                                           cmd_ready_o,
    input  mvr_pkg::block_cmd_t                            cmd_i,
    input  logic                                           hold_i,
    // Block commands out, with the bricks to skip by their place in the window
    output logic                                           out_valid_o,
    input  logic                                           out_ready_i,
    output mvr_pkg::block_cmd_t                            out_o,
    output logic                [               SLOTS-1:0] out_skip_o,
    // Opaque flags of the compositor
    output logic                                           query_valid_o,
    output mvr_pkg::bp_coord_t                             query_v_o,
    output logic                [mvr_pkg::STRIP_SEQ_W-1:0] query_seq_o,
    input  logic                                           rsp_valid_i,
    input  logic                [                RAYS-1:0] rsp_rays_i,
    input  logic                                           strip_done_i,
    input  logic                [mvr_pkg::STRIP_SEQ_W-1:0] strip_done_seq_i,
    output logic                                           idle_o
);

  import mvr_pkg::*;

  localparam int unsigned PlaneW = PLANE_W + 2;
  localparam int unsigned ProdW = PlaneW + POS_W;
  localparam int unsigned CoordW = BP_COORD_W + 3;
  localparam int unsigned PendW = 4;
  localparam int unsigned SlotW = $clog2(SLOTS + 1);

  typedef enum logic [2:0] {
    StIdle,
    StRange,
    StBounds,
    StQuery,
    StWait,
    StBricks,
    StOut
  } state_e;

  typedef logic signed [CoordW-1:0] wide_t;

  state_e state_q;
  block_cmd_t cmd_q;
  logic [SLOTS-1:0] skip_q;
  logic [RAYS-1:0] opaque_q;
  logic [PendW-1:0] pending_q;
  logic started_q;
  wide_t v_q;
  wide_t v_last_q;
  wide_t edge_q[4];
  wide_t col_low_q;
  wide_t col_high_q;
  wide_t rays_last_q;
  logic [SlotW-1:0] slot_q;
  logic [SlotW-1:0] slots_q;

  logic accept;
  logic asked;
  logic wanted;
  logic strip_stopped;
  logic pending_done;

  // Query only blocks that fetch bricks in a composite job with term_skip
  assign wanted = job_cfg_i.desc.term_skip && job_cfg_i.desc.mode == MODE_COMPOSITE &&
      !cmd_i.flush && !cmd_i.empty;
  assign accept = cmd_valid_i && cmd_ready_o;

  // ---------------------------------------------------------------------
  // Plane offsets at the ends of the stream
  // ---------------------------------------------------------------------

  // A sample's footprint reaches one step past its interpolation cell on both sides, so
  // a plane one step outside pm_first .. pm_last can still read the layer's voxels. The
  // multiplier takes Fy and then Fx of both end planes on four cycles in a row.
  logic [1:0] mul_index_q;
  logic mul_busy_q;
  logic [2:0] mul_due_q;
  logic mul_in;
  logic mul_valid;
  logic [1:0] result_index_q;
  logic signed [PlaneW-1:0] mul_plane;
  pos_t mul_step;
  pos_t mul_base;
  logic signed [ProdW-1:0] product;
  logic signed [ProdW-1:0] offset;
  wide_t plane_cell;
  plane_idx_t mul_first;
  plane_idx_t mul_last;

  assign cmd_ready_o = state_q == StIdle && !flush_i && mul_due_q == '0;
  assign mul_in = (accept && wanted) || mul_busy_q;
  assign mul_first = mul_busy_q ? cmd_q.pm_first : cmd_i.pm_first;
  assign mul_last = mul_busy_q ? cmd_q.pm_last : cmd_i.pm_last;

  always_comb begin
    if (mul_index_q[0]) mul_plane = PlaneW'(mul_last) + PlaneW'(1 << job_cfg_i.desc.ss_log2);
    else mul_plane = PlaneW'(mul_first) - PlaneW'(1 << job_cfg_i.desc.ss_log2);
    mul_step = mul_index_q[1] ? job_cfg_i.setup.dax : job_cfg_i.setup.day;
  end

  mvr_mul #(
      .A_W   (PlaneW),
      .B_W   (POS_W),
      .SIGNED(1'b1)
  ) u_mul (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(mul_in),
      .a_i    (mul_plane),
      .b_i    (mul_step),
      .valid_o(mul_valid),
      .p_o    (product)
  );

  // Take the cell of each product, y first
  assign mul_base = result_index_q[1] ? job_cfg_i.setup.x0 + job_cfg_i.setup.ax0 :
      job_cfg_i.setup.y0 + job_cfg_i.setup.ay0;
  assign offset = ProdW'(mul_base) + product;
  assign plane_cell = wide_t'(offset >>> POS_FRAC);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_index_q    <= '0;
      mul_busy_q     <= 1'b0;
      mul_due_q      <= '0;
      result_index_q <= '0;
    end else begin
      if (mul_in) begin
        mul_index_q <= mul_index_q + 1'b1;
        mul_busy_q  <= mul_index_q != 2'd3;
      end
      mul_due_q <= mul_due_q + 3'(mul_in) - 3'(mul_valid);
      if (mul_valid) result_index_q <= result_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mul_valid) edge_q[result_index_q] <= plane_cell;
  end

  // ---------------------------------------------------------------------
  // Beams and rays the block can feed
  // ---------------------------------------------------------------------

  // A sample of ray (u, v) on plane m reads rows floor(v + Fy(m)) - 1 to + 2 and the
  // same columns around floor(u + Fx(m)). Both offsets are monotonic in m, so the end
  // planes bound the beams of the brick row and the rays of each brick column.
  wide_t brick_y;
  wide_t y_high;
  wide_t y_low;
  wide_t x_high;
  wide_t x_low;
  wide_t rows_first;
  wide_t rows_last;
  wide_t v_low;
  wide_t v_high;

  assign brick_y = wide_t'({cmd_q.brow, 2'b00});
  assign y_high = edge_q[0] > edge_q[1] ? edge_q[0] : edge_q[1];
  assign y_low = edge_q[0] > edge_q[1] ? edge_q[1] : edge_q[0];
  assign x_high = edge_q[2] > edge_q[3] ? edge_q[2] : edge_q[3];
  assign x_low = edge_q[2] > edge_q[3] ? edge_q[3] : edge_q[2];
  assign rows_first = cmd_q.partial ? wide_t'(cmd_q.v_first) : '0;
  assign rows_last = cmd_q.partial ? wide_t'(cmd_q.v_last) :
      wide_t'(job_cfg_i.setup.bp_height) - wide_t'(1);

  always_comb begin
    v_low  = brick_y - wide_t'(2) - y_high;
    v_high = brick_y + wide_t'(4) - y_low;
    if (v_low < rows_first) v_low = rows_first;
    if (v_high > rows_last) v_high = rows_last;
  end

  // Judge one brick column a cycle from the opaque rays of all queried beams
  wide_t brick_x;
  wide_t ray_low;
  wide_t ray_high;
  logic [RAYS-1:0] needed;
  logic column_opaque;

  always_comb begin
    brick_x  = wide_t'({cmd_q.bx_first + brick_idx_t'(slot_q), 2'b00});
    ray_low  = brick_x + col_low_q;
    ray_high = brick_x + col_high_q;
    if (ray_low < 0) ray_low = '0;
    if (ray_high > rays_last_q) ray_high = rays_last_q;
    needed = '0;
    for (int unsigned ray = 0; ray < RAYS; ray++) begin
      if (wide_t'(ray) >= ray_low && wide_t'(ray) <= ray_high) needed[ray] = 1'b1;
    end
    column_opaque = ray_low <= ray_high && (needed & ~opaque_q) == '0;
  end

  // ---------------------------------------------------------------------
  // Walk
  // ---------------------------------------------------------------------

  // Ask once no answer of an earlier block is still due
  assign asked = state_q == StQuery && !flush_i && (started_q || pending_q == '0);
  assign pending_done = pending_q == PendW'(rsp_valid_i) && !asked;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= StIdle;
      pending_q <= '0;
      started_q <= 1'b0;
      skip_q    <= '0;
      opaque_q    <= '0;
      slot_q      <= '0;
      v_q         <= '0;
      v_last_q    <= '0;
      col_low_q   <= '0;
      col_high_q  <= '0;
      rays_last_q <= '0;
    end else begin
      // Count answers due, also across an abort
      pending_q <= pending_q + PendW'(asked) - PendW'(rsp_valid_i);
      if (rsp_valid_i) opaque_q <= opaque_q & rsp_rays_i;

      if (flush_i) begin
        state_q <= StIdle;
      end else begin
        case (state_q)
          StIdle: begin
            if (accept) begin
              skip_q  <= '0;
              state_q <= wanted ? StRange : StOut;
            end
          end
          StRange: begin
            if (mul_valid && result_index_q == 2'd3) state_q <= StBounds;
          end
          // Wait for the slice buffer to take the block, so that the flags are as recent as
          // they can be when its bricks are read
          StBounds:
          if (!hold_i) begin
            v_q         <= v_low;
            v_last_q    <= v_high;
            col_low_q   <= -wide_t'(2) - x_high - wide_t'(cmd_q.u_first);
            col_high_q  <= wide_t'(4) - x_low - wide_t'(cmd_q.u_first);
            rays_last_q <= wide_t'(cmd_q.u_last) - wide_t'(cmd_q.u_first);
            slot_q      <= '0;
            started_q   <= 1'b0;
            opaque_q    <= '1;
            state_q     <= v_low > v_high ? StOut : StQuery;
          end
          StQuery: begin
            if (asked) begin
              started_q <= 1'b1;
              v_q <= v_q + wide_t'(1);
              if (v_q == v_last_q) state_q <= StWait;
            end
          end
          StWait: begin
            if (pending_done) state_q <= StBricks;
          end
          StBricks: begin
            skip_q[slot_q] <= column_opaque;
            slot_q <= slot_q + 1'b1;
            if (slot_q == slots_q - 1'b1) state_q <= StOut;
          end
          default: begin
            if (out_ready_i) state_q <= StIdle;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) cmd_q <= cmd_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) slots_q <= '0;
    else if (accept) slots_q <= SlotW'(cmd_i.bx_last - cmd_i.bx_first + 1'b1);
  end

  assign query_valid_o = asked;
  assign query_v_o = bp_coord_t'(v_q);
  assign query_seq_o = cmd_q.strip_seq;

  // Drop every brick of a strip whose rays are all opaque
  assign strip_stopped = job_cfg_i.desc.term_skip && strip_done_i &&
      strip_done_seq_i == cmd_q.strip_seq;

  assign out_valid_o = state_q == StOut && !flush_i;
  assign out_o = cmd_q;
  assign out_skip_o = cmd_q.flush || cmd_q.empty ? '0 : (strip_stopped ? '1 : skip_q);
  assign idle_o = state_q == StIdle && mul_due_q == '0;

  // Fields read elsewhere
  logic unused_cfg;
  assign unused_cfg = ^job_cfg_i;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StBounds |->
                   rows_last - rows_first < wide_t'(2 * CFG.max_dim))
  else $error("strip has more rows than the accumulator ring");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_i |-> pending_q != '0)
  else $error("opacity answer without a query");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q != '1)
  else $error("too many opacity queries outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> cmd_i.flush || cmd_i.empty ||
                   cmd_i.bx_last - cmd_i.bx_first < brick_idx_t'(SLOTS))
  else $error("brick window wider than the skip vector");

  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StRange |-> mul_due_q != '0)
  else $error("plane offsets lost");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_o
  ))
  else $error("block command changed before acceptance");

  // Multiplier bookkeeping, also the abort proof's invariants
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(mul_due_q) == $countones(
      u_mul.valid_q
  ))
  else $error("products due differ from the multiplier's pipeline");

  assert property (@(posedge clk_i) disable iff (!rst_ni) mul_busy_q == (mul_index_q != '0))
  else $error("multiplier busy out of step with its operand index");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mul_index_q == result_index_q + 2'(mul_due_q))
  else $error("product index out of step with the operand index");

  // Count the cycles of a flush
  int unsigned flush_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) flush_cycles <= 0;
    else if (!flush_i) flush_cycles <= 0;
    else flush_cycles <= flush_cycles + 1;
  end

  // Drain within three cycles of the multiplier's latency during a flush
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i && flush_cycles != 0 |->
                   state_q == StIdle)
  else $error("walk not stopped by a flush");

  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i && mul_busy_q |->
                   flush_cycles < 32'(mul_index_q))
  else $error("multiplier took a new command during a flush");

  for (genvar stage = 0; stage < mul_latency(PlaneW, POS_W, 1'b1); stage++) begin : g_mul_stage
    assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i && u_mul.valid_q[stage] |->
                     flush_cycles <= stage + 3)
    else $error("product still in the multiplier late in a flush");
  end
`endif

endmodule
