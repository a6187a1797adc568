// Brick address generation

module mvr_vf_addr #(
    parameter int unsigned WALK_DEPTH = 4
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                flush_i,
    input  mvr_pkg::job_cfg_t   job_cfg_i,
    // Block commands
    input  logic                cmd_valid_i,
    output logic                cmd_ready_o,
    input  mvr_pkg::block_cmd_t cmd_i,
    // Brick requests in block order
    output logic                req_valid_o,
    input  logic                req_ready_i,
    output mvr_pkg::vf_req_t    req_o,
    output logic                idle_o
);

  import mvr_pkg::*;

  localparam int unsigned IdxW = BRICK_IDX_W;
  localparam int unsigned PlaneW = 2 * IdxW;
  localparam int unsigned RowW = BRICK_ROW_W;
  localparam int unsigned RowLatency = mul_latency(IdxW, IdxW, 1'b0);
  localparam int unsigned LineLatency = mul_latency(PlaneW, IdxW, 1'b0);
  localparam int unsigned CountW = $clog2(WALK_DEPTH + 1);
  localparam int unsigned BrickAddrW = AXI_ADDR_W - 6;
  localparam int unsigned AddrLowW = BrickAddrW / 2;
  localparam int unsigned AddrHighW = BrickAddrW - AddrLowW;
  localparam int unsigned MapLowW = RowW / 2;
  localparam int unsigned MapHighW = RowW - MapLowW;

  // Block as it leaves the command, and as it is walked
  typedef struct packed {
    brick_idx_t  px;
    brick_idx_t  py;
    brick_idx_t  pz;
    brick_idx_t  bx_last;
    brick_idx_t  obj_x;
    brick_idx_t  obj_y;
    brick_idx_t  obj_z;
    neighbours_t near_valid;
    logic        fresh;
  } block_t;

  // The first brick's voxel address in bricks and its bitmap bit are held with the carry
  // into their upper half apart, so that no sum of the walk spans the whole width.
  typedef struct packed {
    block_t               block;
    logic [AddrHighW-1:0] addr_high;
    logic [ AddrLowW-1:0] addr_low;
    logic [          1:0] addr_carry;
    logic [     RowW-1:0] map_bit;
    logic                 map_carry;
    logic [     RowW-1:0] step_vox;
    logic [     RowW-1:0] step_map;
    logic [     RowW-1:0] stride_y;
    logic [     RowW-1:0] stride_z;
  } walk_t;

  // Grid sizes in object axes
  brick_idx_t grid_x;
  brick_idx_t grid_y;
  brick_idx_t grid_x_pad;
  brick_idx_t grid_z;
  brick_idx_t grid_py;
  brick_idx_t grid_pz;

  brick_idx_t cmd_x;
  brick_idx_t cmd_y;
  brick_idx_t cmd_z;

  assign grid_x = IdxW'((DIM_W'(job_cfg_i.desc.nx) + DIM_W'(3)) >> 2);
  assign grid_y = IdxW'((DIM_W'(job_cfg_i.desc.ny) + DIM_W'(3)) >> 2);
  assign grid_z = IdxW'((DIM_W'(job_cfg_i.desc.nz) + DIM_W'(3)) >> 2);
  assign grid_x_pad = (grid_x + 7) & ~IdxW'(7);

  // Map the block's first brick to object axes
  always_comb begin
    case (job_cfg_i.setup.major)
      AXIS_X: begin
        cmd_x = cmd_i.bz;
        cmd_y = cmd_i.bx_first;
        cmd_z = cmd_i.brow;
      end
      AXIS_Y: begin
        cmd_x = cmd_i.brow;
        cmd_y = cmd_i.bz;
        cmd_z = cmd_i.bx_first;
      end
      default: begin
        cmd_x = cmd_i.bx_first;
        cmd_y = cmd_i.brow;
        cmd_z = cmd_i.bz;
      end
    endcase
  end

  // Find the permuted grid of rows and layers
  always_comb begin
    case (job_cfg_i.setup.major)
      AXIS_X: begin
        grid_py = grid_z;
        grid_pz = grid_x;
      end
      AXIS_Y: begin
        grid_py = grid_x;
        grid_pz = grid_y;
      end
      default: begin
        grid_py = grid_y;
        grid_pz = grid_z;
      end
    endcase
  end

  // ---------------------------------------------------------------------
  // Block setup, one block a cycle through the multipliers
  // ---------------------------------------------------------------------

  logic [CountW-1:0] setup_count_q;
  logic [CountW-1:0] walk_count;
  logic start;
  logic walk_push;
  logic walk_ready;

  // Take a block only while its walk entry is sure of a place
  assign cmd_ready_o = !flush_i && setup_count_q + walk_count < CountW'(WALK_DEPTH);
  assign start = cmd_valid_i && cmd_ready_o && !cmd_i.flush && !cmd_i.empty;

  // Mark the first brick of each strip, and of the first block after an abort
  logic [STRIP_SEQ_W-1:0] strip_q;
  logic strip_known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strip_known_q <= 1'b0;
      strip_q       <= '0;
    end else if (flush_i) begin
      strip_known_q <= 1'b0;
    end else if (start) begin
      strip_known_q <= 1'b1;
      strip_q       <= cmd_i.strip_seq;
    end
  end

  // Find the neighbouring rows and layers inside the volume
  block_t cmd_block;

  always_comb begin
    cmd_block = '{
        px: cmd_i.bx_first,
        py: cmd_i.brow,
        pz: cmd_i.bz,
        bx_last: cmd_i.bx_last,
        obj_x: cmd_x,
        obj_y: cmd_y,
        obj_z: cmd_z,
        near_valid: '0,
        fresh: !strip_known_q || strip_q != cmd_i.strip_seq
    };
    for (int unsigned neighbour = 0; neighbour < NEIGHBOUR_N; neighbour++) begin
      int dy;
      int dz;
      dy = int'(neighbour % 3) - 1;
      dz = int'(neighbour / 3) - 1;
      cmd_block.near_valid[neighbour] = job_cfg_i.desc.skip_en &&
          !(dy < 0 && cmd_i.brow == '0) && !(dy > 0 && cmd_i.brow + 1'b1 >= grid_py) &&
          !(dz < 0 && cmd_i.bz == '0) && !(dz > 0 && cmd_i.bz + 1'b1 >= grid_pz);
    end
  end

  // Multiply out the row and plane strides
  logic [PlaneW-1:0] row_z;
  logic [PlaneW-1:0] plane_vox;
  logic [PlaneW-1:0] plane_map;
  logic row_done;
  logic plane_vox_done;
  logic plane_map_done;

  mvr_mul #(
      .A_W   (IdxW),
      .B_W   (IdxW),
      .SIGNED(1'b0)
  ) u_mul_row (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(start),
      .a_i    (cmd_z),
      .b_i    (grid_y),
      .valid_o(row_done),
      .p_o    (row_z)
  );

  mvr_mul #(
      .A_W   (IdxW),
      .B_W   (IdxW),
      .SIGNED(1'b0)
  ) u_mul_plane_vox (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(start),
      .a_i    (grid_y),
      .b_i    (grid_x_pad),
      .valid_o(plane_vox_done),
      .p_o    (plane_vox)
  );

  mvr_mul #(
      .A_W   (IdxW),
      .B_W   (IdxW),
      .SIGNED(1'b0)
  ) u_mul_plane_map (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(start),
      .a_i    (grid_y),
      .b_i    (grid_x),
      .valid_o(plane_map_done),
      .p_o    (plane_map)
  );

  // Carry each block beside its products
  // An abort clears these valid bits at once. Products still in the multipliers then come
  // out with no valid bit and are ignored.
  logic   [ RowLatency-1:0] row_valid_q;
  block_t                   row_block_q [ RowLatency];
  logic   [LineLatency-1:0] line_valid_q;
  walk_t                    line_walk_q [LineLatency];
  logic                     row_valid;
  block_t                   row_block;
  logic [PlaneW-1:0]        row_index;
  walk_t                    row_walk;

  assign row_valid = row_valid_q[RowLatency-1];
  assign row_block = row_block_q[RowLatency-1];
  assign row_index = row_z + PlaneW'(row_block.obj_y);

  // Step along x in object axes, and between rows and layers of the bitmap
  always_comb begin
    row_walk = '0;
    row_walk.block = row_block;
    case (job_cfg_i.setup.major)
      AXIS_X: begin
        row_walk.step_vox = RowW'(grid_x_pad);
        row_walk.step_map = RowW'(grid_x);
        row_walk.stride_y = RowW'(plane_map);
        row_walk.stride_z = RowW'(1);
      end
      AXIS_Y: begin
        row_walk.step_vox = RowW'(plane_vox);
        row_walk.step_map = RowW'(plane_map);
        row_walk.stride_y = RowW'(1);
        row_walk.stride_z = RowW'(grid_x);
      end
      default: begin
        row_walk.step_map = RowW'(1);
        row_walk.stride_y = RowW'(grid_x);
        row_walk.stride_z = RowW'(plane_map);
      end
    endcase
  end

  logic [PlaneW+IdxW-1:0] line_vox;
  logic [PlaneW+IdxW-1:0] line_map;
  logic line_vox_done;
  logic line_map_done;

  mvr_mul #(
      .A_W   (PlaneW),
      .B_W   (IdxW),
      .SIGNED(1'b0)
  ) u_mul_line_vox (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(row_valid),
      .a_i    (row_index),
      .b_i    (grid_x_pad),
      .valid_o(line_vox_done),
      .p_o    (line_vox)
  );

  mvr_mul #(
      .A_W   (PlaneW),
      .B_W   (IdxW),
      .SIGNED(1'b0)
  ) u_mul_line_map (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(row_valid),
      .a_i    (row_index),
      .b_i    (grid_x),
      .valid_o(line_map_done),
      .p_o    (line_map)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q  <= '0;
      line_valid_q <= '0;
    end else if (flush_i) begin
      row_valid_q  <= '0;
      line_valid_q <= '0;
    end else begin
      row_valid_q  <= {row_valid_q[RowLatency-2:0], start};
      line_valid_q <= {line_valid_q[LineLatency-2:0], row_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    row_block_q[0]  <= cmd_block;
    line_walk_q[0]  <= row_walk;
    for (int unsigned stage = 1; stage < RowLatency; stage++) begin
      row_block_q[stage] <= row_block_q[stage-1];
    end
    for (int unsigned stage = 1; stage < LineLatency; stage++) begin
      line_walk_q[stage] <= line_walk_q[stage-1];
    end
  end

  // Copy the job's volume base in bricks and its walk axis
  // The copies lag the job by a cycle, which is safe because a block leaves the setup at
  // least its latency after its command.
  logic [BrickAddrW-1:0] vol_bricks_q;
  logic                  along_x_q;

  always_ff @(posedge clk_i) begin
    vol_bricks_q <= job_cfg_i.desc.format == FMT_U8 ?
        job_cfg_i.desc.vol_base[AXI_ADDR_W-1:6] :
        BrickAddrW'(job_cfg_i.desc.vol_base[AXI_ADDR_W-1:7]);
    along_x_q <= job_cfg_i.setup.major != AXIS_X && job_cfg_i.setup.major != AXIS_Y;
  end

  // Queue the block for its walk with its first brick's row
  walk_t walk_in;
  walk_t walk_head;
  logic  walk_valid;
  logic  walk_pop;

  brick_idx_t                line_x;
  brick_idx_t                line_y;
  brick_idx_t                line_z;
  logic       [         2:0] line_skew;
  brick_idx_t                line_slot;
  logic       [AddrLowW+1:0] head_low;
  logic       [   MapLowW:0] map_low;

  assign line_x = line_walk_q[LineLatency-1].block.obj_x;
  assign line_y = line_walk_q[LineLatency-1].block.obj_y;
  assign line_z = line_walk_q[LineLatency-1].block.obj_z;
  assign line_skew = 3'(line_x + line_y + line_z);
  assign line_slot = {line_x[IdxW-1:3], line_skew};

  // Add the volume base and the first brick's slot and x to the line, half by half
  assign head_low = (AddrLowW + 2)'(vol_bricks_q[AddrLowW-1:0]) +
      (AddrLowW + 2)'(line_vox[AddrLowW-1:0]) + (AddrLowW + 2)'(line_slot);
  assign map_low = (MapLowW + 1)'(line_map[MapLowW-1:0]) + (MapLowW + 1)'(line_x);

  always_comb begin
    walk_in = line_walk_q[LineLatency-1];
    walk_in.addr_high = vol_bricks_q[BrickAddrW-1:AddrLowW] +
        AddrHighW'(line_vox[RowW-1:AddrLowW]);
    walk_in.addr_low = head_low[AddrLowW-1:0];
    walk_in.addr_carry = head_low[AddrLowW+1:AddrLowW];
    walk_in.map_bit = {line_map[RowW-1:MapLowW], map_low[MapLowW-1:0]};
    walk_in.map_carry = map_low[MapLowW];
  end

  assign walk_push = line_valid_q[LineLatency-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) setup_count_q <= '0;
    else if (flush_i) setup_count_q <= '0;
    else setup_count_q <= setup_count_q + CountW'(start) - CountW'(walk_push);
  end

  // Drop every queued block at once in an abort
  walk_t             walk_q   [WALK_DEPTH];
  logic [CountW-1:0] walk_wr_q;
  logic [CountW-1:0] walk_rd_q;

  assign walk_count = walk_wr_q - walk_rd_q;
  assign walk_valid = walk_count != '0;
  assign walk_ready = walk_count != CountW'(WALK_DEPTH);
  assign walk_head = walk_q[walk_rd_q[CountW-2:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_wr_q <= '0;
      walk_rd_q <= '0;
    end else if (flush_i) begin
      walk_rd_q <= walk_wr_q;
    end else begin
      if (walk_push) walk_wr_q <= walk_wr_q + 1'b1;
      if (walk_pop) walk_rd_q <= walk_rd_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (walk_push) walk_q[walk_wr_q[CountW-2:0]] <= walk_in;
  end

  // ---------------------------------------------------------------------
  // Brick walk, one brick a cycle
  // ---------------------------------------------------------------------

  logic    walking_q;
  walk_t   walk_cur_q;
  logic    req_valid_q;
  vf_req_t req_q;
  logic  load;
  logic  last_brick;
  logic  first_q;

  assign load = walking_q && (!req_valid_q || req_ready_i) && !flush_i;
  assign last_brick = walk_cur_q.block.px == walk_cur_q.block.bx_last;
  assign walk_pop = walk_valid && (!walking_q || (load && last_brick)) && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walking_q <= 1'b0;
      first_q   <= 1'b0;
    end else if (flush_i) begin
      walking_q <= 1'b0;
    end else begin
      if (walk_pop) begin
        walking_q <= 1'b1;
        first_q   <= 1'b1;
      end else if (load) begin
        first_q <= 1'b0;
        if (last_brick) walking_q <= 1'b0;
      end
    end
  end

  // Skew the slot within its group of eight
  brick_idx_t slot;
  logic [2:0] skew;

  assign skew = 3'(walk_cur_q.block.obj_x + walk_cur_q.block.obj_y + walk_cur_q.block.obj_z);
  assign slot = {walk_cur_q.block.obj_x[IdxW-1:3], skew};

  // Find the slot's change at the next brick, less the skew's step of one
  // The skew counts up by one each brick in every major axis, so the slot falls by seven
  // where the skew wraps. In a walk along x its group rises by eight where x leaves a group
  // of eight.
  logic                  group_next;
  logic [BrickAddrW-1:0] slot_turn;

  assign group_next = along_x_q && walk_cur_q.block.obj_x[2:0] == 3'd7;

  always_comb begin
    case ({group_next, skew == 3'd7})
      2'b10:   slot_turn = BrickAddrW'(8);
      2'b01:   slot_turn = -BrickAddrW'(8);
      default: slot_turn = '0;
    endcase
  end

  // Step the voxel address and the bitmap bit half by half
  // The request adds the held carries, so the walk's sums and the request's stay half as
  // wide as the address. A brick index past 30 bits would wrap in the row's product but
  // not here, which the descriptor check's limit of 2,048 voxels an axis rules out.
  logic [  AddrLowW+1:0] next_low;
  logic [     MapLowW:0] next_map_low;
  logic [BrickAddrW-1:0] brick_addr;
  logic [      RowW-1:0] map_bit;

  assign next_low = (AddrLowW + 2)'(walk_cur_q.addr_low) +
      (AddrLowW + 2)'(walk_cur_q.step_vox[AddrLowW-1:0]) +
      (AddrLowW + 2)'(slot_turn[AddrLowW-1:0]) + (AddrLowW + 2)'(1);
  assign next_map_low = (MapLowW + 1)'(walk_cur_q.map_bit[MapLowW-1:0]) +
      (MapLowW + 1)'(walk_cur_q.step_map[MapLowW-1:0]);

  assign brick_addr = {
    walk_cur_q.addr_high + AddrHighW'(walk_cur_q.addr_carry), walk_cur_q.addr_low
  };
  assign map_bit = {
    walk_cur_q.map_bit[RowW-1:MapLowW] + MapHighW'(walk_cur_q.map_carry),
    walk_cur_q.map_bit[MapLowW-1:0]
  };

  // Advance to the next brick
  always_ff @(posedge clk_i) begin
    if (walk_pop) begin
      walk_cur_q <= walk_head;
    end else if (load) begin
      walk_cur_q.block.px <= walk_cur_q.block.px + 1'b1;
      walk_cur_q.map_bit <= {
        walk_cur_q.map_bit[RowW-1:MapLowW] + walk_cur_q.step_map[RowW-1:MapLowW] +
            MapHighW'(walk_cur_q.map_carry),
        next_map_low[MapLowW-1:0]
      };
      walk_cur_q.map_carry <= next_map_low[MapLowW];
      walk_cur_q.addr_high <= walk_cur_q.addr_high +
          AddrHighW'(walk_cur_q.step_vox[RowW-1:AddrLowW]) + slot_turn[BrickAddrW-1:AddrLowW] +
          AddrHighW'(walk_cur_q.addr_carry);
      walk_cur_q.addr_low <= next_low[AddrLowW-1:0];
      walk_cur_q.addr_carry <= next_low[AddrLowW+1:AddrLowW];
      case (job_cfg_i.setup.major)
        AXIS_X:  walk_cur_q.block.obj_y <= walk_cur_q.block.obj_y + 1'b1;
        AXIS_Y:  walk_cur_q.block.obj_z <= walk_cur_q.block.obj_z + 1'b1;
        default: walk_cur_q.block.obj_x <= walk_cur_q.block.obj_x + 1'b1;
      endcase
    end
  end

  // Present one request at a time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
    end else if (flush_i) begin
      req_valid_q <= 1'b0;
    end else if (load) begin
      req_valid_q <= 1'b1;
    end else if (req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      req_q.pos <= '{px: walk_cur_q.block.px, py: walk_cur_q.block.py, pz: walk_cur_q.block.pz};
      req_q.addr <= job_cfg_i.desc.format == FMT_U8 ?
          {brick_addr, job_cfg_i.desc.vol_base[5:0]} :
          {brick_addr[BrickAddrW-2:0], job_cfg_i.desc.vol_base[6:0]};
      req_q.port <= slot[0];
      req_q.map_bit <= map_bit;
      req_q.stride_y <= walk_cur_q.stride_y;
      req_q.stride_z <= walk_cur_q.stride_z;
      req_q.near_valid <= walk_cur_q.block.near_valid;
      req_q.fresh <= walk_cur_q.block.fresh && first_q;
      req_q.first <= first_q;
      req_q.last <= last_brick;
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;
  assign idle_o = setup_count_q == '0 && !walk_valid && !walking_q && !req_valid_q;

  // The parallel multipliers finish together, so one valid serves all
  logic unused_fields;
  assign unused_fields = ^{cmd_i, job_cfg_i, row_done, plane_vox_done, plane_map_done,
                          line_vox_done, line_map_done, walk_ready};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> cmd_i.bx_first <= cmd_i.bx_last)
  else $error("block with an empty x window");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("brick request changed before acceptance");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i) walk_push |-> walk_ready)
  else $error("walk queue overrun");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      setup_count_q == CountW'($countones({row_valid_q, line_valid_q})))
  else $error("blocks in setup out of step with the pipeline");

  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |=> idle_o)
  else $error("address generator busy after an abort");

  // Check each brick's address and bitmap bit against its position
  logic [AXI_ADDR_W-1:0] expect_addr;
  logic [      RowW-1:0] expect_bit;

  always_comb begin
    logic [RowW-1:0] row;
    logic [RowW-1:0] index;
    row = RowW'(walk_cur_q.block.obj_z) * RowW'(grid_y) + RowW'(walk_cur_q.block.obj_y);
    index = row * RowW'(grid_x_pad) + RowW'(slot);
    expect_bit = row * RowW'(grid_x) + RowW'(walk_cur_q.block.obj_x);
    expect_addr = job_cfg_i.desc.vol_base +
        (AXI_ADDR_W'(index) << (job_cfg_i.desc.format == FMT_U8 ? 6 : 7));
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      load |=> req_o.addr == $past(expect_addr) && req_o.map_bit == $past(expect_bit))
  else $error("brick address or bitmap bit off its position");
`endif

endmodule
