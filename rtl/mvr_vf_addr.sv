// Brick address generation

module mvr_vf_addr (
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

  typedef enum logic [1:0] {
    StIdle,
    StRowMul,
    StLineMul,
    StRun
  } state_e;

  state_e state_q;

  // Block being walked
  brick_idx_t px_q;
  brick_idx_t py_q;
  brick_idx_t pz_q;
  brick_idx_t bx_first_q;
  brick_idx_t bx_last_q;
  brick_idx_t obj_x_q;
  brick_idx_t obj_y_q;
  brick_idx_t obj_z_q;
  logic [RowW-1:0] line_vox_q;
  logic [RowW-1:0] line_map_q;
  logic [RowW-1:0] step_vox_q;
  logic [RowW-1:0] step_map_q;

  // Neighbouring rows and layers of the block
  neighbours_t near_valid_q;
  neighbours_t near_valid;
  logic [RowW-1:0] stride_y_q;
  logic [RowW-1:0] stride_z_q;
  logic [STRIP_SEQ_W-1:0] strip_q;
  logic strip_known_q;
  logic fresh_q;
  brick_idx_t grid_py;
  brick_idx_t grid_pz;

  // Grid sizes in object axes
  brick_idx_t grid_x;
  brick_idx_t grid_y;
  brick_idx_t grid_x_pad;
  brick_idx_t grid_z;

  brick_idx_t cmd_x;
  brick_idx_t cmd_y;
  brick_idx_t cmd_z;

  logic start;
  logic row_valid;
  logic [PlaneW-1:0] row_z;
  logic [PlaneW-1:0] plane_vox;
  logic [PlaneW-1:0] plane_map;
  logic line_valid;
  logic [PlaneW+IdxW-1:0] line_vox;
  logic [PlaneW+IdxW-1:0] line_map;
  logic plane_vox_valid;
  logic plane_map_valid;
  logic line_map_valid;
  logic [PlaneW-1:0] row_index;

  brick_idx_t slot;
  logic [2:0] skew;
  logic [RowW-1:0] brick_index;
  logic load;
  logic last_brick;

  logic req_valid_q;
  vf_req_t req_q;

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

  assign cmd_ready_o = state_q == StIdle && !flush_i;
  assign start = cmd_valid_i && cmd_ready_o && !cmd_i.flush && !cmd_i.empty;

  // Multiply out the row and plane strides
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
      .valid_o(row_valid),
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
      .valid_o(plane_vox_valid),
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
      .valid_o(plane_map_valid),
      .p_o    (plane_map)
  );

  assign row_index = row_z + PlaneW'(obj_y_q);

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
      .valid_o(line_valid),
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
      .valid_o(line_map_valid),
      .p_o    (line_map)
  );

  // Skew the slot within its group of eight
  assign skew = 3'(obj_x_q + obj_y_q + obj_z_q);
  assign slot = {obj_x_q[IdxW-1:3], skew};
  assign brick_index = line_vox_q + RowW'(slot);

  // Name the brick's own bitmap bit
  logic [RowW-1:0] map_bit;

  assign map_bit = line_map_q + RowW'(obj_x_q);

  // Find the neighbouring rows and layers inside the volume
  always_comb begin
    for (int unsigned neighbour = 0; neighbour < NEIGHBOUR_N; neighbour++) begin
      int dy;
      int dz;
      dy = int'(neighbour % 3) - 1;
      dz = int'(neighbour / 3) - 1;
      near_valid[neighbour] = !(dy < 0 && cmd_i.brow == '0) &&
          !(dy > 0 && cmd_i.brow + 1'b1 >= grid_py) && !(dz < 0 && cmd_i.bz == '0) &&
          !(dz > 0 && cmd_i.bz + 1'b1 >= grid_pz);
    end
  end

  assign load = state_q == StRun && (!req_valid_q || req_ready_i);
  assign last_brick = px_q == bx_last_q;

  // Walk the block's own bricks, one a cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      case (state_q)
        StIdle: if (start) state_q <= StRowMul;
        StRowMul: if (row_valid) state_q <= StLineMul;
        StLineMul: if (line_valid) state_q <= StRun;
        default: if (flush_i || (load && last_brick)) state_q <= StIdle;
      endcase
    end
  end

  // Mark the first brick of each strip, and of the first block after an abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      strip_known_q <= 1'b0;
      strip_q       <= '0;
      fresh_q       <= 1'b0;
    end else if (flush_i) begin
      strip_known_q <= 1'b0;
      fresh_q       <= 1'b0;
    end else begin
      if (start) begin
        strip_known_q <= 1'b1;
        strip_q       <= cmd_i.strip_seq;
        fresh_q       <= !strip_known_q || strip_q != cmd_i.strip_seq;
      end else if (load) begin
        fresh_q <= 1'b0;
      end
    end
  end

  // Step the brick position within the block
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      px_q       <= '0;
      py_q       <= '0;
      pz_q       <= '0;
      bx_first_q <= '0;
      bx_last_q  <= '0;
    end else begin
      if (start) begin
        px_q       <= cmd_i.bx_first;
        py_q       <= cmd_i.brow;
        pz_q       <= cmd_i.bz;
        bx_first_q <= cmd_i.bx_first;
        bx_last_q  <= cmd_i.bx_last;
      end
      if (load) px_q <= px_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      obj_x_q       <= cmd_x;
      obj_y_q       <= cmd_y;
      obj_z_q       <= cmd_z;
      near_valid_q  <= near_valid;
    end

    // Step along x in object axes
    if (row_valid) begin
      case (job_cfg_i.setup.major)
        AXIS_X: begin
          step_vox_q <= RowW'(grid_x_pad);
          step_map_q <= RowW'(grid_x);
        end
        AXIS_Y: begin
          step_vox_q <= RowW'(plane_vox);
          step_map_q <= RowW'(plane_map);
        end
        default: begin
          step_vox_q <= '0;
          step_map_q <= '0;
        end
      endcase
      case (job_cfg_i.setup.major)
        AXIS_X: begin
          stride_y_q <= RowW'(plane_map);
          stride_z_q <= RowW'(1);
        end
        AXIS_Y: begin
          stride_y_q <= RowW'(1);
          stride_z_q <= RowW'(grid_x);
        end
        default: begin
          stride_y_q <= RowW'(grid_x);
          stride_z_q <= RowW'(plane_map);
        end
      endcase
    end

    if (line_valid) begin
      line_vox_q <= line_vox;
      line_map_q <= line_map;
    end

    // Advance to the next brick
    if (load) begin
      line_vox_q <= line_vox_q + step_vox_q;
      line_map_q <= line_map_q + step_map_q;
      case (job_cfg_i.setup.major)
        AXIS_X:  obj_y_q <= obj_y_q + 1'b1;
        AXIS_Y:  obj_z_q <= obj_z_q + 1'b1;
        default: obj_x_q <= obj_x_q + 1'b1;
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
      req_q.pos <= '{px: px_q, py: py_q, pz: pz_q};
      req_q.addr <= job_cfg_i.desc.vol_base +
          (AXI_ADDR_W'(brick_index) << (job_cfg_i.desc.format == FMT_U8 ? 6 : 7));
      req_q.port <= slot[0];
      req_q.map_bit <= map_bit;
      req_q.stride_y <= stride_y_q;
      req_q.stride_z <= stride_z_q;
      req_q.near_valid <= job_cfg_i.desc.skip_en ? near_valid_q : '0;
      req_q.fresh <= fresh_q;
      req_q.first <= px_q == bx_first_q;
      req_q.last <= last_brick;
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;
  assign idle_o = state_q == StIdle && !req_valid_q;

  // The parallel multipliers finish together, so one valid serves all
  logic unused_fields;
  assign unused_fields = ^{cmd_i, job_cfg_i, plane_vox_valid, plane_map_valid, line_map_valid};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> cmd_i.bx_first <= cmd_i.bx_last)
  else $error("block with an empty x window");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      req_valid_o && !req_ready_i |=> req_valid_o && $stable(
      req_o
  ))
  else $error("brick request changed before acceptance");

  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == StRowMul |-> !line_valid)
  else $error("multiplier results out of step");
`endif

endmodule
