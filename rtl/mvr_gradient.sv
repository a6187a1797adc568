// Gradient unit

module mvr_gradient #(
    parameter  mvr_pkg::cfg_t CFG   = mvr_pkg::CFG_DEFAULT,
    localparam int unsigned   LANES = CFG.npipe + 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  mvr_pkg::job_cfg_t     job_cfg_i,
    input  logic                  abort_i,
    input  logic                  in_valid_i,
    input  mvr_pkg::lane_meta_t   in_meta_i,
    input  mvr_pkg::lane_sample_t in_lane_i  [    LANES],
    output logic                  out_valid_o,
    output mvr_pkg::lane_meta_t   out_meta_o,
    output mvr_pkg::lane_grad_t   out_lane_o [CFG.npipe],
    output mvr_pkg::ecc_event_t   block_ecc_o,
    output mvr_pkg::ecc_event_t   layer_ecc_o
);

  import mvr_pkg::*;

  localparam int unsigned NPIPE = CFG.npipe;
  localparam int unsigned GROUPS = CFG.strip_w / CFG.npipe;
  localparam int unsigned GroupW = GROUPS > 1 ? $clog2(GROUPS) : 1;
  localparam int unsigned WideW = COORD_W + 4;
  localparam int unsigned RingRows = 2 * CFG.max_dim;
  localparam int unsigned Reads = 5;
  localparam int unsigned BlockBanks = 16;
  localparam int unsigned LayerBanks = 8;
  localparam int unsigned BlockDepth = 16 << GroupW;
  localparam int unsigned LayerRows = CFG.max_dim + 16;
  localparam int unsigned LayerDepth = (LayerRows / 4) << GroupW;
  localparam int unsigned BlockAddrW = $clog2(BlockDepth);
  localparam int unsigned LayerAddrW = $clog2(LayerDepth);
  localparam int unsigned AddrW = LayerAddrW > BlockAddrW ? LayerAddrW : BlockAddrW;
  localparam int unsigned LaneLatency = gr_lane_latency();
  localparam int unsigned StData = 3 + RAM_READ_LATENCY;

  // The issue stage takes the held abort a cycle after the pulse, so the interpolator can
  // deliver bundles of the aborted job for one cycle more than its latency.
  localparam int unsigned DropCycles = ip_latency() + 1;
  localparam int unsigned DropW = $clog2(DropCycles + 1);

  typedef logic signed [WideW-1:0] wide_t;

  // Read positions, relative to the centre (v, m) = (v' - delta, m' - 1) of slot (v', m')
  typedef enum logic [2:0] {
    RD_CENTRE = 3'd0,  // (v, m)
    RD_BACK   = 3'd1,  // (v - delta, m)
    RD_AHEAD  = 3'd2,  // (v + delta, m)
    RD_BEFORE = 3'd3,  // (v, m - 1)
    RD_AFTER  = 3'd4   // (v, m + 1)
  } read_e;

  typedef struct packed {
    logic [PLANE_W-1:0] m;
    bp_coord_t          v;
  } tag_t;

  // Stored word
  // The edge lanes feed only the x neighbours of the inner lanes, so they keep their exists
  // flag and fine sample. Their other flags are never read.
  typedef struct packed {
    gr_neighbour_t            high;
    lane_sample_t [NPIPE-1:0] inner;
    gr_neighbour_t            low;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  typedef struct packed {
    logic             real_pos;  // sample group issued with an existing ray
    logic             layer;     // in the layer store
    logic [3:0]       bank;
    logic [AddrW-1:0] addr;
    tag_t             tag;
  } access_t;

  // Plane constants of m' - 2 .. m'
  typedef struct packed {
    logic                      valid;       // plane index in 0 .. P - 1
    logic signed [PLANE_W+1:0] m;
    logic signed [COORD_W-1:0] iy0;
    logic signed [COORD_W-1:0] y_round;
    logic [BRICK_IDX_W-1:0]    layer;
    logic                      group_real;  // a ray of the group lies inside along x
  } plane_info_t;

  // Input stage
  job_cfg_t                      job_q;
  logic         [     DropW-1:0] drop_q;
  logic                          accept;
  logic                          valid1_q;
  lane_meta_t                    meta1_q;
  lane_sample_t                  lanes1_q            [     LANES];
  pos_t                          fx1_q               [         3];
  pos_t                          fy1_q               [         3];

  // Address stage
  logic                          valid2_q;
  lane_meta_t                    meta2_q;
  lane_sample_t                  lanes2_q            [     LANES];
  plane_info_t                   plane2_q            [         3];
  logic                          tail2_q;
  logic                          tail_now;
  plane_info_t                   plane_now           [         3];
  wide_t                         delta;
  wide_t                         nx;
  wide_t                         ny;
  wide_t                         nz;
  wide_t                         plane_count;
  wide_t                         last_layer;
  wide_t                         pad;
  wide_t                         u_first;
  wide_t                         u_last;
  logic         [    GroupW-1:0] group;
  wide_t                         row_origin;
  wide_t                         layer_origin;
  wide_t                         beam_own;
  wide_t                         beam_centre;
  access_t                       read_acc            [     Reads];
  access_t                       write_acc;
  logic                          emit2;
  logic                          own_real;
  logic                          own_lanes;
  entry_t                        write_entry;

  // Access stage
  logic                          own_real_q;
  logic                          tail_write_q;
  logic                          write_layer_q;
  logic         [           3:0] write_bank_q;
  logic         [BlockAddrW-1:0] write_addr_q;
  logic         [           2:0] tail_bank_q;
  logic         [     AddrW-1:0] tail_addr_q;
  entry_t                        write_entry_q;

  // Banks
  logic         [BlockBanks-1:0] block_re;
  logic         [BlockAddrW-1:0] block_raddr         [BlockBanks];
  entry_t                        block_rdata         [BlockBanks];
  logic         [BlockBanks-1:0] block_poison;
  logic         [BlockBanks-1:0] block_corr;
  logic         [BlockBanks-1:0] block_uncorr;
  logic         [BlockAddrW-1:0] block_ecc_addr      [BlockBanks];
  logic         [LayerBanks-1:0] layer_re;
  logic         [LayerAddrW-1:0] layer_raddr         [LayerBanks];
  entry_t                        layer_rdata         [LayerBanks];
  logic         [LayerBanks-1:0] layer_poison;
  logic         [LayerBanks-1:0] layer_corr;
  logic         [LayerBanks-1:0] layer_uncorr;
  logic         [LayerAddrW-1:0] layer_ecc_addr      [LayerBanks];
  logic         [BlockBanks-1:0] unused_block_rvalid;
  logic         [LayerBanks-1:0] unused_layer_rvalid;

  // Read return stage
  logic         [      StData:3] valid_read_q;
  logic         [      StData:3] emit_read_q;
  access_t                       read_q              [  3:StData] [Reads];
  entry_t                        read_entry          [     Reads];
  lane_sample_t                  read_lanes          [     Reads] [LANES];
  logic                          read_poison         [     Reads];
  lane_meta_t                    meta_read_q         [  3:StData];

  // Stencil stage
  logic                          valid5_q;
  logic                          emit5_q;
  lane_meta_t                    meta5_q;
  gr_stencil_t                   stencil5_q          [     NPIPE];
  gr_stencil_t                   stencil             [     NPIPE];
  lane_meta_t                    centre_meta;
  logic                          pass5;
  logic                          report5;
  logic         [     NPIPE-1:0] lane_valid;
  lane_meta_t                    meta_out;
  logic                          valid_out;

  // Memory error reports
  ecc_event_t                    block_ecc;
  ecc_event_t                    layer_ecc;
  ecc_event_t                    block_ecc_q;
  ecc_event_t                    layer_ecc_q;

  // Copy the job configuration
  // A job's first slot reaches this unit many cycles after its configuration changes, so
  // a copy one cycle late is never stale when read. It keeps the ports off the address paths.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) job_q <= '0;
    else job_q <= job_cfg_i;
  end

  // Read the job geometry
  assign delta = job_q.setup.sy[SHEAR_W-1] ? wide_t'(-1) : wide_t'(1);
  assign nx = wide_t'(job_q.setup.px);
  assign ny = wide_t'(job_q.setup.py);
  assign nz = wide_t'(job_q.setup.pz);
  assign plane_count = nz <<< job_q.desc.ss_log2;
  assign pad = job_q.setup.dir_neg ? wide_t'((-nz) & wide_t'(BRICK_W - 1)) : '0;
  assign last_layer = ((nz + wide_t'(3)) >>> 2) - wide_t'(1);

  // Drop the aborted job's bundles still in the interpolator
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drop_q <= '0;
    else if (abort_i) drop_q <= DropW'(DropCycles);
    else if (drop_q != '0) drop_q <= drop_q - 1'b1;
  end

  assign accept = in_valid_i && !abort_i && drop_q == '0;

  // Register the slot and the offsets of planes m' - 2 and m' - 1
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid1_q <= 1'b0;
    else valid1_q <= accept;
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i) begin
      meta1_q  <= in_meta_i;
      lanes1_q <= in_lane_i;
      fx1_q[2] <= in_meta_i.fx_exact;
      fy1_q[2] <= in_meta_i.fy_exact;
      fx1_q[1] <= in_meta_i.fx_exact - job_q.setup.dax;
      fy1_q[1] <= in_meta_i.fy_exact - job_q.setup.day;
      fx1_q[0] <= in_meta_i.fx_exact - (job_q.setup.dax <<< 1);
      fy1_q[0] <= in_meta_i.fy_exact - (job_q.setup.day <<< 1);
    end
  end

  // Find the strip's last ray
  always_comb begin
    u_first = wide_t'(meta1_q.u0) - (wide_t'(meta1_q.group) <<< $clog2(NPIPE));
    u_last  = u_first + wide_t'(CFG.strip_w - 1);
    if (u_last > wide_t'(job_q.setup.bp_width) - wide_t'(1))
      u_last = wide_t'(job_q.setup.bp_width) - wide_t'(1);
  end

  // Place the three planes in their layers
  always_comb begin
    tail_now = 1'b0;
    for (int unsigned index = 0; index < 3; index++) begin
      wide_t plane_m;
      wide_t step;
      wide_t next_step;
      wide_t layer;
      wide_t u0;
      wide_t x_round;
      plane_now[index] = '0;
      plane_m = wide_t'(meta1_q.m) - wide_t'(2 - index);
      plane_now[index].m = (PLANE_W + 2)'(plane_m);
      plane_now[index].valid = plane_m >= 0 && plane_m < plane_count;
      plane_now[index].iy0 = COORD_W'(fy1_q[index] >>> POS_FRAC);
      x_round = wide_t'(pos_round(fx1_q[index]));
      plane_now[index].y_round = COORD_W'(pos_round(fy1_q[index]));
      u0 = wide_t'(meta1_q.u0);
      plane_now[index].group_real = u0 <= u_last &&
          u0 + x_round <= nx - 1 &&
          u0 + wide_t'(NPIPE - 1) + x_round >= 0;

      // Count layers as the plane stage does, with the last layer taking every later plane
      step = wide_t'(plane_step(plane_m, job_q.desc.ss_log2));
      layer = (step + wide_t'(1) + pad) >>> 2;
      if (layer > last_layer) layer = last_layer;
      plane_now[index].layer = BRICK_IDX_W'(layer);

      // Mark the last two planes of a layer that another layer follows
      next_step = wide_t'(plane_step(plane_m + wide_t'(2), job_q.desc.ss_log2));
      if (index == 2)
        tail_now = ((next_step + wide_t'(1) + pad) >>> 2) != layer && layer < last_layer;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid2_q <= 1'b0;
    else valid2_q <= valid1_q && !abort_i;
  end

  always_ff @(posedge clk_i) begin
    if (valid1_q) begin
      meta2_q  <= meta1_q;
      lanes2_q <= lanes1_q;
      plane2_q <= plane_now;
      tail2_q  <= tail_now;
    end
  end

  // Address the six samples of the slot
  // The layer store holds two planes in a ring of LayerRows rows, turned by 8 rows per layer.
  // Layer L + 1 then writes row r where layer L kept row r - 8 (against the drift), two
  // blocks back, which no later slot reads, so one copy serves both layers.
  function automatic access_t locate(plane_info_t plane, wide_t beam, logic layer_store,
                                     logic [GroupW-1:0] group_in, wide_t ny_in, wide_t delta_in,
                                     wide_t row_origin_in, wide_t layer_origin_in);
    access_t result;
    wide_t   row;
    wide_t   shift;
    wide_t   ring_row;
    result = '0;
    row = wide_t'(plane.iy0) + beam;
    result.real_pos = plane.valid && plane.group_real && beam + wide_t'(plane.y_round) >= 0 &&
        beam + wide_t'(plane.y_round) <= ny_in - 1;
    result.layer = layer_store;
    result.tag.m = PLANE_W'(plane.m);
    result.tag.v = bp_coord_t'(beam);
    if (result.layer) begin
      shift = (wide_t'(plane.layer) - layer_origin_in) <<< 3;
      if (shift < 0) shift = shift + wide_t'(LayerRows);
      if (shift >= wide_t'(LayerRows)) shift = shift - wide_t'(LayerRows);
      ring_row = row - row_origin_in + wide_t'(1);
      ring_row = delta_in > 0 ? ring_row - shift : ring_row + shift;
      if (ring_row < 0) ring_row = ring_row + wide_t'(LayerRows);
      if (ring_row < 0) ring_row = ring_row + wide_t'(LayerRows);
      if (ring_row >= wide_t'(LayerRows)) ring_row = ring_row - wide_t'(LayerRows);
      if (ring_row >= wide_t'(LayerRows)) ring_row = ring_row - wide_t'(LayerRows);
      result.bank = {1'b0, plane.m[0], ring_row[1:0]};
      result.addr = AddrW'({ring_row >>> 2, group_in});
    end else begin
      result.bank = {plane.m[1:0], row[1:0]};
      result.addr = AddrW'({plane.m[4:2], row[2], group_in});
    end
    return result;
  endfunction

  // Count layer store rows and layers from the subvolume's origin, so a tile far into the
  // volume stays within the ring's two wraps
  assign row_origin = wide_t'(meta2_q.org_y);
  assign layer_origin = wide_t'(meta2_q.org_z) >>> 2;

  assign group = GroupW'(meta2_q.group);
  assign beam_own = wide_t'($signed(meta2_q.v));
  assign beam_centre = beam_own - delta;

  always_comb begin
    read_acc[RD_CENTRE] = locate(
      plane2_q[1],
      beam_centre,
      plane2_q[1].layer != plane2_q[2].layer,
      group,
      ny,
      delta,
      row_origin,
      layer_origin
    );
    read_acc[RD_BACK] = locate(
      plane2_q[1],
      beam_centre - delta,
      plane2_q[1].layer != plane2_q[2].layer,
      group,
      ny,
      delta,
      row_origin,
      layer_origin
    );
    read_acc[RD_AHEAD] = locate(
      plane2_q[1],
      beam_own,
      plane2_q[1].layer != plane2_q[2].layer,
      group,
      ny,
      delta,
      row_origin,
      layer_origin
    );
    read_acc[RD_BEFORE] = locate(
      plane2_q[0],
      beam_centre,
      plane2_q[0].layer != plane2_q[2].layer,
      group,
      ny,
      delta,
      row_origin,
      layer_origin
    );
    read_acc[RD_AFTER] =
        locate(plane2_q[2], beam_centre, 1'b0, group, ny, delta, row_origin, layer_origin);
    write_acc = locate(plane2_q[2], beam_own, 1'b0, group, ny, delta, row_origin, layer_origin);
    if (meta2_q.kind != TOK_GROUP) begin
      for (int unsigned index = 0; index < Reads; index++) read_acc[index].real_pos = 1'b0;
      write_acc.real_pos = 1'b0;
    end

    // Drop a slot whose centre the subvolume does not own, but keep its samples
    if (!meta2_q.owns_centre) begin
      for (int unsigned index = 0; index < Reads; index++) read_acc[index].real_pos = 1'b0;
    end
  end

  assign emit2 = valid2_q && read_acc[RD_CENTRE].real_pos;
  assign own_real = valid2_q && write_acc.real_pos;

  always_comb begin
    own_lanes = 1'b0;
    for (int unsigned lane = 1; lane <= NPIPE; lane++) own_lanes |= lanes2_q[lane].exists;
    write_entry.low = '{
        exists: lanes2_q[0].exists,
        fine: {lanes2_q[0].value, lanes2_q[0].frac}
    };
    for (int unsigned lane = 0; lane < NPIPE; lane++) write_entry.inner[lane] = lanes2_q[lane+1];
    write_entry.high = '{
        exists: lanes2_q[LANES-1].exists,
        fine: {lanes2_q[LANES-1].value, lanes2_q[LANES-1].frac}
    };
  end

  // Last two planes of the previous layer, by plane parity and row, two layers deep
  access_t tail_acc;

  always_comb begin
    tail_acc = locate(plane2_q[2], wide_t'($signed(meta2_q.v)), 1'b1, group, ny, delta, row_origin,
                      layer_origin);
  end

  // The tags name each word for the bound store check only
  logic unused_tags;
  assign unused_tags = ^{
    tail_acc.real_pos,
    tail_acc.layer,
    tail_acc.bank[3],
    tail_acc.tag,
    write_acc.tag
  };

  // Register the accesses before the banks
  // The bank addresses come from several adders and ring wraps, too deep to reach the macro
  // pins and the write bypass compare in the same cycle. Reads and writes both move a cycle
  // later, so their order at each bank is kept.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_real_q   <= 1'b0;
      tail_write_q <= 1'b0;
    end else begin
      own_real_q   <= own_real;
      tail_write_q <= own_real && tail2_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid2_q) begin
      write_layer_q <= write_acc.layer;
      write_bank_q  <= write_acc.bank;
      write_addr_q  <= BlockAddrW'(write_acc.addr);
      tail_bank_q   <= tail_acc.bank[2:0];
      tail_addr_q   <= tail_acc.addr;
      write_entry_q <= write_entry;
    end
  end

  // Route the reads to their banks
  // A slot that the abort drops issues no read, so the events of an aborted job's last reads
  // leave the unit within the four cycles that the abort is held.
  always_comb begin
    block_re = '0;
    layer_re = '0;
    for (int unsigned bank = 0; bank < BlockBanks; bank++) block_raddr[bank] = '0;
    for (int unsigned bank = 0; bank < LayerBanks; bank++) layer_raddr[bank] = '0;
    for (int unsigned index = 0; index < Reads; index++) begin
      if (valid_read_q[3] && read_q[3][index].real_pos) begin
        if (read_q[3][index].layer) begin
          layer_re[read_q[3][index].bank[2:0]] = 1'b1;
          layer_raddr[read_q[3][index].bank[2:0]] = LayerAddrW'(read_q[3][index].addr);
        end else begin
          block_re[read_q[3][index].bank] = 1'b1;
          block_raddr[read_q[3][index].bank] = BlockAddrW'(read_q[3][index].addr);
        end
      end
    end
  end

  // Samples of the current layer, by plane mod 32 and row mod 8
  for (genvar bank = 0; bank < BlockBanks; bank++) begin : g_block
    mvr_ram_dp #(
        .DEPTH   (BlockDepth),
        .DATA_W  (EntryW),
        .ARRAY_ID(ARR_BEAM)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .we_i        (own_real_q && !write_layer_q && write_bank_q == 4'(bank)),
        .waddr_i     (write_addr_q),
        .wdata_i     (write_entry_q),
        .re_i        (block_re[bank]),
        .raddr_i     (block_raddr[bank]),
        .rvalid_o    (unused_block_rvalid[bank]),
        .rdata_o     (block_rdata[bank]),
        .rpoison_o   (block_poison[bank]),
        .ecc_corr_o  (block_corr[bank]),
        .ecc_uncorr_o(block_uncorr[bank]),
        .ecc_addr_o  (block_ecc_addr[bank])
    );
  end

  // Last two planes of the previous layer
  for (genvar bank = 0; bank < LayerBanks; bank++) begin : g_layer
    mvr_ram_dp #(
        .DEPTH   (LayerDepth),
        .DATA_W  (EntryW),
        .ARRAY_ID(ARR_PLANE)
    ) u_bank (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .we_i        (tail_write_q && tail_bank_q == 3'(bank)),
        .waddr_i     (LayerAddrW'(tail_addr_q)),
        .wdata_i     (write_entry_q),
        .re_i        (layer_re[bank]),
        .raddr_i     (layer_raddr[bank]),
        .rvalid_o    (unused_layer_rvalid[bank]),
        .rdata_o     (layer_rdata[bank]),
        .rpoison_o   (layer_poison[bank]),
        .ecc_corr_o  (layer_corr[bank]),
        .ecc_uncorr_o(layer_uncorr[bank]),
        .ecc_addr_o  (layer_ecc_addr[bank])
    );
  end

  // Follow the reads until their data returns
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_read_q <= '0;
      emit_read_q  <= '0;
    end else begin
      valid_read_q[3] <= valid2_q && !abort_i;
      emit_read_q[3]  <= emit2 && !abort_i;
      for (int unsigned stage = 4; stage <= StData; stage++) begin
        valid_read_q[stage] <= valid_read_q[stage-1] && !abort_i;
        emit_read_q[stage]  <= emit_read_q[stage-1] && !abort_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    meta_read_q[3] <= meta2_q;
    read_q[3]      <= read_acc;
    for (int unsigned stage = 4; stage <= StData; stage++) begin
      meta_read_q[stage] <= meta_read_q[stage-1];
      read_q[stage]      <= read_q[stage-1];
    end
  end

  always_comb begin
    for (int unsigned index = 0; index < Reads; index++) begin
      if (read_q[StData][index].layer) begin
        read_entry[index]  = layer_rdata[read_q[StData][index].bank[2:0]];
        read_poison[index] = layer_poison[read_q[StData][index].bank[2:0]];
      end else begin
        read_entry[index]  = block_rdata[read_q[StData][index].bank];
        read_poison[index] = block_poison[read_q[StData][index].bank];
      end

      // Unpack the lanes
      read_lanes[index][0] = '{
          owned: 1'b0,
          exists: read_entry[index].low.exists,
          skipped: 1'b0,
          poisoned: 1'b0,
          value: read_entry[index].low.fine[FINE_W-1-:VOXEL_W],
          frac: read_entry[index].low.fine[SAMPLE_FRAC-1:0]
      };
      for (int unsigned lane = 0; lane < NPIPE; lane++)
        read_lanes[index][lane+1] = read_entry[index].inner[lane];
      read_lanes[index][LANES-1] = '{
          owned: 1'b0,
          exists: read_entry[index].high.exists,
          skipped: 1'b0,
          poisoned: 1'b0,
          value: read_entry[index].high.fine[FINE_W-1-:VOXEL_W],
          frac: read_entry[index].high.fine[SAMPLE_FRAC-1:0]
      };

      // Use an uncorrectable word's samples as 0; the poison flag follows them
      if (read_poison[index]) begin
        for (int unsigned lane = 0; lane < LANES; lane++) begin
          read_lanes[index][lane].value = '0;
          read_lanes[index][lane].frac  = '0;
        end
      end
    end
  end

  // Build each lane's stencil
  // A neighbour counts only when its group was issued with rays in the volume. The centre's
  // skip flag covers the footprint through the bitmap bits of the neighbouring bricks, but
  // its poison flag covers only the bricks staged with it.
  always_comb begin
    for (int unsigned lane = 0; lane < NPIPE; lane++) begin
      lane_sample_t centre;
      lane_sample_t near     [6];
      logic         near_real[6];
      centre       = read_lanes[RD_CENTRE][lane+1];
      near[0]      = read_lanes[RD_CENTRE][lane];
      near[1]      = read_lanes[RD_CENTRE][lane+2];
      near[2]      = read_lanes[RD_BACK][lane+1];
      near[3]      = read_lanes[RD_AHEAD][lane+1];
      near[4]      = read_lanes[RD_BEFORE][lane+1];
      near[5]      = read_lanes[RD_AFTER][lane+1];
      near_real[0] = 1'b1;
      near_real[1] = 1'b1;
      near_real[2] = read_q[StData][RD_BACK].real_pos;
      near_real[3] = read_q[StData][RD_AHEAD].real_pos;
      near_real[4] = read_q[StData][RD_BEFORE].real_pos;
      near_real[5] = read_q[StData][RD_AFTER].real_pos;
      centre.poisoned |= read_poison[RD_CENTRE];

      // Take the poison of the next brick row from the ahead neighbour
      // That sample lies one row on in the same plane, and its stored flag covers only bricks
      // of the centre's footprint. For a centre on its block's last cell row it comes from the
      // next block, which stages the brick row that the centre's own staging lacks. The flags
      // of the other neighbours can cover bricks outside the centre's footprint.
      if (near_real[3]) centre.poisoned |= near[3].poisoned;
      for (int unsigned index = 0; index < 6; index++) begin
        near[index].exists = near[index].exists && near_real[index];

        // Take a neighbour word's poison even when its exists flag reads 0, because that
        // flag is one of the bits the uncorrectable error may have damaged
        if (index >= 2 && near_real[index] && read_poison[index-1]) centre.poisoned = 1'b1;
      end
      stencil[lane].centre = centre;
      stencil[lane].x_low  = '{exists: near[0].exists, fine: {near[0].value, near[0].frac}};
      stencil[lane].x_high = '{exists: near[1].exists, fine: {near[1].value, near[1].frac}};
      if (delta > 0) begin
        stencil[lane].y_low  = '{exists: near[2].exists, fine: {near[2].value, near[2].frac}};
        stencil[lane].y_high = '{exists: near[3].exists, fine: {near[3].value, near[3].frac}};
      end else begin
        stencil[lane].y_low  = '{exists: near[3].exists, fine: {near[3].value, near[3].frac}};
        stencil[lane].y_high = '{exists: near[2].exists, fine: {near[2].value, near[2].frac}};
      end
      stencil[lane].w_low  = '{exists: near[4].exists, fine: {near[4].value, near[4].frac}};
      stencil[lane].w_high = '{exists: near[5].exists, fine: {near[5].value, near[5].frac}};
    end
  end

  // Describe the centre sample
  always_comb begin
    wide_t row;
    centre_meta             = meta_read_q[StData];
    centre_meta.m           = meta_read_q[StData].m - 1'b1;
    centre_meta.v           = bp_coord_t'(wide_t'($signed(meta_read_q[StData].v)) - delta);
    centre_meta.fx_exact    = meta_read_q[StData].fx_exact - job_q.setup.dax;
    centre_meta.fy_exact    = meta_read_q[StData].fy_exact - job_q.setup.day;
    centre_meta.first_plane = centre_meta.m == '0;
    centre_meta.last_plane  = wide_t'(centre_meta.m) == plane_count - wide_t'(1);
    row                     = wide_t'(meta_read_q[StData].acc_row) - delta;
    if (row < 0) row = row + wide_t'(RingRows);
    else if (row >= wide_t'(RingRows)) row = row - wide_t'(RingRows);
    centre_meta.acc_row = ACC_ROW_W'(row);
    if (meta_read_q[StData].kind != TOK_GROUP) centre_meta = meta_read_q[StData];
    if (report5) centre_meta.kind = TOK_REPORT;
  end

  // Let a dropped group that carries poisoned bricks leave as a report slot in its own cycle
  assign report5 = meta_read_q[StData].kind == TOK_GROUP && !emit_read_q[StData] &&
      meta_read_q[StData].block_poison.valid && meta_read_q[StData].block_poison.mask != '0;
  assign pass5 = valid_read_q[StData] && !abort_i &&
      (emit_read_q[StData] || meta_read_q[StData].kind != TOK_GROUP || report5);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid5_q <= 1'b0;
      emit5_q  <= 1'b0;
    end else begin
      valid5_q <= pass5;
      emit5_q  <= emit_read_q[StData] && !abort_i;
    end
  end

  always_ff @(posedge clk_i) begin
    meta5_q    <= centre_meta;
    stencil5_q <= stencil;
  end

  // Differences, shear, magnitude and cube map per lane
  for (genvar lane = 0; lane < NPIPE; lane++) begin : g_lane
    mvr_gr_lane u_lane (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .job_cfg_i(job_q),
        .valid_i  (emit5_q),
        .stencil_i(stencil5_q[lane]),
        .valid_o  (lane_valid[lane]),
        .grad_o   (out_lane_o[lane])
    );
  end

  mvr_gr_delay #(
      .T    (lane_meta_t),
      .DEPTH(LaneLatency)
  ) u_meta_delay (
      .clk_i (clk_i),
      .data_i(meta5_q),
      .data_o(meta_out)
  );

  // Valid is reset, so it has its own delay line
  // The lanes carry on with slots of an aborted job, but their valids are dropped here.
  logic [LaneLatency-1:0] valid_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_line_q <= '0;
    else if (abort_i) valid_line_q <= '0;
    else valid_line_q <= {valid_line_q[LaneLatency-2:0], valid5_q};
  end

  // Leave a valid of the abort cycle to the classifier, which drops its input in that cycle
  assign valid_out   = valid_line_q[LaneLatency-1];
  assign out_valid_o = valid_out;
  assign out_meta_o  = meta_out;

  // Report memory errors, lowest bank first
  always_comb begin
    block_ecc          = '0;
    block_ecc.array_id = ARR_BEAM;
    layer_ecc          = '0;
    layer_ecc.array_id = ARR_PLANE;
    for (int bank = BlockBanks - 1; bank >= 0; bank--) begin
      if (block_corr[bank] || block_uncorr[bank]) begin
        block_ecc.index = 32'(bank * BlockDepth + int'(block_ecc_addr[bank]));
      end
      block_ecc.corrected += ecc_count_t'(block_corr[bank]);
      block_ecc.uncorrected += ecc_count_t'(block_uncorr[bank]);
    end
    for (int bank = LayerBanks - 1; bank >= 0; bank--) begin
      if (layer_corr[bank] || layer_uncorr[bank]) begin
        layer_ecc.index = 32'(bank * LayerDepth + int'(layer_ecc_addr[bank]));
      end
      layer_ecc.corrected += ecc_count_t'(layer_corr[bank]);
      layer_ecc.uncorrected += ecc_count_t'(layer_uncorr[bank]);
    end
  end

  // Register the sums, a cycle after the wrappers report
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_ecc_q <= '0;
      layer_ecc_q <= '0;
    end else begin
      block_ecc_q <= block_ecc;
      layer_ecc_q <= layer_ecc;
    end
  end

  assign block_ecc_o = block_ecc_q;
  assign layer_ecc_o = layer_ecc_q;

`ifndef SYNTHESIS
  // Bank use
  logic [3:0] block_hits[BlockBanks];
  logic [3:0] layer_hits[LayerBanks];

  always_comb begin
    for (int unsigned bank = 0; bank < BlockBanks; bank++) block_hits[bank] = '0;
    for (int unsigned bank = 0; bank < LayerBanks; bank++) layer_hits[bank] = '0;
    for (int unsigned index = 0; index < Reads; index++) begin
      if (valid2_q && read_acc[index].real_pos) begin
        if (read_acc[index].layer) layer_hits[read_acc[index].bank[2:0]]++;
        else block_hits[read_acc[index].bank]++;
      end
    end
  end

  for (genvar bank = 0; bank < BlockBanks; bank++) begin : g_block_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) block_hits[bank] <= 4'd1)
    else $error("two reads in block bank %0d in one cycle", bank);
  end

  for (genvar bank = 0; bank < LayerBanks; bank++) begin : g_layer_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) layer_hits[bank] <= 4'd1)
    else $error("two reads in layer bank %0d in one cycle", bank);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid2_q && meta2_q.kind == TOK_GROUP
                   |-> own_lanes == write_acc.real_pos)
  else $error("slot existence differs from its plane geometry");

  // Fixed latency, no stall
  logic [LaneLatency-1:0] lane_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) lane_line_q <= '0;
    else lane_line_q <= {lane_line_q[LaneLatency-2:0], emit5_q};
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) lane_valid != '0 |->
                   lane_line_q[LaneLatency-1])
  else $error("lane result without its slot");

  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_out && out_meta_o.kind == TOK_GROUP
                   |-> &lane_valid)
  else $error("gradient slot without lane results");

  // Four cycles between two samples of a ray at the output
  typedef struct packed {
    logic      valid;
    bp_coord_t v;
    bp_coord_t u0;
  } pass_t;

  pass_t recent_q[3];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < 3; index++) recent_q[index] <= '0;
    end else begin
      recent_q[0] <= '{
          valid: valid_out && out_meta_o.kind == TOK_GROUP,
          v: out_meta_o.v,
          u0: out_meta_o.u0
      };
      recent_q[1] <= recent_q[0];
      recent_q[2] <= recent_q[1];
    end
  end

  for (genvar index = 0; index < 3; index++) begin : g_spacing_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) valid_out &&
                     out_meta_o.kind == TOK_GROUP && recent_q[index].valid |->
                     recent_q[index].v != out_meta_o.v || recent_q[index].u0 != out_meta_o.u0)
    else
      $error(
          "ray u0 %0d v %0d leaves twice within four cycles",
          $sampled(
              out_meta_o.u0
          ),
          $sampled(
              out_meta_o.v
          )
      );
  end
`endif

endmodule
