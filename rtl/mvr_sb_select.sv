// Slice buffer lane_cell select

module mvr_sb_select #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    localparam int unsigned LANES = CFG.npipe + 2,
    localparam int unsigned SLOTS = (CFG.strip_w + 14) / 4,
    localparam int unsigned COL_W = $clog2(CFG.strip_w + 14),
    localparam int unsigned SLOT_W = $clog2(SLOTS),
    localparam int unsigned WINDOW_SLOTS = (LANES + 5) / 4 + 1,
    localparam int unsigned STAGE_BANKS = 2 ** $clog2(WINDOW_SLOTS),
    localparam int unsigned BANK_W = $clog2(STAGE_BANKS)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 abort_i,
    input  mvr_pkg::job_cfg_t                    job_cfg_i,
    input  logic                                 slot_valid_i,
    input  mvr_pkg::lane_meta_t                  slot_meta_i,
    input  mvr_pkg::sample_weights_t             slot_weights_i,
    input  logic                     [      2:0] slot_row_a_i,
    input  logic                     [      2:0] slot_row_b_i,
    input  logic                     [      2:0] slot_slice_a_i,
    input  logic                     [      2:0] slot_slice_b_i,
    input  logic                     [COL_W-1:0] slot_col_a_i   [      LANES],
    input  logic                     [COL_W-1:0] slot_col_b_i   [      LANES],
    input  logic                                 slot_exists_i  [      LANES],
    input  logic                                 slot_owned_i   [      LANES],
    input  logic                     [      2:0] slot_row_lo_i,
    input  logic                     [      2:0] slot_row_hi_i,
    input  logic                     [      2:0] slot_slice_lo_i,
    input  logic                     [      2:0] slot_slice_hi_i,
    input  mvr_pkg::neighbours_t                 slot_near_i,
    input  logic                     [COL_W-1:0] slot_col_lo_i  [      LANES],
    input  logic                     [COL_W-1:0] slot_col_hi_i  [      LANES],
    input  mvr_pkg::neighbours_t                 stage_near_i   [      SLOTS],
    input  logic                                 stage_valid_i  [STAGE_BANKS],
    input  mvr_pkg::sb_slice_t                   stage_data_i   [STAGE_BANKS][mvr_pkg::SB_SPAN],
    input  logic                                 stage_poison_i [STAGE_BANKS][mvr_pkg::SB_SPAN],
    output logic                                 issue_valid_o,
    output mvr_pkg::lane_meta_t                  issue_meta_o,
    output mvr_pkg::sample_weights_t             issue_weights_o,
    output mvr_pkg::sample_cell_t                issue_lane_o   [      LANES]
);

  import mvr_pkg::*;

  typedef sb_line_t [1:0][1:0] cell_lines_t;  // by slice, then row

  // Slot registers until the staged read returns
  localparam int unsigned Wait = RAM_READ_LATENCY - 1;
  localparam int unsigned WideW = COORD_W + 3;
  localparam int unsigned StepW = PLANE_W + 3;

  typedef logic signed [WideW-1:0] wide_t;
  typedef logic signed [StepW-1:0] step_t;

  // Gradient centre's cell, floor(Fx), floor(Fy) and the step of plane m - 1
  typedef struct packed {
    wide_t x_floor;
    wide_t y_floor;
    step_t step;
  } centre_t;

  typedef struct packed {
    lane_meta_t                       meta;
    centre_t                          centre;
    sample_weights_t                  weights;
    logic [1:0][2:0]                  row;
    logic [1:0][2:0]                  slice;
    logic [LANES-1:0][1:0][COL_W-1:0] col;
    logic [LANES-1:0]                 exists;
    logic [LANES-1:0]                 owned;
    logic [2:0]                       row_lo;
    logic [2:0]                       row_hi;
    logic [2:0]                       slice_lo;
    logic [2:0]                       slice_hi;
    neighbours_t                      neighbours;
    logic [LANES-1:0][COL_W-1:0]      col_lo;
    logic [LANES-1:0][COL_W-1:0]      col_hi;
  } slot_t;

  // Staged read
  slot_t                             slot_in;
  slot_t                             slot_q           [       Wait];
  logic            [       Wait-1:0] wait_valid_q;
  logic                              valid_q;
  lane_meta_t                        meta_q;
  sample_weights_t                   weights_q;
  logic            [            2:0] row_q            [          2];
  logic            [            2:0] slice_q          [          2];
  logic            [      COL_W-1:0] col_q            [      LANES] [2];
  logic                              exists_q         [      LANES];
  logic                              owned_q          [      LANES];
  logic            [            2:0] row_lo_q;
  logic            [            2:0] row_hi_q;
  logic            [            2:0] slice_lo_q;
  logic            [            2:0] slice_hi_q;
  neighbours_t                       near_q;
  logic            [      COL_W-1:0] col_lo_q         [      LANES];
  logic            [      COL_W-1:0] col_hi_q         [      LANES];

  // Footprint flags of every staged column
  logic            [      SLOTS-1:0] slot_skipped;
  logic            [      SLOTS-1:0] slot_skipped_q;
  logic            [STAGE_BANKS-1:0] bank_poisoned;
  logic            [      COL_W-1:0] lines_col_lo_q   [      LANES];
  logic            [      COL_W-1:0] lines_col_hi_q   [      LANES];

  // Slot fields beside the staged read data
  logic                              lines_valid_q;
  lane_meta_t                        lines_meta_q;
  sample_weights_t                   lines_weights_q;
  logic            [            2:0] lines_row_q      [          2];
  logic            [            2:0] lines_slice_q    [          2];
  logic            [            2:0] lines_row_lo_q;
  logic            [            2:0] lines_row_hi_q;
  logic            [            2:0] lines_slice_lo_q;
  logic            [            2:0] lines_slice_hi_q;
  logic            [      COL_W-1:0] lines_col_q      [      LANES] [2];
  logic                              lines_exists_q   [      LANES];
  logic                              lines_owned_q    [      LANES];
  cell_lines_t                       bank_lines       [STAGE_BANKS];
  sample_cell_t                      lane_cell        [      LANES];

  // Next-layer bricks of the slot's centre
  lane_meta_t                        ahead_meta;

  // Wait for the staged read
  always_comb begin
    slot_in.meta       = slot_meta_i;
    slot_in.weights    = slot_weights_i;
    slot_in.row[0]     = slot_row_a_i;
    slot_in.row[1]     = slot_row_b_i;
    slot_in.slice[0]   = slot_slice_a_i;
    slot_in.slice[1]   = slot_slice_b_i;
    slot_in.row_lo     = slot_row_lo_i;
    slot_in.row_hi     = slot_row_hi_i;
    slot_in.slice_lo   = slot_slice_lo_i;
    slot_in.slice_hi   = slot_slice_hi_i;
    slot_in.neighbours = slot_near_i;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      slot_in.col[lane][0] = slot_col_a_i[lane];
      slot_in.col[lane][1] = slot_col_b_i[lane];
      slot_in.exists[lane] = slot_exists_i[lane];
      slot_in.owned[lane]  = slot_owned_i[lane];
      slot_in.col_lo[lane] = slot_col_lo_i[lane];
      slot_in.col_hi[lane] = slot_col_hi_i[lane];
    end

    // Place the slot's gradient centre, one plane back
    slot_in.centre.x_floor = wide_t'((slot_meta_i.fx_exact - job_cfg_i.setup.dax) >>> POS_FRAC);
    slot_in.centre.y_floor = wide_t'((slot_meta_i.fy_exact - job_cfg_i.setup.day) >>> POS_FRAC);
    slot_in.centre.step = plane_step(step_t'(slot_meta_i.m) - step_t'(1),
                                     job_cfg_i.desc.ss_log2);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_valid_q <= '0;
    end else begin
      wait_valid_q[0] <= slot_valid_i && !abort_i;
      for (int unsigned stage = 1; stage < Wait; stage++) begin
        wait_valid_q[stage] <= wait_valid_q[stage-1] && !abort_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_valid_i) slot_q[0] <= slot_in;
    for (int unsigned stage = 1; stage < Wait; stage++) begin
      if (wait_valid_q[stage-1]) slot_q[stage] <= slot_q[stage-1];
    end
  end

  assign valid_q    = wait_valid_q[Wait-1];
  assign meta_q     = slot_q[Wait-1].meta;
  assign weights_q  = slot_q[Wait-1].weights;
  assign row_lo_q   = slot_q[Wait-1].row_lo;
  assign row_hi_q   = slot_q[Wait-1].row_hi;
  assign slice_lo_q = slot_q[Wait-1].slice_lo;
  assign slice_hi_q = slot_q[Wait-1].slice_hi;
  assign near_q     = slot_q[Wait-1].neighbours;

  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      row_q[index]   = slot_q[Wait-1].row[index];
      slice_q[index] = slot_q[Wait-1].slice[index];
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      col_q[lane][0] = slot_q[Wait-1].col[lane][0];
      col_q[lane][1] = slot_q[Wait-1].col[lane][1];
      exists_q[lane] = slot_q[Wait-1].exists[lane];
      owned_q[lane]  = slot_q[Wait-1].owned[lane];
      col_lo_q[lane] = slot_q[Wait-1].col_lo[lane];
      col_hi_q[lane] = slot_q[Wait-1].col_hi[lane];
    end
  end

  // Reduce each staged column's bitmap bits over the footprint
  // Skipping takes the bitmap bits of the column's brick and of the neighbouring bricks
  // that the rows and slices reach.
  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      slot_skipped[slot] = |(stage_near_i[slot] & near_q);
    end
  end

  // Find the next brick layer that the centre's footprint reaches
  // Only a centre on its layer's last cell slice reaches it, through footprint slice iz0 + 2.
  // The rows are clamped to the volume, the first column is not.
  always_comb begin
    centre_t centre;
    wide_t   ny;
    wide_t   nz;
    wide_t   pad;
    wide_t   row;
    wide_t   row_lo;
    wide_t   row_hi;
    wide_t   step;
    wide_t   far_slice;
    centre     = slot_q[Wait-1].centre;
    ny         = wide_t'(job_cfg_i.setup.py);
    nz         = wide_t'(job_cfg_i.setup.pz);
    pad        = job_cfg_i.setup.dir_neg ? wide_t'((-nz) & wide_t'(BRICK_W - 1)) : '0;
    step       = wide_t'(centre.step);
    far_slice  = job_cfg_i.setup.dir_neg ? nz - wide_t'(3) - step : step + wide_t'(2);
    row        = centre.y_floor + wide_t'($signed(meta_q.v)) -
        (job_cfg_i.setup.sy[SHEAR_W-1] ? wide_t'(-1) : wide_t'(1));
    row_lo     = row - wide_t'(1);
    row_hi     = row + wide_t'(2);
    if (row_lo < 0) row_lo = '0;
    if (row_lo > ny - 1) row_lo = ny - 1;
    if (row_hi < 0) row_hi = '0;
    if (row_hi > ny - 1) row_hi = ny - 1;
    ahead_meta = meta_q;
    ahead_meta.ahead = '0;
    if (meta_q.kind == TOK_GROUP && !meta_q.first_plane && ((step + pad) & wide_t'(3)) == 2 &&
        step + wide_t'(2) <= nz - 1) begin
      ahead_meta.ahead.z_ahead = 1'b1;
      ahead_meta.ahead.bz      = brick_idx_t'(far_slice >>> 2);
      ahead_meta.ahead.by_lo   = brick_idx_t'(row_lo >>> 2);
      ahead_meta.ahead.by_hi   = brick_idx_t'(row_hi >>> 2);
      ahead_meta.ahead.ix      = coord_t'(centre.x_floor + wide_t'(meta_q.u0) - wide_t'(1));
    end
  end

  // Register the slot beside the staged read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lines_valid_q <= 1'b0;
    else lines_valid_q <= valid_q && !abort_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid_q) begin
      lines_meta_q     <= ahead_meta;
      lines_weights_q  <= weights_q;
      lines_row_q      <= row_q;
      lines_slice_q    <= slice_q;
      lines_row_lo_q   <= row_lo_q;
      lines_row_hi_q   <= row_hi_q;
      lines_slice_lo_q <= slice_lo_q;
      lines_slice_hi_q <= slice_hi_q;
      lines_col_q      <= col_q;
      lines_exists_q   <= exists_q;
      lines_owned_q    <= owned_q;
      lines_col_lo_q   <= col_lo_q;
      lines_col_hi_q   <= col_hi_q;
      slot_skipped_q   <= slot_skipped;
    end
  end

  // Take the cell's two slices and two rows from each bank
  // Every lane of a group shares the slices and rows, so they are chosen once per bank.
  // Poisoning takes the staged lines over the footprint, since a brick's poison is known
  // only once it has arrived, and a bank that was not read holds no column of the block.
  always_comb begin
    for (int unsigned bank = 0; bank < STAGE_BANKS; bank++) begin
      bank_poisoned[bank] = 1'b0;
      for (int unsigned slice = 0; slice < SB_SPAN; slice++) begin
        for (int unsigned row = 0; row < SB_SPAN; row++) begin
          if (3'(slice) >= lines_slice_lo_q && 3'(slice) <= lines_slice_hi_q &&
              3'(row) >= lines_row_lo_q && 3'(row) <= lines_row_hi_q &&
              stage_data_i[bank][slice][row].poisoned && stage_valid_i[bank]) begin
            bank_poisoned[bank] = 1'b1;
          end
        end
      end
      for (int unsigned z = 0; z < 2; z++) begin
        for (int unsigned y = 0; y < 2; y++) begin
          logic [2:0] slice;
          logic [2:0] row;
          slice = 32'(lines_slice_q[z]) < SB_SPAN ? lines_slice_q[z] : '0;
          row = 32'(lines_row_q[y]) < SB_SPAN ? lines_row_q[y] : '0;
          bank_lines[bank][z][y] = stage_data_i[bank][slice][row];
          bank_lines[bank][z][y].poisoned = stage_data_i[bank][slice][row].poisoned ||
              stage_poison_i[bank][slice];
        end
      end
    end
  end

  // Gather each lane's eight voxels
  // Bank b holds the staged column of the window whose slot is b modulo the bank count.
  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      lane_cell[lane] = '0;
      lane_cell[lane].exists = lines_exists_q[lane];
      lane_cell[lane].owned = lines_owned_q[lane];
      for (int unsigned index = 0; index < CELL_VOX; index++) begin
        logic [BANK_W+1:0] column;
        sb_line_t line;
        cell_lines_t column_lines;
        column = lines_col_q[lane][index%2][BANK_W+1:0];
        column_lines = bank_lines[column[2+:BANK_W]];
        line = column_lines[index/4][(index/2)%2];
        lane_cell[lane].voxels[index] = line.voxels[column[1:0]];
        lane_cell[lane].poisoned |= line.poisoned;
      end
      lane_cell[lane].skipped = slot_skipped_q[footprint_slot(lines_col_lo_q[lane][COL_W-1:2])] ||
          slot_skipped_q[footprint_slot(lines_col_hi_q[lane][COL_W-1:2])];
      lane_cell[lane].poisoned |= bank_poisoned[lines_col_lo_q[lane][2+:BANK_W]] ||
          bank_poisoned[lines_col_hi_q[lane][2+:BANK_W]];
      if (lines_meta_q.kind != TOK_GROUP || !lines_exists_q[lane]) lane_cell[lane] = '0;
    end
  end

  function automatic logic [SLOT_W-1:0] footprint_slot(logic [COL_W-3:0] brick);
    return 32'(brick) < SLOTS ? SLOT_W'(brick) : '0;
  endfunction

  // Register the bundle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) issue_valid_o <= 1'b0;
    else issue_valid_o <= lines_valid_q && !abort_i;
  end

  always_ff @(posedge clk_i) begin
    if (lines_valid_q) begin
      issue_meta_o    <= lines_meta_q;
      issue_weights_o <= lines_weights_q;
      issue_lane_o    <= lane_cell;
    end
  end

  // Fields read elsewhere
  logic unused_inputs;
  assign unused_inputs = ^job_cfg_i;

`ifndef SYNTHESIS
  function automatic bit in_window(logic [COL_W-3:0] first, logic [COL_W-3:0] brick);
    return int'(brick) >= int'(first) && int'(brick) < int'(first) + int'(STAGE_BANKS);
  endfunction

  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i) slot_valid_i |->
                   ##(RAM_READ_LATENCY + 1) issue_valid_o)
  else $error("issue pipeline dropped a bundle");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_q && meta_q.kind == TOK_GROUP |->
                     32'(col_q[lane][1]) < 4 * SLOTS)
    else $error("lane %0d reads past the staged columns", lane);

    // Every column of an existing lane lies in the window of banks that was read
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     lines_valid_q && lines_meta_q.kind == TOK_GROUP && lines_exists_q[lane] |->
                     in_window(
        lines_col_lo_q[0][COL_W-1:2], lines_col_q[lane][0][COL_W-1:2]
    ) && in_window(
        lines_col_lo_q[0][COL_W-1:2], lines_col_q[lane][1][COL_W-1:2]
    ) && in_window(
        lines_col_lo_q[0][COL_W-1:2], lines_col_lo_q[lane][COL_W-1:2]
    ) && in_window(
        lines_col_lo_q[0][COL_W-1:2], lines_col_hi_q[lane][COL_W-1:2]
    ))
    else $error("lane %0d reads a column outside the staged window", lane);
  end
`endif

endmodule
