// Compositor next-layer poison

module mvr_co_ahead #(
    parameter mvr_pkg::cfg_t CFG     = mvr_pkg::CFG_DEFAULT,
    parameter int unsigned   LATENCY = 7
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  mvr_pkg::dim_t              px_i,          // plane x size of the job
    // Slots entering the compositor
    input  logic                       in_valid_i,
    input  mvr_pkg::lane_meta_t        in_meta_i,
    // Taken lanes of each slot, LATENCY cycles after it entered
    input  logic        [CFG.npipe-1:0] taken_i,
    output logic                       poison_o,
    output mvr_pkg::ecc_event_t        ecc_o
);

  import mvr_pkg::*;

  localparam int unsigned Npipe = CFG.npipe;
  localparam int unsigned Spans = (Npipe + 5) / 4 + 1;
  localparam int unsigned WindowCols = (CFG.strip_w + 14) / 4;
  localparam int unsigned Columns = 1 << $clog2(WindowCols + 2);
  localparam int unsigned ColW = $clog2(Columns);
  localparam int unsigned Rows = CFG.max_dim / 4 + 2;
  localparam int unsigned RowW = $clog2(Rows);

  typedef logic [Columns-1:0] cols_t;
  typedef logic [Spans-1:0] spans_t;
  typedef logic [RowW-1:0] row_t;
  typedef logic signed [BRICK_IDX_W+1:0] wide_t;

  typedef struct packed {
    logic                     valid;
    logic                     group;
    logic                     ends;
    brick_idx_t               brick_y;
    ahead_t                   ahead;
    block_poison_t            block_poison;
  } entry_t;

  typedef struct packed {
    logic       valid;
    brick_idx_t bz;
    brick_idx_t by;
    cols_t      cols;
  } poison_event_t;

  typedef struct packed {
    logic               valid;
    logic               ends;
    logic               need;
    brick_idx_t         need_bz;
    brick_idx_t         by_lo;
    brick_idx_t         by_hi;
    logic               rows_ok;
    row_t               row_lo;
    row_t               row_hi;
    logic [ColW-1:0]    first_col;
    spans_t [Npipe-1:0] lanes;
    poison_event_t      poisoned;
    logic               poison_row_ok;
    row_t               poison_row;
  } slot_t;

  typedef struct packed {
    logic          valid;
    logic          ends;
    logic          need;
    brick_idx_t    need_bz;
    brick_idx_t    by_lo;
    brick_idx_t    by_hi;
    row_t          row_lo;
    row_t          row_hi;
    cols_t         need_cols;
    poison_event_t poisoned;
    logic          poison_row_ok;
    row_t          poison_row;
  } apply_t;

  // ---------------------------------------------------------------------
  // Slot fields
  // ---------------------------------------------------------------------

  brick_idx_t last_brick_q;
  entry_t entry_q;

  // Copy the last brick column of the job's plane
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) last_brick_q <= '0;
    else last_brick_q <= brick_idx_t'((px_i - 1'b1) >> 2);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      entry_q <= '{
          valid: in_valid_i && !flush_i,
          group: in_meta_i.kind == TOK_GROUP,
          ends: in_meta_i.kind == TOK_STRIP_END || in_meta_i.kind == TOK_JOB_END,
          brick_y: brick_idx_t'(in_meta_i.org_y >> 2),
          ahead: in_meta_i.ahead,
          block_poison: in_meta_i.block_poison
      };
    end
  end

  // ---------------------------------------------------------------------
  // Rows, columns and lane footprints
  // ---------------------------------------------------------------------

  // Count brick rows from the apron row above the subvolume
  // Token slots carry no origin, so they use the last group's. Before the strip's first
  // group the map is empty, so an event there needs no map row, and events are kept by
  // their brick row itself.
  brick_idx_t row_base_q;
  brick_idx_t row_base;
  logic base_known_q;

  assign row_base = entry_q.group ? entry_q.brick_y - 1'b1 : row_base_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_base_q   <= '0;
      base_known_q <= 1'b0;
    end else if (flush_i) begin
      base_known_q <= 1'b0;
    end else if (entry_q.valid && entry_q.group) begin
      row_base_q   <= row_base;
      base_known_q <= 1'b1;
    end else if (entry_q.valid && entry_q.ends) begin
      base_known_q <= 1'b0;
    end
  end

  function automatic logic row_in(brick_idx_t by, brick_idx_t base);
    return brick_idx_t'(by - base) < brick_idx_t'(Rows);
  endfunction

  function automatic cols_t rotate(cols_t value, logic [ColW-1:0] shift);
    return (value << shift) | (value >> (Columns - 32'(shift)));
  endfunction

  // Place a block's bricks in the map's columns
  function automatic cols_t poison_cols(logic [WINDOW_BRICKS-1:0] mask, logic [ColW-1:0] shift);
    cols_t folded;
    folded = '0;
    for (int unsigned bit_index = 0; bit_index < WINDOW_BRICKS; bit_index++) begin
      folded[bit_index%Columns] |= mask[bit_index];
    end
    return rotate(folded, shift);
  endfunction

  // Find each lane's bricks relative to the first brick of lane 0
  // Footprint columns ix + k clamp to the plane, so their bricks are clamp(q + (r + k) / 4)
  // with q = ix >> 2 and r = ix & 3. A lane spans four columns and at most two bricks.
  spans_t [Npipe-1:0] lane_spans;
  logic [ColW-1:0] first_col;

  always_comb begin
    wide_t quotient;
    wide_t brick;
    brick_idx_t clamped[Npipe+3];
    logic [2:0] offset[Npipe+3];
    quotient = wide_t'(entry_q.ahead.ix >>> 2);
    for (int unsigned column = 0; column < Npipe + 3; column++) begin
      brick = quotient + wide_t'((32'(entry_q.ahead.ix[1:0]) + column) >> 2);
      if (brick < 0) clamped[column] = '0;
      else if (brick > wide_t'({1'b0, last_brick_q})) clamped[column] = last_brick_q;
      else clamped[column] = brick_idx_t'(brick);
      offset[column] = clamped[column][2:0] - clamped[0][2:0];
    end
    first_col = clamped[0][ColW-1:0];
    for (int unsigned lane = 0; lane < Npipe; lane++) begin
      lane_spans[lane] = (spans_t'(1) << offset[lane]) | (spans_t'(1) << offset[lane+3]);
    end
  end

  slot_t stage_q[2:LATENCY];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 2; stage <= LATENCY; stage++) stage_q[stage] <= '0;
    end else begin
      stage_q[2] <= '{
          valid: entry_q.valid && !flush_i,
          ends: entry_q.ends,
          need: entry_q.group && entry_q.ahead.z_ahead,
          need_bz: entry_q.ahead.bz,
          by_lo: entry_q.ahead.by_lo,
          by_hi: entry_q.ahead.by_hi,
          rows_ok: row_in(entry_q.ahead.by_lo, row_base) && row_in(entry_q.ahead.by_hi, row_base),
          row_lo: row_t'(entry_q.ahead.by_lo - row_base),
          row_hi: row_t'(entry_q.ahead.by_hi - row_base),
          first_col: first_col,
          lanes: lane_spans,
          poisoned: '{
              valid: entry_q.block_poison.valid,
              bz: entry_q.block_poison.bz,
              by: entry_q.block_poison.by,
              cols: poison_cols(entry_q.block_poison.mask, entry_q.block_poison.bx[ColW-1:0])
          },
          poison_row_ok: row_in(entry_q.block_poison.by, row_base),
          poison_row: row_t'(entry_q.block_poison.by - row_base)
      };
      for (int unsigned stage = 3; stage <= LATENCY; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
        stage_q[stage].valid <= stage_q[stage-1].valid && !flush_i;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Need-sets of the taken lanes
  // ---------------------------------------------------------------------

  slot_t taken_slot;
  spans_t need_spans;
  cols_t need_cols;
  apply_t apply_q;

  assign taken_slot = stage_q[LATENCY];

  always_comb begin
    need_spans = '0;
    for (int unsigned lane = 0; lane < Npipe; lane++) begin
      if (taken_i[lane]) need_spans |= taken_slot.lanes[lane];
    end
  end

  assign need_cols = rotate(cols_t'(need_spans), taken_slot.first_col);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apply_q <= '0;
    end else begin
      apply_q <= '{
          valid: taken_slot.valid && !flush_i,
          ends: taken_slot.ends,
          need: taken_slot.need && taken_slot.rows_ok && need_spans != '0,
          need_bz: taken_slot.need_bz,
          by_lo: taken_slot.by_lo,
          by_hi: taken_slot.by_hi,
          row_lo: taken_slot.row_lo,
          row_hi: taken_slot.row_hi,
          need_cols: need_cols,
          poisoned: taken_slot.poisoned,
          poison_row_ok: taken_slot.poison_row_ok,
          poison_row: taken_slot.poison_row
      };
    end
  end

  // ---------------------------------------------------------------------
  // Need map and recent events
  // ---------------------------------------------------------------------

  // Keep the needed bricks of two layers, one plane per bz parity
  // A plane has a row per brick row and a column per brick column modulo Columns. A layer's
  // needed bricks lie within its window and one brick either side, so no two of them share
  // a column.
  brick_idx_t tag_q[2];
  logic [1:0] tag_valid_q;
  poison_event_t recent_q[2];

  logic need;
  logic poison_valid;
  logic need_plane;
  logic poison_plane;
  logic [1:0] take_over;
  logic [1:0] poison_match;
  logic [2:0] need_hits;
  logic check;
  logic clear;
  logic poison_hit;
  cols_t poison_word;
  logic map_uncorrectable;

  assign need = apply_q.valid && apply_q.need;
  assign poison_valid = apply_q.valid && apply_q.poisoned.valid;
  assign need_plane = apply_q.need_bz[0];
  assign poison_plane = apply_q.poisoned.bz[0];
  assign clear = flush_i || (apply_q.valid && apply_q.ends);

  // Check the need-set against the last two events and this slot's own
  function automatic logic need_meets(poison_event_t stored, brick_idx_t bz, brick_idx_t by_lo,
                                      brick_idx_t by_hi, cols_t cols);
    return stored.valid && stored.bz == bz && (stored.by == by_lo || stored.by == by_hi) &&
        (stored.cols & cols) != '0;
  endfunction

  assign need_hits[0] = need_meets(
      recent_q[0], apply_q.need_bz, apply_q.by_lo, apply_q.by_hi, apply_q.need_cols
  );
  assign need_hits[1] = need_meets(
      recent_q[1], apply_q.need_bz, apply_q.by_lo, apply_q.by_hi, apply_q.need_cols
  );
  assign need_hits[2] = need_meets(
      apply_q.poisoned, apply_q.need_bz, apply_q.by_lo, apply_q.by_hi, apply_q.need_cols
  );

  // Check the event against the map before this cycle's need-set
  for (genvar plane = 0; plane < 2; plane++) begin : g_match
    assign poison_match[plane] = tag_valid_q[plane] && tag_q[plane] == apply_q.poisoned.bz;
  end

  assign check = poison_valid && apply_q.poison_row_ok && poison_match[poison_plane] && !flush_i;
  assign poison_hit = check && (poison_word & apply_q.poisoned.cols) != '0;

  // Take over a plane whose tag names another layer
  always_comb begin
    take_over = '0;
    if (need && !(tag_valid_q[need_plane] && tag_q[need_plane] == apply_q.need_bz)) begin
      take_over[need_plane] = 1'b1;
    end
    if (poison_valid && !poison_match[poison_plane] && !(need && need_plane == poison_plane)) begin
      take_over[poison_plane] = 1'b1;
    end
  end

  mvr_co_needmap #(
      .ROWS   (Rows),
      .COLUMNS(Columns)
  ) u_map (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .clear_i        (clear),
      .take_over_i    (take_over),
      .need_i         (need && !flush_i),
      .need_plane_i   (need_plane),
      .need_row_lo_i  (apply_q.row_lo),
      .need_row_hi_i  (apply_q.row_hi),
      .need_cols_i    (apply_q.need_cols),
      .check_i        (check),
      .check_plane_i  (poison_plane),
      .check_row_i    (apply_q.poison_row),
      .check_cols_o   (poison_word),
      .uncorrectable_o(map_uncorrectable),
      .ecc_o          (ecc_o)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned plane = 0; plane < 2; plane++) begin
        tag_q[plane]    <= '0;
        recent_q[plane] <= '0;
      end
      tag_valid_q <= '0;
    end else if (clear) begin
      for (int unsigned plane = 0; plane < 2; plane++) recent_q[plane].valid <= 1'b0;
      tag_valid_q <= '0;
    end else begin
      for (int unsigned plane = 0; plane < 2; plane++) begin
        if (take_over[plane]) begin
          tag_valid_q[plane] <= 1'b1;
          tag_q[plane] <= need && need_plane == plane[0] ? apply_q.need_bz : apply_q.poisoned.bz;
        end
      end
      if (poison_valid) begin
        recent_q[1] <= recent_q[0];
        recent_q[0] <= apply_q.poisoned;
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^in_meta_i;

  // Flag a need that meets a report, and an uncorrectable map word
  // The needs of a lost word may meet a later report, so the word poisons the flag it feeds.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) poison_o <= 1'b0;
    else poison_o <= apply_q.valid && !flush_i && (need && need_hits != '0 || poison_hit) ||
        map_uncorrectable;
  end

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

`ifndef SYNTHESIS
  initial begin
    assert (LATENCY >= 2 && Spans <= Columns && Columns >= WindowCols + 2)
    else $fatal(1, "next-layer poison: unsupported latency or sizes");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      taken_i != '0 |-> taken_slot.valid && !taken_slot.ends)
  else $error("taken lanes without their slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      entry_q.valid && entry_q.group && entry_q.ahead.z_ahead |->
      row_in(entry_q.ahead.by_lo, row_base) && row_in(entry_q.ahead.by_hi, row_base) &&
      entry_q.ahead.by_hi - entry_q.ahead.by_lo <= brick_idx_t'(1))
  else $error("footprint rows %0d to %0d outside the strip's brick rows",
              entry_q.ahead.by_lo, entry_q.ahead.by_hi);

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      entry_q.valid && entry_q.block_poison.valid |->
      (row_in(entry_q.block_poison.by, row_base) || !(entry_q.group || base_known_q)) &&
      entry_q.block_poison.mask >> WindowCols == '0)
  else $error("poisoned bricks outside the strip's rows or a block's window");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      need && poison_valid && need_plane == poison_plane |-> apply_q.need_bz == apply_q.poisoned.bz)
  else $error("need-set and event of one slot name layers %0d and %0d", apply_q.need_bz,
              apply_q.poisoned.bz);
`endif

endmodule
