// Slice buffer brick fill

module mvr_sb_fill #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    localparam int unsigned SLOTS = (CFG.strip_w + 14) / 4,
    localparam int unsigned SLOT_W = $clog2(SLOTS)
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               abort_i,
    input  mvr_pkg::job_cfg_t                  job_cfg_i,
    input  logic                               block_valid_i,
    output logic                               block_ready_o,
    input  mvr_pkg::block_cmd_t                block_i,
    output logic                               cmd_push_o,
    input  logic                               cmd_ready_i,
    output logic                               cmd_half_o,
    input  logic                               brick_valid_i,
    output logic                               brick_ready_o,
    input  mvr_pkg::fetch_brick_t              brick_i,
    input  logic                               release_i,
    input  logic                               release_half_i,
    output logic                  [       1:0] staged_o,
    output logic                  [       1:0] live_o,
    output logic                  [  SLOT_W:0] stage_count_o [               2],
    output logic                               stage_we_o,
    output logic                               stage_half_o,
    output logic                  [SLOT_W-1:0] stage_slot_o,
    output mvr_pkg::sb_slice_t                 stage_data_o  [mvr_pkg::SB_SPAN],
    output mvr_pkg::neighbours_t               stage_near_o  [               2][SLOTS],
    output mvr_pkg::block_poison_t             half_poison_o [               2],
    output mvr_pkg::ecc_event_t                slice_ecc_o,
    output mvr_pkg::ecc_event_t                beam_ecc_o
);

  import mvr_pkg::*;

  // A tiled strip also keeps the apron brick row on each side of its tile
  localparam int unsigned RowsB = (CFG.max_dim + BRICK_W - 1) / BRICK_W + 2;
  localparam int unsigned SliceBanks = 2;  // by brick row parity
  localparam int unsigned SliceParts = 2;  // by pairs of rows
  localparam int unsigned PartRows = BRICK_W / SliceParts;
  localparam int unsigned SliceDepth = (RowsB + SliceBanks - 1) / SliceBanks * SLOTS;
  localparam int unsigned SliceAddrW = $clog2(SliceDepth);
  localparam int unsigned CountW = SLOT_W + 1;
  localparam int unsigned SlotProdW = BRICK_IDX_W + CountW;
  localparam int unsigned DeltaW = BRICK_IDX_W + 2;
  localparam int unsigned StWrite = 1 + RAM_READ_LATENCY;

  typedef sb_line_t [BRICK_W-1:0] brick_rows_t;  // one slice of a brick, by row
  typedef brick_rows_t [BRICK_W-1:0] brick_lines_t;  // by slice, front first

  typedef enum logic [1:0] {
    FILL_IDLE,
    FILL_BASE,
    FILL_BRICKS,
    FILL_DRAIN
  } fill_state_e;

  fill_state_e                   state_q;
  logic                          half_next_q;
  logic                          fill_half_q;
  logic         [           1:0] owned_q;
  logic         [           1:0] staged_q;
  logic         [           1:0] live_q;
  logic         [    CountW-1:0] half_count_q     [         2];
  logic                          accept_block;
  logic                          block_has_bricks;

  // Block being filled
  brick_idx_t                    brow_q;
  brick_idx_t                    row_index;
  logic                          row_parity_q;
  brick_idx_t                    bz_q;
  brick_idx_t                    bx_first_q;
  logic         [    CountW-1:0] count_q;
  logic         [    CountW-1:0] index_q;
  logic                          first_layer_q;
  logic                          first_brow_q;
  logic                          forward_q;
  logic         [SliceAddrW-1:0] row_base_q;
  logic                          base_valid;
  logic         [ SlotProdW-1:0] base_product;
  logic         [    SLOT_W-1:0] read_slot_q;
  logic         [SliceAddrW-1:0] read_addr_q;
  block_poison_t                 half_poison_q    [         2];

  // Layer windows for slice buffer reads
  logic                          cur_valid_q;
  brick_idx_t                    cur_first_q;
  brick_idx_t                    cur_last_q;
  logic                          prev_valid_q;
  brick_idx_t                    prev_first_q;
  brick_idx_t                    prev_last_q;
  logic         [    SLOT_W-1:0] phys_base_q;
  logic signed  [    DeltaW-1:0] phys_shift;
  logic         [    SLOT_W-1:0] phys_base_next;

  // Brick pipeline
  logic                          accept_brick;
  logic                          accept_peek;
  logic         [    SLOT_W-1:0] peek_slot;
  neighbours_t                   near_q           [         2] [     SLOTS];
  brick_idx_t                    brick_x;
  logic                          slice_read;
  logic                          beam_read;
  brick_lines_t                  lines;
  logic         [     StWrite:1] pipe_valid_q;
  logic         [SliceBanks-1:0] slice_re_q;
  logic         [SliceBanks-1:0] slice_we_q;
  logic                          read_bank;
  logic                          beam_re_q;
  logic         [    SLOT_W-1:0] slot_q           [ 1:StWrite];
  logic         [SliceAddrW-1:0] addr_q           [ 1:StWrite];
  logic         [     StWrite:1] slice_read_q;
  logic         [     StWrite:1] beam_read_q;
  logic         [     StWrite:1] last_q;
  brick_lines_t                  lines_q          [ 1:StWrite];

  // RAM ports
  sb_line_t     [   BRICK_W-1:0] slice_wdata;
  sb_line_t     [   BRICK_W-1:0] slice_rdata;
  logic                          slice_rpoison;
  sb_line_t     [  PartRows-1:0] bank_rdata       [SliceBanks] [SliceParts];
  logic                          bank_rpoison     [SliceBanks] [SliceParts];
  logic                          bank_corr        [SliceBanks] [SliceParts];
  logic                          bank_uncorr      [SliceBanks] [SliceParts];
  logic         [SliceAddrW-1:0] bank_ecc_addr    [SliceBanks] [SliceParts];
  logic                          bank_rvalid      [SliceBanks] [SliceParts];
  sb_slice_t                     beam_wdata;
  sb_slice_t                     beam_rdata;
  logic                          beam_rpoison;
  logic                          beam_corr;
  logic                          beam_uncorr;
  logic         [    SLOT_W-1:0] beam_ecc_addr;
  logic                          beam_rvalid;
  sb_line_t     [   SB_SPAN-1:0] beam_lines;
  sb_line_t     [   BRICK_W-1:0] slice_lines;

  // Count a tiled strip's brick rows from its tile's apron row, so every tile fits
  assign row_index = !block_i.partial ? block_i.brow : block_i.brow -
      brick_idx_t'(block_i.subvol.org_y >> 2) + brick_idx_t'(block_i.subvol.org_y != '0);

  // Accept block commands
  assign block_has_bricks = !block_i.empty && !block_i.flush;
  assign block_ready_o = !abort_i && state_q == FILL_IDLE && !owned_q[half_next_q] && cmd_ready_i;
  assign accept_block = block_valid_i && block_ready_o;
  assign cmd_push_o = accept_block;
  assign cmd_half_o = half_next_q;

  // Shift the physical slot base with the layer window
  assign phys_shift = DeltaW'(phys_base_q) + DeltaW'(block_i.bx_first) - DeltaW'(cur_first_q);

  always_comb begin
    if (!cur_valid_q) phys_base_next = '0;
    else if (phys_shift < 0) phys_base_next = SLOT_W'(phys_shift + DeltaW'(SLOTS));
    else if (phys_shift >= DeltaW'(SLOTS)) phys_base_next = SLOT_W'(phys_shift - DeltaW'(SLOTS));
    else phys_base_next = SLOT_W'(phys_shift);
  end

  // Fill state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= FILL_IDLE;
      half_next_q   <= 1'b0;
      fill_half_q   <= 1'b0;
      owned_q       <= '0;
      staged_q      <= '0;
      index_q       <= '0;
      cur_valid_q   <= 1'b0;
      prev_valid_q  <= 1'b0;
      phys_base_q   <= '0;
      first_layer_q <= 1'b0;
      first_brow_q  <= 1'b0;
    end else begin
      if (abort_i) begin
        state_q      <= FILL_IDLE;
        half_next_q  <= 1'b0;
        owned_q      <= '0;
        staged_q     <= '0;
        cur_valid_q  <= 1'b0;
        prev_valid_q <= 1'b0;
      end else begin
        if (release_i) begin
          owned_q[release_half_i]  <= 1'b0;
          staged_q[release_half_i] <= 1'b0;
        end
        if (pipe_valid_q[StWrite] && last_q[StWrite]) staged_q[fill_half_q] <= 1'b1;

        case (state_q)
          FILL_IDLE: begin
            if (accept_block) begin
              owned_q[half_next_q] <= 1'b1;
              half_next_q          <= !half_next_q;
              fill_half_q          <= half_next_q;
              first_layer_q        <= block_i.first_layer;
              first_brow_q         <= block_i.first_brow;
              index_q              <= '0;
              if (block_has_bricks) state_q <= FILL_BASE;
              else staged_q[half_next_q] <= 1'b1;
              if (!block_i.flush && block_i.first_brow) begin
                cur_valid_q  <= !block_i.empty;
                prev_valid_q <= cur_valid_q && !block_i.first_layer;
                phys_base_q  <= block_i.first_layer ? '0 : phys_base_next;
              end
            end
          end
          FILL_BASE: begin
            if (base_valid) state_q <= FILL_BRICKS;
          end
          FILL_BRICKS: begin
            if (accept_brick) begin
              index_q <= index_q + 1'b1;
              if (index_q == count_q - 1'b1) state_q <= FILL_DRAIN;
            end
          end
          default: begin
            // The next block reads the beam buffer from its first brick on, so it waits
            // until the last brick of this one is written.
            if (pipe_valid_q == '0) state_q <= FILL_IDLE;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      brow_q       <= '0;
      row_parity_q <= 1'b0;
      bz_q         <= '0;
      bx_first_q   <= '0;
      count_q      <= '0;
      half_count_q <= '{default: '0};
      forward_q    <= 1'b0;
      cur_first_q  <= '0;
      cur_last_q   <= '0;
      prev_first_q <= '0;
      prev_last_q  <= '0;
      row_base_q   <= '0;
    end else begin
      if (accept_block) begin
        brow_q <= block_i.brow;
        row_parity_q <= row_index[0];
        bz_q <= block_i.bz;
        bx_first_q <= block_i.bx_first;
        count_q <= CountW'(block_i.bx_last - block_i.bx_first + 1'b1);
        half_count_q[half_next_q] <= block_has_bricks ?
            CountW'(block_i.bx_last - block_i.bx_first + 1'b1) : '0;
        forward_q <= !job_cfg_i.setup.sy[SHEAR_W-1];
        if (!block_i.flush && block_i.first_brow) begin
          cur_first_q  <= block_i.bx_first;
          cur_last_q   <= block_i.bx_last;
          prev_first_q <= cur_first_q;
          prev_last_q  <= cur_last_q;
        end
      end
      if (base_valid) row_base_q <= SliceAddrW'(base_product);
    end
  end

  // Step the slice buffer address with the brick index
  // Keeping the address a brick ahead takes the wrap decision off the path to the macros.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_slot_q <= '0;
      read_addr_q <= '0;
    end else if (base_valid) begin
      read_slot_q <= phys_base_q;
      read_addr_q <= SliceAddrW'(base_product) + SliceAddrW'(phys_base_q);
    end else if (accept_brick) begin
      if (read_slot_q == SLOT_W'(SLOTS - 1)) begin
        read_slot_q <= '0;
        read_addr_q <= row_base_q;
      end else begin
        read_slot_q <= read_slot_q + 1'b1;
        read_addr_q <= read_addr_q + 1'b1;
      end
    end
  end

  // Find the brick row in the slice buffer
  mvr_mul #(
      .A_W   (BRICK_IDX_W),
      .B_W   (CountW),
      .SIGNED(1'b0)
  ) u_row_base (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(accept_block && block_has_bricks),
      .a_i    (row_index >> 1),
      .b_i    (CountW'(SLOTS)),
      .valid_o(base_valid),
      .p_o    (base_product)
  );

  // Accept bricks
  assign brick_ready_o = !abort_i && state_q == FILL_BRICKS;
  assign accept_brick = brick_valid_i && brick_ready_o && !brick_i.peek;
  assign accept_peek = brick_valid_i && brick_ready_o && brick_i.peek;
  assign peek_slot = SLOT_W'(brick_i.pos.px - bx_first_q);

  // Keep the bitmap bits of each column's brick and its neighbours
  // Neighbour bits arrive with or ahead of the block's own bricks, so they are all in place
  // by the time the half is staged.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned half = 0; half < 2; half++) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) near_q[half][slot] <= '0;
      end
    end else begin
      if (accept_block) begin
        for (int unsigned slot = 0; slot < SLOTS; slot++) near_q[half_next_q][slot] <= '0;
      end
      if (accept_peek) near_q[fill_half_q][peek_slot][brick_i.neighbour] <= brick_i.skipped;

      // Update the brick's own column
      // The compare with each slot keeps the index inside the array, whose size need not be
      // a power of two.
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (accept_brick && index_q == CountW'(slot)) begin
          near_q[fill_half_q][slot] <= near_q[fill_half_q][slot] | brick_i.near_empty;
          near_q[fill_half_q][slot][NEIGHBOUR_SELF] <= brick_i.skipped;
        end
      end
    end
  end

  assign stage_near_o = near_q;

  // Note each half's own poisoned bricks
  // A block of the strip's first layer gets no entry, because no sample of the strip lies in
  // the layer before it to read its bricks from there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      half_poison_q <= '{default: '0};
    end else begin
      if (accept_block) begin
        half_poison_q[half_next_q] <= '{
            valid: block_has_bricks && !block_i.first_layer,
            bz: block_i.bz,
            by: block_i.brow,
            bx: block_i.bx_first,
            mask: '0
        };
      end
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (accept_brick && brick_i.poisoned && index_q == CountW'(slot)) begin
          half_poison_q[fill_half_q].mask[slot] <= 1'b1;
        end
      end
    end
  end

  assign half_poison_o = half_poison_q;

  // Mark a half live once a fetched brick lands in it
  // The flag is set when the brick is accepted, so it is final by the time the half is staged.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= '0;
    end else if (abort_i) begin
      live_q <= '0;
    end else begin
      if (release_i) live_q[release_half_i] <= 1'b0;
      if (accept_brick && !brick_i.skipped) live_q[fill_half_q] <= 1'b1;
    end
  end

  assign live_o = live_q;
  assign brick_x = bx_first_q + BRICK_IDX_W'(index_q);
  assign slice_read = accept_brick && !first_layer_q && prev_valid_q &&
      brick_x >= prev_first_q && brick_x <= prev_last_q;
  assign beam_read = accept_brick && !first_brow_q;

  // Reorder voxels to slice, row and column
  always_comb begin
    for (int unsigned t = 0; t < BRICK_W; t++) begin
      for (int unsigned y = 0; y < BRICK_W; y++) begin
        lines[t][y].poisoned = brick_i.poisoned;
        for (int unsigned x = 0; x < BRICK_W; x++) begin
          int unsigned z;
          int unsigned index;
          z = job_cfg_i.setup.dir_neg ? BRICK_W - 1 - t : t;
          case (job_cfg_i.setup.major)
            AXIS_X:  index = z + BRICK_W * x + BRICK_W * BRICK_W * y;
            AXIS_Y:  index = y + BRICK_W * z + BRICK_W * BRICK_W * x;
            default: index = x + BRICK_W * y + BRICK_W * BRICK_W * z;
          endcase
          lines[t][y].voxels[x] = brick_i.skipped || brick_i.poisoned ? '0 : brick_i.voxels[index];
        end
      end
    end
  end

  // Pipeline bricks past the buffer reads
  // Both buffers are read a cycle after the brick is taken, from registered enables and
  // addresses, because the slice buffer's macros cannot take logic in front of their pins.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_valid_q <= '0;
      slice_re_q   <= '0;
      slice_we_q   <= '0;
      beam_re_q    <= 1'b0;
    end else begin
      pipe_valid_q[1] <= accept_brick && !abort_i;
      for (int unsigned stage = 2; stage <= StWrite; stage++) begin
        pipe_valid_q[stage] <= pipe_valid_q[stage-1] && !abort_i;
      end
      for (int unsigned bank = 0; bank < SliceBanks; bank++) begin
        slice_re_q[bank] <= slice_read && !abort_i && read_bank == bank[0];
        slice_we_q[bank] <= pipe_valid_q[StWrite-1] && !abort_i && read_bank == bank[0];
      end
      beam_re_q <= beam_read && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_brick) begin
      slot_q[1]       <= SLOT_W'(index_q);
      addr_q[1]       <= read_addr_q;
      slice_read_q[1] <= slice_read;
      beam_read_q[1]  <= beam_read;
      last_q[1]       <= index_q == count_q - 1'b1;
      lines_q[1]      <= lines;
    end
    for (int unsigned stage = 2; stage <= StWrite; stage++) begin
      if (pipe_valid_q[stage-1]) begin
        slot_q[stage]       <= slot_q[stage-1];
        addr_q[stage]       <= addr_q[stage-1];
        slice_read_q[stage] <= slice_read_q[stage-1];
        beam_read_q[stage]  <= beam_read_q[stage-1];
        last_q[stage]       <= last_q[stage-1];
        lines_q[stage]      <= lines_q[stage-1];
      end
    end
  end

  // Last slice of each brick row, kept for the next layer
  assign slice_wdata = lines_q[StWrite][BRICK_W-1];

  // Split the buffer by brick row and by row pairs
  // A block stays in one bank, and its reads return before the next block is taken.
  assign read_bank   = row_parity_q;

  for (genvar bank = 0; bank < SliceBanks; bank++) begin : g_slice_bank
    for (genvar part = 0; part < SliceParts; part++) begin : g_part
      mvr_ram_dp #(
          .DEPTH   (SliceDepth),
          .DATA_W  ($bits(sb_line_t) * PartRows),
          .ARRAY_ID(ARR_SLICE)
      ) u_slice (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .we_i        (slice_we_q[bank]),
          .waddr_i     (addr_q[StWrite]),
          .wdata_i     (slice_wdata[part*PartRows+:PartRows]),
          .re_i        (slice_re_q[bank]),
          .raddr_i     (addr_q[1]),
          .rvalid_o    (bank_rvalid[bank][part]),
          .rdata_o     (bank_rdata[bank][part]),
          .rpoison_o   (bank_rpoison[bank][part]),
          .ecc_corr_o  (bank_corr[bank][part]),
          .ecc_uncorr_o(bank_uncorr[bank][part]),
          .ecc_addr_o  (bank_ecc_addr[bank][part])
      );
    end
  end

  // Take the read bank's rows, poisoned together as one word
  always_comb begin
    slice_rpoison = 1'b0;
    for (int unsigned part = 0; part < SliceParts; part++) begin
      slice_rdata[part*PartRows+:PartRows] = bank_rdata[read_bank][part];
      slice_rpoison |= bank_rpoison[read_bank][part];
    end
  end

  // Lag row of each brick column, kept for the next brick row
  always_comb begin
    beam_wdata[0] = slice_read_q[StWrite] ? slice_lines[forward_q?BRICK_W-1 : 0] : '0;
    for (int unsigned t = 0; t < BRICK_W; t++) begin
      beam_wdata[t+1] = lines_q[StWrite][t][forward_q?BRICK_W-1 : 0];
    end
  end

  mvr_ram_dp #(
      .DEPTH   (SLOTS),
      .DATA_W  ($bits(beam_wdata)),
      .ARRAY_ID(ARR_BEAM)
  ) u_beam (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .we_i        (pipe_valid_q[StWrite]),
      .waddr_i     (slot_q[StWrite]),
      .wdata_i     (beam_wdata),
      .re_i        (beam_re_q),
      .raddr_i     (slot_q[1]),
      .rvalid_o    (beam_rvalid),
      .rdata_o     (beam_rdata),
      .rpoison_o   (beam_rpoison),
      .ecc_corr_o  (beam_corr),
      .ecc_uncorr_o(beam_uncorr),
      .ecc_addr_o  (beam_ecc_addr)
  );

  // Mark lines of an uncorrectable read as poisoned
  always_comb begin
    for (int unsigned row = 0; row < BRICK_W; row++) begin
      slice_lines[row] = slice_rdata[row];
      slice_lines[row].poisoned = slice_rdata[row].poisoned || slice_rpoison;
    end
    for (int unsigned slice = 0; slice < SB_SPAN; slice++) begin
      beam_lines[slice] = beam_rdata[slice];
      beam_lines[slice].poisoned = beam_rdata[slice].poisoned || beam_rpoison;
    end
  end

  // Assemble the staged column
  for (genvar slice = 0; slice < SB_SPAN; slice++) begin : g_stage_slice
    sb_line_t lag_line;
    sb_line_t body_line[BRICK_W];

    assign lag_line = beam_read_q[StWrite] ? beam_lines[slice] : '0;

    for (genvar row = 0; row < BRICK_W; row++) begin : g_body
      if (slice == 0) begin : g_lag_slice
        assign body_line[row] = slice_read_q[StWrite] ? slice_lines[row] : '0;
      end else begin : g_brick_slice
        assign body_line[row] = lines_q[StWrite][slice-1][row];
      end
    end

    for (genvar row = 0; row < SB_SPAN; row++) begin : g_row
      if (row == 0) begin : g_first
        assign stage_data_o[slice][row] = forward_q ? lag_line : body_line[0];
      end else if (row == SB_SPAN - 1) begin : g_last
        assign stage_data_o[slice][row] = forward_q ? body_line[BRICK_W-1] : lag_line;
      end else begin : g_inner
        assign stage_data_o[slice][row] = forward_q ? body_line[row-1] : body_line[row];
      end
    end
  end

  assign stage_we_o    = pipe_valid_q[StWrite];
  assign stage_half_o  = fill_half_q;
  assign stage_slot_o  = slot_q[StWrite];
  assign staged_o      = staged_q;
  assign stage_count_o = half_count_q;

  // Report buffer errors
  always_comb begin
    slice_ecc_o          = '0;
    slice_ecc_o.array_id = ARR_SLICE;
    for (int bank = SliceBanks - 1; bank >= 0; bank--) begin
      for (int part = SliceParts - 1; part >= 0; part--) begin
        if (bank_corr[bank][part] || bank_uncorr[bank][part]) begin
          slice_ecc_o.index = 32'({bank[0], bank_ecc_addr[bank][part]});
        end
        slice_ecc_o.corrected += ecc_count_t'(bank_corr[bank][part]);
        slice_ecc_o.uncorrected += ecc_count_t'(bank_uncorr[bank][part]);
      end
    end
    beam_ecc_o             = '0;
    beam_ecc_o.corrected   = ecc_count_t'(beam_corr);
    beam_ecc_o.uncorrected = ecc_count_t'(beam_uncorr);
    beam_ecc_o.array_id    = ARR_BEAM;
    beam_ecc_o.index       = 32'(beam_ecc_addr);
  end

  // Fields read elsewhere
  logic unused_inputs;
  assign unused_inputs = ^{job_cfg_i, block_i, base_product};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_block && block_has_bricks |->
                   32'(row_index) < RowsB)
  else $error("brick row %0d outside the slice buffer", $sampled(row_index));

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_brick |->
                   brick_i.pos.px == brick_x && brick_i.pos.py == brow_q &&
                   brick_i.pos.pz == bz_q)
  else $error("brick out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_brick |-> 32'(index_q) < SLOTS)
  else $error("brick index %0d past the staged columns", $sampled(index_q));

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_peek |->
                   brick_i.pos.px >= bx_first_q && CountW'(peek_slot) < count_q &&
                   brick_i.pos.py == brow_q && brick_i.pos.pz == bz_q && index_q == '0)
  else $error("neighbour bit out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slice_re_q != '0 && pipe_valid_q[StWrite] |->
                   addr_q[1] != addr_q[StWrite])
  else $error("slice buffer read and write of one word in a cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_brick |->
                   32'(read_slot_q) == (32'(phys_base_q) + 32'(index_q)) % SLOTS &&
                   read_addr_q == row_base_q + SliceAddrW'(read_slot_q))
  else $error("slice buffer address out of step with the brick index");

  assert property (@(posedge clk_i) disable iff (!rst_ni) beam_re_q && pipe_valid_q[StWrite] |->
                   slot_q[1] != slot_q[StWrite])
  else $error("beam buffer read and write of one word in a cycle");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pipe_valid_q[StWrite] && slice_read_q[StWrite] |->
                   bank_rvalid[read_bank][0] && bank_rvalid[read_bank][1])
  else $error("slice buffer read lost");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pipe_valid_q[StWrite] && beam_read_q[StWrite] |->
                   beam_rvalid)
  else $error("beam buffer read lost");

  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_block |->
                   block_i.flush || block_i.empty ||
                   block_i.bx_last - block_i.bx_first < BRICK_IDX_W'(SLOTS))
  else $error("brick window wider than the staging");

  assert property (@(posedge clk_i) disable iff (!rst_ni) release_i |-> owned_q[release_half_i])
  else $error("release of a free half");

  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_we_o |-> owned_q[fill_half_q] &&
                   !staged_q[fill_half_q])
  else $error("fill into a half in use");

  initial begin
    assert (SLOTS <= WINDOW_BRICKS)
    else $fatal(1, "staged window wider than the poisoned-brick mask");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q[0] |-> owned_q[0])
  else $error("staging half 0 live while free");

  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q[1] |-> owned_q[1])
  else $error("staging half 1 live while free");
`endif

endmodule
