// Traversal block sequencer

module mvr_tr_seq
  import mvr_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned RING_ROWS = 2 * CFG.max_dim
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    // verilator lint_off UNUSEDSIGNAL
    // The walk reads the set-up geometry and the supervolume flag only.
    input  job_cfg_t   cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       start_i,
    input  logic       abort_i,
    output logic       busy_o,
    output logic       blk_valid_o,
    input  logic       blk_ready_i,
    output block_cmd_t blk_o
);

  localparam int unsigned WIN_W = 16;  // signed voxel columns of the window
  localparam int unsigned STRIP_W = CFG.strip_w;
  localparam int unsigned STRIP_LOG2 = $clog2(CFG.strip_w);
  localparam int unsigned TILE = CFG.max_dim;
  localparam int unsigned TILE_LOG2 = $clog2(CFG.max_dim);

  typedef logic signed [WIN_W-1:0] win_t;

  // One subvolume as the walk needs it. Ends are exclusive.
  typedef struct packed {
    dim_t                   org_x;
    dim_t                   end_x;
    dim_t                   org_y;
    dim_t                   end_y;
    dim_t                   org_z;
    dim_t                   end_z;
    logic [STRIP_IDX_W-1:0] strip_last;
    bp_coord_t              v_first;
    bp_coord_t              v_last;
    brick_idx_t             row_first;
    brick_idx_t             row_last;
    win_t                   col_first;
    win_t                   col_last;
    brick_idx_t             layer_first;
    brick_idx_t             bz_first;
    dim_t                   w_first;
    dim_t                   w_first_end;
    dim_t                   w_last;
    pos_t                   fx_start;
  } tile_t;

  typedef enum logic [3:0] {
    S_IDLE,
    S_PREP,
    S_SUBVOL,
    S_STRIP,
    S_LAYER_OFFSETS,
    S_LAYER_END,
    S_LAYER_WINDOW,
    S_LAYER_CLAMP,
    S_BLOCK,
    S_FLUSH
  } state_e;

  state_e state_q;

  // Job constants
  dim_t px_q;
  dim_t py_q;
  dim_t pz_q;
  logic [1:0] ss_log2_q;
  logic dir_neg_q;
  logic rows_up_q;
  logic cols_left_q;
  logic super_q;
  shear_t sx_q;
  shear_t sy_q;
  bp_coord_t bw_q;
  bp_coord_t bh_q;
  brick_idx_t brow_last_q;
  brick_idx_t bz_last_q;
  dim_t pad_q;
  dim_t x_last_org_q;
  dim_t y_last_org_q;
  dim_t y_first_end_q;
  logic short_z_q;
  pos_t fx_base_q;
  pos_t fy_base_q;
  pos_t slice_step_q;
  pos_t slice_step3_q;
  pos_t dax_q;
  pos_t offset_first_q;
  pos_t offset_last_q;
  plane_idx_t lag_first_q;
  plane_idx_t lag_last_q;

  // Subvolume search
  logic search_found;
  logic search_none;
  logic search_done;
  tile_t found_tile;
  logic [STRIP_IDX_W-1:0] found_strip;

  // Subvolume being walked
  tile_t tile_q;
  logic first_block_q;

  // Strip
  logic [STRIP_IDX_W-1:0] strip_q;
  logic [STRIP_SEQ_W-1:0] strip_seq_q;
  bp_coord_t u_first_q;
  bp_coord_t u_last_q;
  logic last_strip_q;

  // Layer
  brick_idx_t layer_q;
  brick_idx_t bz_q;
  dim_t w_lo_q;
  dim_t w_hi_q;
  logic [1:0] w_span_q;
  pos_t fx_slice_q;
  pos_t fx_next_q;
  pos_t fx_end_offset_q;
  pos_t fx_first_q;
  pos_t fx_last_q;
  plane_idx_t m_first_q;
  plane_idx_t m_last_q;
  plane_idx_t pm_first_q;
  plane_idx_t pm_last_q;
  win_t col_lo_q;
  win_t col_hi_q;
  logic empty_q;
  brick_idx_t bx_first_q;
  brick_idx_t bx_last_q;
  logic first_layer;
  logic last_layer;

  // Block
  brick_idx_t brow_q;
  logic first_brow;
  logic last_brow;
  logic layer_done;
  logic handshake;
  logic flush_ready;

  pos_t span_step;
  win_t floor_first;
  win_t floor_last;
  win_t col_max;
  win_t u_last_next;
  win_t tile_lo;
  win_t tile_hi;

  assign first_layer = (layer_q == tile_q.layer_first);
  assign last_layer  = (w_hi_q == tile_q.w_last);
  assign first_brow  = rows_up_q ? (brow_q == tile_q.row_last) : (brow_q == tile_q.row_first);
  assign last_brow   = rows_up_q ? (brow_q == tile_q.row_first) : (brow_q == tile_q.row_last);
  assign handshake   = blk_valid_o && blk_ready_i;

  // An empty layer sends its first row only, which the slice buffer needs to track the
  // layer's window. Its other rows would fetch nothing and issue nothing.
  assign layer_done  = last_brow || empty_q;

  // The last flush of a subvolume waits for the search, which tells whether it ends the job
  assign search_done = search_found || search_none;
  assign flush_ready = !last_strip_q || search_done;

  // Shift of Fx across the layer's slices, one sx per slice
  always_comb begin
    unique case (w_span_q)
      2'd0:    span_step = slice_step_q;
      2'd1:    span_step = slice_step_q <<< 1;
      2'd2:    span_step = slice_step3_q;
      default: span_step = slice_step_q <<< 2;
    endcase
  end

  assign floor_first = WIN_W'(fx_first_q >>> POS_FRAC);
  assign floor_last = WIN_W'(fx_last_q >>> POS_FRAC);
  assign col_max = WIN_W'(px_q) - 1'b1;
  assign u_last_next = WIN_W'(u_first_q) + WIN_W'(STRIP_W - 1);

  // Limit the window to the subvolume's columns and one apron column each side
  assign tile_lo = (col_lo_q > tile_q.col_first) ? col_lo_q : tile_q.col_first;
  assign tile_hi = (col_hi_q < tile_q.col_last) ? col_hi_q : tile_q.col_last;

  // Walk subvolumes, strips, layers and brick rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      strip_seq_q <= '0;
      strip_q <= '0;
      u_first_q <= '0;
      layer_q <= '0;
      brow_q <= '0;
      first_block_q <= 1'b0;
    end else if (abort_i) begin
      state_q <= S_IDLE;
    end else begin
      if (handshake) first_block_q <= 1'b0;
      unique case (state_q)
        S_IDLE: begin
          if (start_i) state_q <= S_PREP;
        end

        S_PREP: state_q <= S_SUBVOL;

        S_SUBVOL: begin
          if (search_found) begin
            strip_q <= found_strip;
            u_first_q <= BP_COORD_W'(found_strip) << STRIP_LOG2;
            first_block_q <= 1'b1;
            state_q <= S_STRIP;
          end else if (search_none) begin
            state_q <= S_IDLE;
          end
        end

        S_STRIP: begin
          layer_q <= tile_q.layer_first;
          state_q <= S_LAYER_OFFSETS;
        end

        S_LAYER_OFFSETS: state_q <= S_LAYER_END;

        S_LAYER_END: state_q <= S_LAYER_WINDOW;

        S_LAYER_WINDOW: state_q <= S_LAYER_CLAMP;

        S_LAYER_CLAMP: begin
          brow_q  <= rows_up_q ? tile_q.row_last : tile_q.row_first;
          state_q <= S_BLOCK;
        end

        S_BLOCK: begin
          if (handshake) begin
            if (!layer_done) begin
              brow_q <= rows_up_q ? brow_q - 1'b1 : brow_q + 1'b1;
            end else if (last_layer) begin
              state_q <= S_FLUSH;
            end else begin
              layer_q <= layer_q + 1'b1;
              state_q <= S_LAYER_OFFSETS;
            end
          end
        end

        S_FLUSH: begin
          if (handshake) begin
            strip_seq_q <= strip_seq_q + 1'b1;
            if (!last_strip_q) begin
              strip_q   <= strip_q + 1'b1;
              u_first_q <= u_first_q + BP_COORD_W'(STRIP_W);
              state_q   <= S_STRIP;
            end else if (search_none) begin
              state_q <= S_IDLE;
            end else begin
              state_q <= S_SUBVOL;
            end
          end
        end

        default: state_q <= S_IDLE;
      endcase
    end
  end

  // Capture the job's mode and walk directions
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ss_log2_q   <= '0;
      super_q     <= 1'b0;
      dir_neg_q   <= 1'b0;
      rows_up_q   <= 1'b0;
      cols_left_q <= 1'b0;
      short_z_q   <= 1'b0;
    end else if (state_q == S_IDLE && start_i) begin
      ss_log2_q <= cfg_i.desc.ss_log2;
      super_q <= cfg_i.desc.supervolume;
      dir_neg_q <= cfg_i.setup.dir_neg;
      rows_up_q <= cfg_i.setup.sy[SHEAR_W-1];
      cols_left_q <= cfg_i.setup.sx[SHEAR_W-1];
      short_z_q <= cfg_i.setup.tile_short && cfg_i.setup.pz > DIM_W'(TILE) &&
          (!cfg_i.setup.dir_neg || cfg_i.setup.pz[TILE_LOG2-1:0] == '0);
    end
  end

  // Capture the job geometry
  always_ff @(posedge clk_i) begin
    if (state_q == S_IDLE && start_i) begin
      px_q <= cfg_i.setup.px;
      py_q <= cfg_i.setup.py;
      pz_q <= cfg_i.setup.pz;
      sx_q <= cfg_i.setup.sx;
      sy_q <= cfg_i.setup.sy;
      bw_q <= cfg_i.setup.bp_width;
      bh_q <= cfg_i.setup.bp_height;
      brow_last_q <= BRICK_IDX_W'((cfg_i.setup.py - 1'b1) >> 2);
      bz_last_q <= BRICK_IDX_W'((cfg_i.setup.pz - 1'b1) >> 2);
      pad_q <= cfg_i.setup.dir_neg ? DIM_W'(3) - ((cfg_i.setup.pz - 1'b1) & DIM_W'(3)) : '0;
      x_last_org_q <= ((cfg_i.setup.px - 1'b1) >> TILE_LOG2) << TILE_LOG2;
      if (cfg_i.setup.tile_short && cfg_i.setup.py > DIM_W'(TILE)) begin
        y_last_org_q  <= (((cfg_i.setup.py + DIM_W'(3)) >> TILE_LOG2) << TILE_LOG2) - DIM_W'(4);
        y_first_end_q <= DIM_W'(TILE - 4);
      end else begin
        y_last_org_q  <= ((cfg_i.setup.py - 1'b1) >> TILE_LOG2) << TILE_LOG2;
        y_first_end_q <= DIM_W'(TILE);
      end
      fx_base_q <= cfg_i.setup.x0 + cfg_i.setup.ax0;
      fy_base_q <= cfg_i.setup.y0 + cfg_i.setup.ay0;
      slice_step_q <= POS_W'(cfg_i.setup.sx) <<< (POS_FRAC - SHEAR_FRAC);
      dax_q <= cfg_i.setup.dax;
    end
    if (state_q == S_PREP) begin
      slice_step3_q <= slice_step_q + (slice_step_q <<< 1);
      unique case (ss_log2_q)
        2'd0: begin
          offset_first_q <= dax_q;
          offset_last_q <= -dax_q;
          lag_first_q <= 14'd1;
          lag_last_q <= 14'd0;
        end
        2'd1: begin
          offset_first_q <= dax_q;
          offset_last_q <= '0;
          lag_first_q <= 14'd1;
          lag_last_q <= 14'd1;
        end
        default: begin
          offset_first_q <= dax_q <<< 1;
          offset_last_q <= dax_q;
          lag_first_q <= 14'd2;
          lag_last_q <= 14'd2;
        end
      endcase
    end
  end

  // Find the next subvolume with samples
  mvr_tr_search #(
      .CFG      (CFG),
      .RING_ROWS(RING_ROWS),
      .WIN_W    (WIN_W),
      .tile_t   (tile_t)
  ) u_search (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .prep_i       (state_q == S_PREP),
      .stop_i       (abort_i || state_q == S_IDLE),
      .take_i       (state_q == S_SUBVOL),
      .px_i         (px_q),
      .py_i         (py_q),
      .pz_i         (pz_q),
      .ss_log2_i    (ss_log2_q),
      .dir_neg_i    (dir_neg_q),
      .rows_up_i    (rows_up_q),
      .cols_left_i  (cols_left_q),
      .super_i      (super_q),
      .sx_i         (sx_q),
      .sy_i         (sy_q),
      .bw_i         (bw_q),
      .bh_i         (bh_q),
      .brow_last_i  (brow_last_q),
      .bz_last_i    (bz_last_q),
      .pad_i        (pad_q),
      .x_last_org_i (x_last_org_q),
      .y_last_org_i (y_last_org_q),
      .y_first_end_i(y_first_end_q),
      .short_z_i    (short_z_q),
      .fx_base_i    (fx_base_q),
      .fy_base_i    (fy_base_q),
      .found_o      (search_found),
      .none_o       (search_none),
      .tile_o       (found_tile),
      .strip_o      (found_strip)
  );

  // Take the subvolume into the walk
  always_ff @(posedge clk_i) begin
    if (state_q == S_SUBVOL && search_found) tile_q <= found_tile;
  end

  // ---------------------------------------------------------------------
  // Strips, layers and windows
  // ---------------------------------------------------------------------

  // Start a strip
  always_ff @(posedge clk_i) begin
    if (state_q == S_STRIP) begin
      u_last_q <= (u_last_next >= WIN_W'(bw_q)) ? bw_q - 1'b1 : BP_COORD_W'(u_last_next);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_strip_q <= 1'b0;
    end else if (state_q == S_STRIP) begin
      last_strip_q <= (strip_q == tile_q.strip_last);
    end
  end

  // Step the layer
  // The slice positions accumulate exactly in Q.28, so the window matches a direct
  // evaluation of X0 + Ax(m) at the layer's end planes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bz_q <= '0;
      w_lo_q <= '0;
      w_hi_q <= '0;
      w_span_q <= '0;
    end else if (state_q == S_STRIP) begin
      bz_q <= tile_q.bz_first;
      w_lo_q <= tile_q.w_first;
      w_hi_q <= tile_q.w_first_end;
      w_span_q <= 2'(tile_q.w_first_end - tile_q.w_first);
    end else if (state_q == S_BLOCK && handshake && layer_done && !last_layer) begin
      bz_q <= dir_neg_q ? bz_q - 1'b1 : bz_q + 1'b1;
      w_lo_q <= w_hi_q + 1'b1;
      w_hi_q <= (pz_q - w_hi_q > 12'd4) ? w_hi_q + 12'd4 : pz_q - 1'b1;
      w_span_q <= (pz_q - w_hi_q > 12'd4) ? 2'd3 : 2'(pz_q - w_hi_q - 12'd2);
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == S_STRIP) begin
      fx_slice_q <= tile_q.fx_start;
    end
    if (state_q == S_BLOCK && handshake && layer_done && !last_layer) begin
      fx_slice_q <= fx_next_q;
    end
  end

  // Compute the layer's planes and window
  always_ff @(posedge clk_i) begin
    if (state_q == S_LAYER_OFFSETS) begin
      fx_first_q <= first_layer ? fx_slice_q : fx_slice_q - offset_first_q;
      fx_next_q <= fx_slice_q + span_step;
      fx_end_offset_q <= last_layer ? -dax_q : offset_last_q;
      m_first_q <= plane_idx_t'(w_lo_q) << ss_log2_q;
      m_last_q <= ((plane_idx_t'(w_hi_q) + 1'b1) << ss_log2_q) - 1'b1;
      pm_first_q <= (plane_idx_t'(w_lo_q) << ss_log2_q) - (first_layer ? '0 : lag_first_q);
      pm_last_q <= ((plane_idx_t'(w_hi_q) + 1'b1) << ss_log2_q) - 1'b1 +
          (last_layer ? '0 : lag_last_q);
    end
    if (state_q == S_LAYER_END) begin
      fx_last_q <= fx_next_q + fx_end_offset_q;
    end
    if (state_q == S_LAYER_WINDOW) begin
      col_lo_q <= WIN_W'(u_first_q) + ((floor_first < floor_last) ? floor_first : floor_last) - 1'b1;
      col_hi_q <= WIN_W'(u_last_q) + ((floor_first > floor_last) ? floor_first : floor_last) + WIN_W'(2);
    end
    if (state_q == S_LAYER_CLAMP) begin
      if ((tile_hi < 0) || (tile_lo > col_max) || (tile_hi < tile_lo)) begin
        bx_first_q <= '0;
        bx_last_q  <= '0;
      end else begin
        bx_first_q <= (tile_lo < 0) ? '0 : BRICK_IDX_W'(tile_lo >>> 2);
        bx_last_q <= (tile_hi > col_max) ? BRICK_IDX_W'(col_max >>> 2) : BRICK_IDX_W'(tile_hi >>> 2);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q <= 1'b0;
    end else if (state_q == S_LAYER_CLAMP) begin
      empty_q <= (tile_hi < 0) || (tile_lo > col_max) || (tile_hi < tile_lo);
    end
  end

  // Present the block
  assign blk_valid_o = (state_q == S_BLOCK) || (state_q == S_FLUSH && flush_ready);
  assign busy_o = (state_q != S_IDLE);

  always_comb begin
    blk_o = '0;
    blk_o.strip = strip_q;
    blk_o.strip_seq = strip_seq_q;
    blk_o.u_first = u_first_q;
    blk_o.u_last = u_last_q;
    blk_o.layer = layer_q;
    blk_o.bz = bz_q;
    blk_o.brow = brow_q;
    blk_o.bx_first = bx_first_q;
    blk_o.bx_last = bx_last_q;
    blk_o.empty = empty_q || (state_q == S_FLUSH);
    blk_o.m_first = m_first_q;
    blk_o.m_last = m_last_q;
    blk_o.pm_first = pm_first_q;
    blk_o.pm_last = pm_last_q;
    blk_o.subvol.org_x = tile_q.org_x;
    blk_o.subvol.org_y = tile_q.org_y;
    blk_o.subvol.org_z = tile_q.org_z;
    blk_o.subvol.size_x = tile_q.end_x - tile_q.org_x;
    blk_o.subvol.size_y = tile_q.end_y - tile_q.org_y;
    blk_o.subvol.size_z = tile_q.end_z - tile_q.org_z;
    blk_o.v_first = tile_q.v_first;
    blk_o.v_last = tile_q.v_last;
    blk_o.partial = super_q;
    blk_o.first_of_subvol = first_block_q;
    blk_o.last_of_subvol = (state_q == S_FLUSH) && last_strip_q;
    blk_o.first_layer = first_layer;
    blk_o.last_layer = last_layer;
    blk_o.first_brow = first_brow;
    blk_o.last_brow = last_brow;
    blk_o.flush = (state_q == S_FLUSH);
    blk_o.last_of_strip = (state_q == S_FLUSH);
    blk_o.last_of_job = (state_q == S_FLUSH) && last_strip_q && (search_none);
  end

`ifndef SYNTHESIS
  // verilator lint_off UNUSEDSIGNAL
  block_cmd_t prev_q;
  // verilator lint_on UNUSEDSIGNAL
  logic prev_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prev_valid_q <= 1'b0;
    end else if (abort_i || (state_q == S_IDLE && start_i)) begin
      prev_valid_q <= 1'b0;
    end else if (handshake) begin
      prev_valid_q <= 1'b1;
      prev_q <= blk_o;
    end
  end

  // An abort withdraws the block in the cycle after its pulse
  logic abort_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) abort_seen_q <= 1'b0;
    else abort_seen_q <= abort_i;
  end

  block_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || abort_seen_q)
    blk_valid_o && !blk_ready_i |=> blk_valid_o && $stable(
      blk_o
  ));

  job_starts_at_first_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    handshake && !prev_valid_q |-> blk_o.first_of_subvol && blk_o.first_layer && blk_o.first_brow);

  // Rows step in the drift direction and layers step by one, so no (layer, row) pair
  // and hence no brick repeats within a strip.
  block_follows_previous :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    handshake && prev_valid_q && !prev_q.flush && !blk_o.flush |->
      blk_o.strip == prev_q.strip && blk_o.strip_seq == prev_q.strip_seq &&
      ((blk_o.layer == prev_q.layer && !prev_q.last_brow && !prev_q.empty &&
        blk_o.brow == (rows_up_q ? prev_q.brow - 1'b1 : prev_q.brow + 1'b1)) ||
       (blk_o.layer == prev_q.layer + 1'b1 && (prev_q.last_brow || prev_q.empty) &&
        blk_o.first_brow && blk_o.m_first == prev_q.m_last + 1'b1)));

  empty_layer_sends_first_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    handshake && blk_o.empty && !blk_o.flush |-> blk_o.first_brow);

  flush_after_last_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    handshake && blk_o.flush |-> prev_valid_q && !prev_q.flush && prev_q.last_layer &&
      (prev_q.last_brow || prev_q.empty) && prev_q.strip == blk_o.strip);

  // A strip is followed by the next strip of its subvolume, or by the next subvolume
  strip_follows_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    handshake && prev_valid_q && prev_q.flush |->
      !prev_q.last_of_job && blk_o.strip_seq == prev_q.strip_seq + 1'b1 &&
      blk_o.first_layer && blk_o.first_brow &&
      (prev_q.last_of_subvol ? blk_o.first_of_subvol :
        !blk_o.first_of_subvol && blk_o.strip == prev_q.strip + 1'b1 &&
        blk_o.u_first == prev_q.u_last + 1'b1));

  window_inside_volume :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    blk_valid_o && !blk_o.empty |->
      blk_o.bx_first <= blk_o.bx_last &&
      blk_o.bx_last <= BRICK_IDX_W'((px_q - 1'b1) >> 2) &&
      blk_o.brow <= brow_last_q && blk_o.pm_first <= blk_o.m_first &&
      blk_o.m_first <= blk_o.m_last && blk_o.m_last <= blk_o.pm_last);

  // Every job has a subvolume with samples
  first_subvolume_found :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    state_q == S_SUBVOL && !first_block_q && !prev_valid_q |-> !search_none);

  start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == S_IDLE);

  layer_span_matches_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == S_LAYER_OFFSETS |->
      w_span_q == ((w_hi_q - w_lo_q > 12'd3) ? 2'd3 : 2'(w_hi_q - w_lo_q)));
`endif

endmodule
