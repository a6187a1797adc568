// Illumination lanes

module mvr_illum #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  mvr_pkg::job_cfg_t           job_i,
    input  logic                        active_bank_i,
    input  logic                        abort_i,
    // LUT DMA broadcast into the inactive set
    input  logic                        lut_we_i,
    input  mvr_pkg::lut_kind_e          lut_kind_i,
    input  logic                        lut_bank_i,
    input  logic                 [11:0] lut_index_i,
    input  logic                 [63:0] lut_data_i,
    input  logic                        lut_poison_i,
    // Classified samples
    input  logic                        in_valid_i,
    input  mvr_pkg::lane_meta_t         in_meta_i,
    input  mvr_pkg::lane_class_t        in_class_i       [  CFG.npipe],
    // Shaded samples to the compositor
    output logic                        out_valid_o,
    output mvr_pkg::lane_meta_t         out_meta_o,
    output mvr_pkg::lane_shade_t        out_shade_o      [  CFG.npipe],
    // Error events, four parity banks per lane
    output mvr_pkg::ecc_event_t         ecc_refl_o       [4*CFG.npipe],
    output logic                        lut_uncorr_o,
    output logic                        lut_uncorr_bank_o,
    // Bubble request for a scrub write-back
    output logic                        scrub_request_o
);

  import mvr_pkg::*;

  localparam int unsigned Npipe = CFG.npipe;
  localparam int unsigned Side = REFL_BANK_SIDE;
  localparam int unsigned Depth = REFL_BANK_DEPTH;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned SideW = $clog2(Side);
  localparam int unsigned FaceN = CUBE_FACE_N * CUBE_FACE_N;
  localparam int unsigned EntryW = 2 * CHAN_W;
  // Every word keeps the DMA's poison mark of its entry above the entry
  localparam int unsigned StoreW = EntryW + 1;
  localparam int unsigned WeightW = 7;
  localparam int unsigned StRead = 1;
  localparam int unsigned StTaps = StRead + RAM_READ_LATENCY;
  localparam int unsigned LightLatency = 5 * mul_latency(MUL_DIGIT_W, MUL_DIGIT_W, 1'b0) + 1;
  localparam int unsigned StOut = StTaps + LightLatency;

  typedef logic [AddrW-1:0] addr_t;

  // Bank address of entry (face, row, column) in 9 x 9 blocks per face
  function automatic addr_t bank_addr(logic [2:0] face, logic [SideW-1:0] row,
                                      logic [SideW-1:0] column);
    return addr_t'({face, 6'b0}) + addr_t'({face, 4'b0}) + addr_t'(face) +
        addr_t'({row, 3'b0}) + addr_t'(row) + addr_t'(column);
  endfunction

  logic [StOut:0] valid_q;
  lane_meta_t meta_q[StOut+1];

  // Carry tokens and their metadata
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) valid_q <= '0;
    else if (abort_i) valid_q <= '0;
    else valid_q <= {valid_q[StOut-1:0], in_valid_i};
  end

  always_ff @(posedge clk_i) begin
    meta_q[0] <= in_meta_i;
    for (int unsigned stage = 1; stage <= StOut; stage++) meta_q[stage] <= meta_q[stage-1];
  end

  assign out_valid_o = valid_q[StOut];
  assign out_meta_o  = meta_q[StOut];

  // ---------------------------------------------------------------------
  // DMA writes: split the linear entry index into face, i and j
  // ---------------------------------------------------------------------

  logic dma_valid_q[2];
  logic dma_bank_q[2];
  logic [StoreW-1:0] dma_data_q[2];
  logic [2:0] dma_face_q[2];
  logic [8:0] dma_rest_q;
  logic [4:0] dma_i_q;
  logic [4:0] dma_j_q;
  logic [2:0] face_count;
  logic [8:0] face_rest;
  logic [4:0] i_count;
  logic [4:0] j_rest;

  always_comb begin
    face_count = '0;
    face_rest  = 9'(lut_index_i);
    for (int unsigned face = 1; face < 6; face++) begin
      if (32'(lut_index_i) >= face * FaceN) begin
        face_count = 3'(face);
        face_rest  = 9'(32'(lut_index_i) - face * FaceN);
      end
    end
    i_count = '0;
    j_rest  = 5'(dma_rest_q);
    for (int unsigned row = 1; row < CUBE_FACE_N; row++) begin
      if (32'(dma_rest_q) >= row * CUBE_FACE_N) begin
        i_count = 5'(row);
        j_rest  = 5'(32'(dma_rest_q) - row * CUBE_FACE_N);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dma_valid_q[0] <= 1'b0;
      dma_valid_q[1] <= 1'b0;
    end else begin
      dma_valid_q[0] <= lut_we_i && lut_kind_i == LUT_REFL;
      dma_valid_q[1] <= dma_valid_q[0];
    end
  end

  always_ff @(posedge clk_i) begin
    dma_bank_q[0] <= lut_bank_i;
    dma_data_q[0] <= {lut_poison_i, lut_data_i[16+:CHAN_W], lut_data_i[0+:CHAN_W]};
    dma_face_q[0] <= face_count;
    dma_rest_q    <= face_rest;
    dma_bank_q[1] <= dma_bank_q[0];
    dma_data_q[1] <= dma_data_q[0];
    dma_face_q[1] <= dma_face_q[0];
    dma_i_q       <= i_count;
    dma_j_q       <= j_rest;
  end

  // ---------------------------------------------------------------------
  // Scrub: walk the written entries of every bank, one address per bubble
  // ---------------------------------------------------------------------

  logic scrub;
  logic writeback;
  logic [2:0] scrub_face_q;
  logic [SideW-1:0] scrub_row_q;
  logic [SideW-1:0] scrub_column_q;
  addr_t fix_addr_q;
  logic [3:0] fix_q[Npipe];
  logic [StoreW-1:0] fix_data_q[Npipe][4];
  logic any_fix;
  logic [RAM_READ_LATENCY-1:0] scrub_read_q;
  addr_t scrub_addr_q[RAM_READ_LATENCY];
  logic active_q;
  logic [RAM_READ_LATENCY-1:0] read_set_q;
  logic read_set;
  logic [3:0] corrected[Npipe];
  logic [StoreW-1:0] read_data[Npipe][4];
  logic fix_load;
  logic any_corrected;

  assign scrub = valid_q[StRead] && meta_q[StRead].kind == TOK_SCRUB;

  always_comb begin
    any_fix = 1'b0;
    for (int unsigned lane = 0; lane < Npipe; lane++) any_fix = any_fix || fix_q[lane] != '0;
  end

  assign writeback = scrub && any_fix;

  // Hold corrected words only while their set stays the one being read
  assign fix_load = active_bank_i == active_q && !writeback &&
      scrub_read_q[RAM_READ_LATENCY-1] && read_set == active_bank_i;

  always_comb begin
    any_corrected = 1'b0;
    for (int unsigned lane = 0; lane < Npipe; lane++) begin
      any_corrected = any_corrected || corrected[lane] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      read_set_q     <= '0;
      scrub_face_q   <= '0;
      scrub_row_q    <= '0;
      scrub_column_q <= '0;
      scrub_read_q   <= '0;
      scrub_request_o <= 1'b0;
      for (int unsigned lane = 0; lane < Npipe; lane++) fix_q[lane] <= '0;
    end else begin
      active_q <= active_bank_i;
      read_set_q <= {read_set_q[RAM_READ_LATENCY-2:0], active_bank_i};
      scrub_read_q <= {scrub_read_q[RAM_READ_LATENCY-2:0], scrub && !writeback};
      if (scrub && !writeback) begin
        if (scrub_column_q != SideW'(Side - 1)) begin
          scrub_column_q <= scrub_column_q + 1'b1;
        end else begin
          scrub_column_q <= '0;
          if (scrub_row_q != SideW'(Side - 1)) begin
            scrub_row_q <= scrub_row_q + 1'b1;
          end else begin
            scrub_row_q  <= '0;
            scrub_face_q <= scrub_face_q == 3'd5 ? '0 : scrub_face_q + 1'b1;
          end
        end
      end
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        if (active_bank_i != active_q || writeback) fix_q[lane] <= '0;
        else if (scrub_read_q[RAM_READ_LATENCY-1] && read_set == active_bank_i) begin
          fix_q[lane] <= corrected[lane];
        end
      end

      // Ask the issue stage for the bubble that writes the words back
      scrub_request_o <= fix_load && any_corrected;
    end
  end

  always_ff @(posedge clk_i) begin
    scrub_addr_q[0] <= bank_addr(scrub_face_q, scrub_row_q, scrub_column_q);
    for (int unsigned stage = 1; stage < RAM_READ_LATENCY; stage++) begin
      scrub_addr_q[stage] <= scrub_addr_q[stage-1];
    end
    if (scrub_read_q[RAM_READ_LATENCY-1]) begin
      fix_addr_q <= scrub_addr_q[RAM_READ_LATENCY-1];
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        for (int unsigned bank = 0; bank < 4; bank++)
        fix_data_q[lane][bank] <= read_data[lane][bank];
      end
    end
  end

  // Reads return from the set that was active when they were issued
  assign read_set = read_set_q[RAM_READ_LATENCY-1];

  // ---------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------

  logic [Npipe-1:0] lane_uncorr;
  logic [Npipe-1:0] lane_uncorr_bank;

  for (genvar lane = 0; lane < Npipe; lane++) begin : g_lane
    lane_class_t class_q[StTaps+1];
    logic [WeightW-1:0] fa_q[StRead:StTaps];
    logic [WeightW-1:0] fb_q[StRead:StTaps];
    logic [StTaps:StRead] odd_a_q;
    logic [StTaps:StRead] odd_b_q;
    addr_t tap_addr_q[4];
    refl_entry_t bank_data[4];
    refl_entry_t taps[4];
    logic [3:0] poison;
    logic [3:0] uncorr;

    always_ff @(posedge clk_i) begin
      class_q[0] <= in_class_i[lane];
      for (int unsigned stage = 1; stage <= StTaps; stage++) class_q[stage] <= class_q[stage-1];
    end

    // Find the cell and the address of its tap in each parity bank
    always_ff @(posedge clk_i) begin
      logic [4:0] cell_a;
      logic [4:0] cell_b;
      logic [SideW-1:0] tap_row;
      logic [SideW-1:0] tap_column;
      cell_a = class_q[0].qa[10:6] > 5'd15 ? 5'd15 : class_q[0].qa[10:6];
      cell_b = class_q[0].qb[10:6] > 5'd15 ? 5'd15 : class_q[0].qb[10:6];
      fa_q[StRead] <= WeightW'(class_q[0].qa - {cell_a, 6'b0});
      fb_q[StRead] <= WeightW'(class_q[0].qb - {cell_b, 6'b0});
      odd_a_q[StRead] <= cell_a[0];
      odd_b_q[StRead] <= cell_b[0];
      for (int unsigned bank = 0; bank < 4; bank++) begin
        tap_row = SideW'((cell_a + 5'(cell_a[0] ^ bank[1])) >> 1);
        tap_column = SideW'((cell_b + 5'(cell_b[0] ^ bank[0])) >> 1);
        tap_addr_q[bank] <= bank_addr(class_q[0].face, tap_row, tap_column);
      end
      for (int unsigned stage = StRead + 1; stage <= StTaps; stage++) begin
        fa_q[stage] <= fa_q[stage-1];
        fb_q[stage] <= fb_q[stage-1];
        odd_a_q[stage] <= odd_a_q[stage-1];
        odd_b_q[stage] <= odd_b_q[stage-1];
      end
    end

    // Parity banks: bank index {i & 1, j & 1}, two sets each
    for (genvar bank = 0; bank < 4; bank++) begin : g_bank
      logic [StoreW-1:0] rdata[2];
      logic [1:0] set_poison;
      logic [1:0] set_corr;
      logic [1:0] set_uncorr;
      addr_t ecc_addr[2];
      logic [1:0] unused_rvalid;
      logic skip;

      // Odd banks hold eight rows or columns, so the ninth is never written or scrubbed
      assign skip = (bank[1] && scrub_row_q == SideW'(Side - 1)) ||
          (bank[0] && scrub_column_q == SideW'(Side - 1));

      for (genvar set = 0; set < 2; set++) begin : g_set
        logic read;
        logic write;
        logic fix;
        addr_t addr;
        logic [StoreW-1:0] wdata;

        always_comb begin
          read = active_bank_i == set[0] && valid_q[StRead] &&
              (meta_q[StRead].kind == TOK_GROUP || (scrub && !writeback && !skip));
          fix = active_bank_i == set[0] && writeback && fix_q[lane][bank];
          write = (dma_valid_q[1] && dma_bank_q[1] == set[0] && dma_i_q[0] == bank[1] &&
                   dma_j_q[0] == bank[0]) || fix;
          if (fix) begin
            addr  = fix_addr_q;
            wdata = fix_data_q[lane][bank];
          end else if (write) begin
            addr  = bank_addr(dma_face_q[1], dma_i_q[4:1], dma_j_q[4:1]);
            wdata = dma_data_q[1];
          end else begin
            addr = meta_q[StRead].kind == TOK_GROUP ? tap_addr_q[bank] :
                bank_addr(scrub_face_q, scrub_row_q, scrub_column_q);
            wdata = dma_data_q[1];
          end
        end

        mvr_ram_sp #(
            .DEPTH   (Depth),
            .DATA_W  (StoreW),
            .ARRAY_ID(ARR_REFL_LUT)
        ) u_refl (
            .clk_i       (clk_i),
            .rst_ni      (rst_ni),
            .req_i       (read || write),
            .we_i        (write),
            .addr_i      (addr),
            .wdata_i     (wdata),
            .rvalid_o    (unused_rvalid[set]),
            .rdata_o     (rdata[set]),
            .rpoison_o   (set_poison[set]),
            .ecc_corr_o  (set_corr[set]),
            .ecc_uncorr_o(set_uncorr[set]),
            .ecc_addr_o  (ecc_addr[set])
        );

`ifndef SYNTHESIS
        assert property (@(posedge clk_i) disable iff (!rst_ni) !(read && write))
        else
          $error(
              "lane %0d reflectance bank %0d set %0d read and written in one cycle", lane, bank, set
          );
`endif
      end

      assign bank_data[bank] = refl_entry_t'(rdata[read_set][EntryW-1:0]);
      assign read_data[lane][bank] = rdata[read_set];
      assign poison[bank] = set_poison[read_set] || rdata[read_set][EntryW];
      assign corrected[lane][bank] = |set_corr;
      assign uncorr[bank] = |set_uncorr;

      // Register the bank's LUT event
      logic [1:0] corr_count_q;
      logic [1:0] uncorr_count_q;
      addr_t event_index_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          corr_count_q   <= '0;
          uncorr_count_q <= '0;
          event_index_q  <= '0;
        end else begin
          corr_count_q   <= 2'(set_corr[0]) + 2'(set_corr[1]);
          uncorr_count_q <= 2'(set_uncorr[0]) + 2'(set_uncorr[1]);
          event_index_q  <= set_corr[1] || set_uncorr[1] ? ecc_addr[1] : ecc_addr[0];
        end
      end

      assign ecc_refl_o[4*lane+bank] = '{
              corrected: ecc_count_t'(corr_count_q),
              uncorrected: ecc_count_t'(uncorr_count_q),
              array_id: ARR_REFL_LUT,
              index: 32'(event_index_q)
          };

      logic unused_bank;
      assign unused_bank = ^unused_rvalid;
    end

    assign lane_uncorr[lane] = |uncorr;
    assign lane_uncorr_bank[lane] = |{g_bank[0].set_uncorr[1], g_bank[1].set_uncorr[1],
                                      g_bank[2].set_uncorr[1], g_bank[3].set_uncorr[1]};

    // Route the banks to E00, E10, E01 and E11
    always_comb begin
      for (int unsigned tap = 0; tap < 4; tap++) begin
        taps[tap] = bank_data[{odd_a_q[StTaps]^tap[0], odd_b_q[StTaps]^tap[1]}];
      end
    end

    mvr_il_light u_light (
        .clk_i(clk_i),
        .rst_ni(rst_ni),
        .ke_i(job_i.desc.ke),
        .kd_i(job_i.desc.kd),
        .ks_i(job_i.desc.ks),
        .spec_rgb_i(job_i.desc.spec_rgb),
        .valid_i(valid_q[StTaps] && meta_q[StTaps].kind == TOK_GROUP),
        .taps_i(taps),
        .fa_i(fa_q[StTaps]),
        .fb_i(fb_q[StTaps]),
        .class_i(
        '{
            take: class_q[StTaps].take,
            poisoned: class_q[StTaps].poisoned || (meta_q[StTaps].kind == TOK_GROUP &&
                job_i.desc.mode == MODE_COMPOSITE && |poison),
            index: class_q[StTaps].index,
            alpha: class_q[StTaps].alpha,
            red: class_q[StTaps].red,
            green: class_q[StTaps].green,
            blue: class_q[StTaps].blue,
            gd: class_q[StTaps].gd,
            gs: class_q[StTaps].gs,
            face: class_q[StTaps].face,
            qa: class_q[StTaps].qa,
            qb: class_q[StTaps].qb
        }
        ),
        .shade_o(out_shade_o[lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lut_uncorr_o      <= 1'b0;
      lut_uncorr_bank_o <= 1'b0;
    end else begin
      lut_uncorr_o      <= |lane_uncorr;
      lut_uncorr_bank_o <= |lane_uncorr_bank;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{lut_data_i[63:28], lut_data_i[15:12], job_i};

`ifndef SYNTHESIS
  initial begin
    assert (LightLatency == g_lane[0].u_light.LATENCY)
    else $fatal(1, "lighting latency differs from the lighting block");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lut_we_i && lut_kind_i == LUT_REFL |-> lut_index_i < 12'(REFL_LUT_ENTRIES))
  else $error("reflectance entry %0d out of range", lut_index_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dma_valid_q[1] |-> dma_bank_q[1] != active_bank_i || valid_q == '0)
  else $error("LUT DMA writes the active set while samples are in flight");
`endif

endmodule
