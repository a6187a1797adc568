// Traversal tile fit check

module mvr_tr_fit
  import mvr_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned RING_ROWS = 2 * CFG.max_dim
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         clear_i,
    input  logic         start_i,
    input  logic         dir_neg_i,
    input  logic   [1:0] ss_log2_i,
    input  dim_t         py_i,
    input  dim_t         pz_i,
    input  shear_t       sy_i,
    input  pos_t         fy_base_i,
    input  pos_t         fy_end_i,
    input  pos_t         day_i,
    output logic         done_o,
    output logic         short_o,
    output logic         reject_o
);

  localparam int unsigned TILE = CFG.max_dim;
  localparam int unsigned TILE_LOG2 = $clog2(CFG.max_dim);
  localparam int unsigned ROWS_W = BP_COORD_W + 3;

  typedef logic signed [ROWS_W-1:0] rows_t;

  typedef enum logic [2:0] {
    F_IDLE,
    F_SHORT,
    F_PLANES,
    F_SPAN,
    F_ROWS,
    F_CHECK
  } state_e;

  state_e state_q;
  dim_t   tile_lo_q;
  dim_t   tile_hi_q;
  pos_t   edge_lo_q;
  pos_t   edge_hi_q;
  pos_t   tile_step;
  pos_t   brick_step;
  pos_t   half_step;
  logic   short_z;
  logic   backward;
  logic   backward_q;
  logic   init;
  dim_t   first_end;
  pos_t   first_edge;
  logic   has_mid;
  dim_t   y_last_org;
  pos_t   half_voxel;
  pos_t   y_end;
  pos_t   y_first_end;
  pos_t   fy_a_q;
  pos_t   fy_b_q;
  pos_t   fy_min_q;
  pos_t   fy_max_q;
  rows_t  rows_first_q;
  rows_t  rows_mid_q;
  rows_t  rows_last_q;
  logic   tile_last;
  logic   rows_bad;
  logic   short_q;

  // The first y tile also owns cell -1 and the front z tile the planes ahead of its first
  // slice, so near 45 degrees at SS 2 or 4 a strip of full tiles can need one row more than
  // the ring's 2 * MAX_DIM. The job then gets short tiles and is checked again, and a job
  // whose short tiles overflow too is refused.
  assign tile_step = POS_W'(sy_i) <<< (POS_FRAC - SHEAR_FRAC + TILE_LOG2);
  assign brick_step = POS_W'(sy_i) <<< (POS_FRAC - SHEAR_FRAC + 2);
  assign half_step = (ss_log2_i == 2'd0) ? '0 : POS_W'(sy_i) <<< (POS_FRAC - SHEAR_FRAC - 1);
  assign half_voxel = POS_W'(1) <<< (POS_FRAC - 1);
  assign y_end = $signed(POS_W'(py_i) <<< POS_FRAC) - half_voxel;
  assign tile_last = backward_q ? (tile_lo_q == '0) : (tile_hi_q == pz_i);

  // Short tiles end the first y tile a brick early, and the front z tile too when it
  // would be full. Those z cuts are counted from the front slice, so that walk runs forward.
  assign short_z = pz_i > DIM_W'(TILE) && (!dir_neg_i || pz_i[TILE_LOG2-1:0] == '0);
  assign init = (state_q == F_IDLE && start_i) || state_q == F_SHORT;
  assign backward = dir_neg_i && !(state_q == F_SHORT && short_z);
  assign first_end = (state_q == F_SHORT && short_z) ? DIM_W'(TILE - 4) : DIM_W'(TILE);
  assign first_edge = (state_q == F_SHORT && short_z) ? fy_base_i + tile_step - brick_step :
      fy_base_i + tile_step;

  always_comb begin
    if (py_i <= DIM_W'(TILE)) begin
      y_first_end = y_end;
      y_last_org  = '0;
      has_mid     = 1'b0;
    end else if (short_q) begin
      y_first_end = $signed(POS_W'(TILE - 4) <<< POS_FRAC);
      y_last_org  = (((py_i + DIM_W'(3)) >> TILE_LOG2) << TILE_LOG2) - DIM_W'(4);
      has_mid     = py_i > DIM_W'(2 * TILE - 4);
    end else begin
      y_first_end = $signed(POS_W'(TILE) <<< POS_FRAC);
      y_last_org  = ((py_i - 1'b1) >> TILE_LOG2) << TILE_LOG2;
      has_mid     = py_i > DIM_W'(2 * TILE);
    end
  end

  // Step through the z tiles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= F_IDLE;
    end else begin
      unique case (state_q)
        F_IDLE:   if (start_i) state_q <= F_PLANES;
        F_SHORT:  state_q <= F_PLANES;
        F_PLANES: state_q <= F_SPAN;
        F_SPAN:   state_q <= F_ROWS;
        F_ROWS:   state_q <= F_CHECK;
        default: begin
          if (rows_bad && !short_q) state_q <= F_SHORT;
          else if (rows_bad || tile_last) state_q <= F_IDLE;
          else state_q <= F_PLANES;
        end
      endcase
    end
  end

  // Step the z tile, from the front for dz > 0 and from the back for dz < 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      backward_q <= 1'b0;
      tile_lo_q  <= '0;
      tile_hi_q  <= '0;
    end else if (init) begin
      backward_q <= backward;
      if (backward) begin
        tile_hi_q <= pz_i;
        tile_lo_q <= (pz_i > DIM_W'(TILE)) ? pz_i - DIM_W'(TILE) : '0;
      end else begin
        tile_lo_q <= '0;
        tile_hi_q <= (pz_i > DIM_W'(TILE)) ? first_end : pz_i;
      end
    end else if (state_q == F_CHECK) begin
      if (backward_q) begin
        tile_hi_q <= tile_lo_q;
        tile_lo_q <= (tile_lo_q > DIM_W'(TILE)) ? tile_lo_q - DIM_W'(TILE) : '0;
      end else begin
        tile_lo_q <= tile_hi_q;
        tile_hi_q <= (pz_i - tile_hi_q > DIM_W'(TILE)) ? tile_hi_q + DIM_W'(TILE) : pz_i;
      end
    end
  end

  // Tile edges G(w) = Fy(SS * w)
  always_ff @(posedge clk_i) begin
    if (init) begin
      if (backward) begin
        edge_hi_q <= fy_end_i;
        edge_lo_q <= (pz_i > DIM_W'(TILE)) ? fy_end_i - tile_step : fy_base_i;
      end else begin
        edge_lo_q <= fy_base_i;
        edge_hi_q <= (pz_i > DIM_W'(TILE)) ? first_edge : fy_end_i;
      end
    end else if (state_q == F_CHECK) begin
      if (backward_q) begin
        edge_hi_q <= edge_lo_q;
        edge_lo_q <= (tile_lo_q > DIM_W'(TILE)) ? edge_lo_q - tile_step : fy_base_i;
      end else begin
        edge_lo_q <= edge_hi_q;
        edge_hi_q <= (pz_i - tile_hi_q > DIM_W'(TILE)) ? edge_hi_q + tile_step : fy_end_i;
      end
    end
  end

  // Fy at the tile's first and last owned plane, then the rows of its y tiles
  always_ff @(posedge clk_i) begin
    if (state_q == F_PLANES) begin
      fy_a_q <= (tile_lo_q == '0) ? fy_base_i : edge_lo_q + half_step;
      fy_b_q <= (tile_hi_q == pz_i) ? fy_end_i - day_i : edge_hi_q + half_step - day_i;
    end
    if (state_q == F_SPAN) begin
      fy_min_q <= (fy_a_q < fy_b_q) ? fy_a_q : fy_b_q;
      fy_max_q <= (fy_a_q < fy_b_q) ? fy_b_q : fy_a_q;
    end
    if (state_q == F_ROWS) begin
      rows_first_q <= -$signed(
          ROWS_W'((fy_min_q - y_first_end) >>> POS_FRAC)
      ) + $signed(
          ROWS_W'((fy_max_q + half_voxel) >>> POS_FRAC)
      );
      rows_mid_q <= $signed(
          ROWS_W'(TILE)
      ) + $signed(
          ROWS_W'(fy_max_q >>> POS_FRAC)
      ) - $signed(
          ROWS_W'(fy_min_q >>> POS_FRAC)
      );
      rows_last_q <= -$signed(
          ROWS_W'((fy_min_q - y_end) >>> POS_FRAC)
      ) - $signed(
          ROWS_W'(y_last_org)
      ) + $signed(
          ROWS_W'(fy_max_q >>> POS_FRAC)
      );
    end
  end

  assign rows_bad = rows_first_q > $signed(
      ROWS_W'(RING_ROWS)
  ) || (py_i > DIM_W'(TILE) && rows_last_q > $signed(
      ROWS_W'(RING_ROWS)
  )) || (has_mid && rows_mid_q > $signed(
      ROWS_W'(RING_ROWS)
  ));

  // Cut the tiles short once a strip of full tiles overflows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      short_q <= 1'b0;
    end else if (clear_i) begin
      short_q <= 1'b0;
    end else if (state_q == F_CHECK && rows_bad) begin
      short_q <= 1'b1;
    end
  end

  assign done_o = state_q == F_CHECK && (short_q ? rows_bad || tile_last : !rows_bad && tile_last);
  assign short_o = short_q;
  assign reject_o = short_q && rows_bad;

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == F_IDLE);

  short_walk_after_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == F_SHORT |-> short_q);
`endif

endmodule
