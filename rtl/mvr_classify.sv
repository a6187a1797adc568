// Classification lanes

module mvr_classify #(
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
    // Samples from the gradient unit
    input  logic                        in_valid_i,
    input  mvr_pkg::lane_meta_t         in_meta_i,
    input  mvr_pkg::lane_grad_t         in_grad_i        [CFG.npipe],
    // Classified samples to illumination
    output logic                        out_valid_o,
    output mvr_pkg::lane_meta_t         out_meta_o,
    output mvr_pkg::lane_class_t        out_class_o      [CFG.npipe],
    // Error events
    output mvr_pkg::ecc_event_t         ecc_color_o      [CFG.npipe],
    output mvr_pkg::ecc_event_t         ecc_gm_o         [CFG.npipe],
    output logic                        lut_uncorr_o,
    output logic                        lut_uncorr_bank_o,
    // Bubble request for a scrub write-back
    output logic                        scrub_request_o
);

  import mvr_pkg::*;

  localparam int unsigned Npipe = CFG.npipe;
  localparam int unsigned WindowW = VOXEL_W + 1;
  localparam int unsigned WindowLatency = mul_latency(WindowW, WindowW, 1'b1);
  localparam int unsigned OpacityLatency = mul_latency(CHAN_W, CHAN_W, 1'b0);
  localparam int unsigned ReadLatency = RAM_READ_LATENCY + 1;
  localparam int unsigned StIndex = WindowLatency + 1;
  localparam int unsigned StColor = StIndex + ReadLatency;
  localparam int unsigned StGm = ReadLatency;
  localparam int unsigned StOut = StColor + OpacityLatency + 1;
  localparam int unsigned RegionLatency = mvr_cl_region_latency();
  localparam int unsigned ColorAddrW = $clog2(COLOR_LUT_ENTRIES);
  localparam int unsigned GmAddrW = $clog2(GM_LUT_ENTRIES);
  localparam int unsigned EntryW = 36;
  // Every word keeps the DMA's poison mark of its entry above the entry
  localparam int unsigned StoreW = EntryW + 1;
  localparam logic [2*CHAN_W-1:0] Half = (2 * CHAN_W)'(2048);

  function automatic int unsigned mvr_cl_region_latency();
    return mul_latency(16, POS_W - 24, 1'b1) + 5;
  endfunction

  typedef struct packed {
    logic owned;     // exists and belongs to the subvolume
    logic skipped;
    logic poisoned;
    logic [2:0] face;
    cube_q_t qa;
    cube_q_t qb;
  } carry_t;

  job_cfg_t job_q;
  logic [StOut:0] valid_q;
  logic [StOut:0] group_q;
  tok_kind_e kind_q[StOut+1];
  lane_meta_t meta_q[StOut+1];

  // Carry tokens and their metadata
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      if (abort_i) valid_q <= '0;
      else valid_q <= {valid_q[StOut-1:0], in_valid_i};
    end
  end

  // Hold the job settings locally
  // The job is stable while it renders, so one register stage only moves the port delay
  // off the window and region paths.
  always_ff @(posedge clk_i) begin
    job_q <= job_i;
  end

  always_ff @(posedge clk_i) begin
    meta_q[0] <= in_meta_i;
    for (int unsigned stage = 1; stage <= StOut; stage++) meta_q[stage] <= meta_q[stage-1];
  end

  for (genvar stage = 0; stage <= StOut; stage++) begin : g_kind
    assign kind_q[stage]  = meta_q[stage].kind;
    assign group_q[stage] = valid_q[stage] && meta_q[stage].kind == TOK_GROUP;
  end

  // ---------------------------------------------------------------------
  // Scrub state, shared by every lane: one address and one pending write-back per array
  // ---------------------------------------------------------------------

  logic gm_scrub;
  logic color_scrub;
  logic gm_writeback;
  logic color_writeback;
  logic [GmAddrW-1:0] gm_scrub_addr_q;
  logic [ColorAddrW-1:0] color_scrub_addr_q;
  logic [GmAddrW-1:0] gm_fix_addr_q;
  logic [ColorAddrW-1:0] color_fix_addr_q;
  logic [Npipe-1:0] gm_fix_q;
  logic [Npipe-1:0] color_fix_q;
  logic [StoreW-1:0] gm_fix_data_q[Npipe];
  logic [StoreW-1:0] color_fix_data_q[Npipe];
  logic [ReadLatency-1:0] gm_scrub_read_q;
  logic [ReadLatency-1:0] color_scrub_read_q;
  logic [GmAddrW-1:0] gm_scrub_read_addr_q[ReadLatency];
  logic [ColorAddrW-1:0] color_scrub_read_addr_q[ReadLatency];
  logic active_q;
  logic [ReadLatency-1:0] read_set_q;
  logic read_set;
  logic [Npipe-1:0] gm_corrected;
  logic [Npipe-1:0] color_corrected;
  logic [StoreW-1:0] gm_read_data[Npipe];
  logic [StoreW-1:0] color_read_data[Npipe];
  logic gm_fix_load;
  logic color_fix_load;

  // The GM LUT is free while a scrub token is at the input, the colour LUT when it reaches
  // the index stage; a pending write-back takes the bubble instead of the next read
  assign gm_scrub = valid_q[0] && kind_q[0] == TOK_SCRUB;
  assign color_scrub = valid_q[StIndex] && kind_q[StIndex] == TOK_SCRUB;
  assign gm_writeback = gm_scrub && gm_fix_q != '0;
  assign color_writeback = color_scrub && color_fix_q != '0;

  // Hold a corrected word only while its set stays the one being read
  assign gm_fix_load = active_bank_i == active_q && !gm_writeback &&
      gm_scrub_read_q[ReadLatency-1] && read_set == active_q;
  assign color_fix_load = active_bank_i == active_q && !color_writeback &&
      color_scrub_read_q[ReadLatency-1] && read_set == active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q           <= 1'b0;
      read_set_q         <= '0;
      gm_scrub_addr_q    <= '0;
      color_scrub_addr_q <= '0;
      gm_fix_q           <= '0;
      color_fix_q        <= '0;
      gm_scrub_read_q    <= '0;
      color_scrub_read_q <= '0;
      scrub_request_o    <= 1'b0;
    end else begin
      active_q <= active_bank_i;
      read_set_q <= {read_set_q[ReadLatency-2:0], active_q};
      gm_scrub_read_q <= {gm_scrub_read_q[ReadLatency-2:0], gm_scrub && !gm_writeback};
      color_scrub_read_q <= {color_scrub_read_q[ReadLatency-2:0], color_scrub && !color_writeback};

      if (gm_scrub && !gm_writeback) gm_scrub_addr_q <= gm_scrub_addr_q + 1'b1;
      if (color_scrub && !color_writeback) color_scrub_addr_q <= color_scrub_addr_q + 1'b1;

      // Drop a pending write-back once its set is no longer the one being read
      if (active_bank_i != active_q || gm_writeback) gm_fix_q <= '0;
      else if (gm_scrub_read_q[ReadLatency-1] && read_set == active_q) begin
        gm_fix_q <= gm_corrected;
      end
      if (active_bank_i != active_q || color_writeback) color_fix_q <= '0;
      else if (color_scrub_read_q[ReadLatency-1] && read_set == active_q) begin
        color_fix_q <= color_corrected;
      end

      // Ask the issue stage for the bubble that writes the word back
      scrub_request_o <= (gm_fix_load && gm_corrected != '0) ||
          (color_fix_load && color_corrected != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    gm_scrub_read_addr_q[0] <= gm_scrub_addr_q;
    color_scrub_read_addr_q[0] <= color_scrub_addr_q;
    for (int unsigned stage = 1; stage < ReadLatency; stage++) begin
      gm_scrub_read_addr_q[stage] <= gm_scrub_read_addr_q[stage-1];
      color_scrub_read_addr_q[stage] <= color_scrub_read_addr_q[stage-1];
    end
    if (gm_scrub_read_q[ReadLatency-1]) begin
      gm_fix_addr_q <= gm_scrub_read_addr_q[ReadLatency-1];
      for (int unsigned lane = 0; lane < Npipe; lane++) gm_fix_data_q[lane] <= gm_read_data[lane];
    end
    if (color_scrub_read_q[ReadLatency-1]) begin
      color_fix_addr_q <= color_scrub_read_addr_q[ReadLatency-1];
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        color_fix_data_q[lane] <= color_read_data[lane];
      end
    end
  end

  // Reads return from the set that was active when they were decided
  assign read_set = read_set_q[RAM_READ_LATENCY-1];

  // ---------------------------------------------------------------------
  // Crop slab and cut plane, for every lane of a group at once
  // ---------------------------------------------------------------------

  logic [Npipe-1:0] remove;

  mvr_cl_region #(
      .CFG(CFG)
  ) u_region (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .job_i   (job_q),
      .valid_i (group_q[0]),
      .u0_i    (meta_q[0].u0),
      .v_i     (meta_q[0].v),
      .m_i     (meta_q[0].m),
      .fx_i    (meta_q[0].fx_exact),
      .fy_i    (meta_q[0].fy_exact),
      .remove_o(remove)
  );

  // ---------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------

  logic [Npipe-1:0] lane_uncorr;
  logic [Npipe-1:0] lane_uncorr_bank;

  for (genvar lane = 0; lane < Npipe; lane++) begin : g_lane
    carry_t carry_q[StOut+1];
    logic signed [WindowW-1:0] window_diff;
    logic [2*WindowW-1:0] window_product;
    logic signed [2*WindowW-1:0] window_shifted;
    index_t index_q[StIndex:StOut];
    gm_entry_t gm_q[StGm+1:StOut];
    color_entry_t color;
    logic [2*CHAN_W-1:0] opacity_product;
    chan_t color12_q[StColor+1:StOut][3];
    logic [StOut:StGm+1] gm_poison_q;
    logic [StOut:StColor+1] color_poison_q;
    logic [StOut:RegionLatency+1] remove_q;
    logic [VOXEL_W-1:0] sample_q;
    logic [7:0] gm_index_q;
    logic unused_window_valid;
    logic unused_opacity_valid;
    logic [1:0] gm_poison;
    logic [1:0] color_poison;
    logic [1:0] gm_uncorr;
    logic [1:0] color_uncorr;
    logic [1:0] gm_corr;
    logic [1:0] color_corr;
    logic [StoreW-1:0] gm_rdata[2];
    logic [StoreW-1:0] color_rdata[2];
    logic [GmAddrW-1:0] gm_ecc_addr[2];
    logic [ColorAddrW-1:0] color_ecc_addr[2];
    logic [1:0] unused_gm_rvalid;
    logic [1:0] unused_color_rvalid;

    always_ff @(posedge clk_i) begin
      carry_q[0] <= '{
          owned: in_grad_i[lane].s.exists && in_grad_i[lane].s.owned,
          skipped: in_grad_i[lane].s.skipped,
          poisoned: in_grad_i[lane].s.poisoned,
          face: in_grad_i[lane].face,
          qa: in_grad_i[lane].qa,
          qb: in_grad_i[lane].qb
      };
      for (int unsigned stage = 1; stage <= StOut; stage++) carry_q[stage] <= carry_q[stage-1];
    end

    // Window the sample to the 12-bit index
    always_ff @(posedge clk_i) begin
      sample_q   <= in_grad_i[lane].s.value;
      gm_index_q <= in_grad_i[lane].gm_index;
    end

    assign window_diff = $signed({1'b0, sample_q}) - $signed({1'b0, job_q.desc.win_lo});

    mvr_mul #(
        .A_W   (WindowW),
        .B_W   (WindowW),
        .SIGNED(1'b1)
    ) u_window_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(group_q[0]),
        .a_i    (window_diff),
        .b_i    ({1'b0, job_q.desc.win_scale}),
        .valid_o(unused_window_valid),
        .p_o    (window_product)
    );

    assign window_shifted = $signed(window_product) >>> job_q.desc.win_shift;

    always_ff @(posedge clk_i) begin
      if (window_shifted < 0) index_q[StIndex] <= '0;
      else if (window_shifted > (2 * WindowW)'(COLOR_LUT_ENTRIES - 1)) index_q[StIndex] <= '1;
      else index_q[StIndex] <= index_t'(window_shifted);
      for (int unsigned stage = StIndex + 1; stage <= StOut; stage++) begin
        index_q[stage] <= index_q[stage-1];
      end
    end

    // LUT sets: the active one is read, the other written by the DMA
    // Every request is decided one cycle ahead and registered, so each macro's address and
    // controls come straight from flops that fan out to its rows.
    for (genvar bank = 0; bank < 2; bank++) begin : g_set
      logic gm_read;
      logic gm_write;
      logic gm_fix;
      logic color_read;
      logic color_write;
      logic color_fix;
      logic [GmAddrW-1:0] gm_addr;
      logic [ColorAddrW-1:0] color_addr;
      logic [StoreW-1:0] gm_wdata;
      logic [StoreW-1:0] color_wdata;
      logic gm_req_q;
      logic gm_we_q;
      logic [GmAddrW-1:0] gm_addr_q;
      logic [StoreW-1:0] gm_wdata_q;
      logic color_req_q;
      logic color_we_q;
      logic [ColorAddrW-1:0] color_addr_q;
      logic [StoreW-1:0] color_wdata_q;

      // Decide the next access of each array
      always_comb begin
        gm_read = active_q == bank[0] && valid_q[0] &&
            (kind_q[0] == TOK_GROUP || (gm_scrub && !gm_writeback));
        gm_fix = active_q == bank[0] && gm_writeback && gm_fix_q[lane];
        gm_write = (lut_we_i && lut_kind_i == LUT_GM && lut_bank_i == bank[0]) || gm_fix;
        if (gm_fix) begin
          gm_addr  = gm_fix_addr_q;
          gm_wdata = gm_fix_data_q[lane];
        end else if (gm_write) begin
          gm_addr  = GmAddrW'(lut_index_i);
          gm_wdata = {lut_poison_i, lut_data_i[EntryW-1:0]};
        end else begin
          gm_addr  = kind_q[0] == TOK_GROUP ? gm_index_q : gm_scrub_addr_q;
          gm_wdata = {lut_poison_i, lut_data_i[EntryW-1:0]};
        end

        color_read = active_q == bank[0] && valid_q[StIndex] &&
            (kind_q[StIndex] == TOK_GROUP || (color_scrub && !color_writeback));
        color_fix = active_q == bank[0] && color_writeback && color_fix_q[lane];
        color_write = (lut_we_i && lut_kind_i == LUT_COLOR && lut_bank_i == bank[0]) || color_fix;
        if (color_fix) begin
          color_addr  = color_fix_addr_q;
          color_wdata = color_fix_data_q[lane];
        end else if (color_write) begin
          color_addr  = ColorAddrW'(lut_index_i);
          color_wdata = {lut_poison_i, lut_data_i[EntryW-1:0]};
        end else begin
          color_addr  = kind_q[StIndex] == TOK_GROUP ? index_q[StIndex] : color_scrub_addr_q;
          color_wdata = {lut_poison_i, lut_data_i[EntryW-1:0]};
        end
      end

      // Register the requests
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          gm_req_q    <= 1'b0;
          gm_we_q     <= 1'b0;
          color_req_q <= 1'b0;
          color_we_q  <= 1'b0;
        end else begin
          gm_req_q    <= gm_read || gm_write;
          gm_we_q     <= gm_write;
          color_req_q <= color_read || color_write;
          color_we_q  <= color_write;
        end
      end

      always_ff @(posedge clk_i) begin
        gm_addr_q     <= gm_addr;
        gm_wdata_q    <= gm_wdata;
        color_addr_q  <= color_addr;
        color_wdata_q <= color_wdata;
      end

      mvr_ram_sp #(
          .DEPTH   (GM_LUT_ENTRIES),
          .DATA_W  (StoreW),
          .ARRAY_ID(ARR_GM_LUT)
      ) u_gm (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .req_i       (gm_req_q),
          .we_i        (gm_we_q),
          .addr_i      (gm_addr_q),
          .wdata_i     (gm_wdata_q),
          .rvalid_o    (unused_gm_rvalid[bank]),
          .rdata_o     (gm_rdata[bank]),
          .rpoison_o   (gm_poison[bank]),
          .ecc_corr_o  (gm_corr[bank]),
          .ecc_uncorr_o(gm_uncorr[bank]),
          .ecc_addr_o  (gm_ecc_addr[bank])
      );

      mvr_ram_sp #(
          .DEPTH   (COLOR_LUT_ENTRIES),
          .DATA_W  (StoreW),
          .ARRAY_ID(ARR_COLOR_LUT)
      ) u_color (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .req_i       (color_req_q),
          .we_i        (color_we_q),
          .addr_i      (color_addr_q),
          .wdata_i     (color_wdata_q),
          .rvalid_o    (unused_color_rvalid[bank]),
          .rdata_o     (color_rdata[bank]),
          .rpoison_o   (color_poison[bank]),
          .ecc_corr_o  (color_corr[bank]),
          .ecc_uncorr_o(color_uncorr[bank]),
          .ecc_addr_o  (color_ecc_addr[bank])
      );

`ifndef SYNTHESIS
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(gm_read && gm_write))
      else $error("lane %0d GM set %0d read and written in one cycle", lane, bank);

      assert property (@(posedge clk_i) disable iff (!rst_ni) !(color_read && color_write))
      else $error("lane %0d colour set %0d read and written in one cycle", lane, bank);
`endif
    end

    // Only the active set is read, so the two sets never report in the same cycle
    assign gm_read_data[lane] = gm_rdata[read_set];
    assign color_read_data[lane] = color_rdata[read_set];
    assign gm_corrected[lane] = |gm_corr;
    assign color_corrected[lane] = |color_corr;
    assign lane_uncorr[lane] = |gm_uncorr || |color_uncorr;
    assign lane_uncorr_bank[lane] = gm_uncorr[1] || color_uncorr[1];

    // Register the lane's LUT events
    logic [1:0] gm_corr_count_q;
    logic [1:0] gm_uncorr_count_q;
    logic [GmAddrW-1:0] gm_event_index_q;
    logic [1:0] color_corr_count_q;
    logic [1:0] color_uncorr_count_q;
    logic [ColorAddrW-1:0] color_event_index_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gm_corr_count_q      <= '0;
        gm_uncorr_count_q    <= '0;
        gm_event_index_q     <= '0;
        color_corr_count_q   <= '0;
        color_uncorr_count_q <= '0;
        color_event_index_q  <= '0;
      end else begin
        gm_corr_count_q      <= 2'(gm_corr[0]) + 2'(gm_corr[1]);
        gm_uncorr_count_q    <= 2'(gm_uncorr[0]) + 2'(gm_uncorr[1]);
        gm_event_index_q     <= gm_corr[1] || gm_uncorr[1] ? gm_ecc_addr[1] : gm_ecc_addr[0];
        color_corr_count_q   <= 2'(color_corr[0]) + 2'(color_corr[1]);
        color_uncorr_count_q <= 2'(color_uncorr[0]) + 2'(color_uncorr[1]);
        color_event_index_q  <= color_corr[1] || color_uncorr[1] ? color_ecc_addr[1] :
            color_ecc_addr[0];
      end
    end

    assign ecc_gm_o[lane] = '{
            corrected: ecc_count_t'(gm_corr_count_q),
            uncorrected: ecc_count_t'(gm_uncorr_count_q),
            array_id: ARR_GM_LUT,
            index: 32'(gm_event_index_q)
        };
    assign ecc_color_o[lane] = '{
            corrected: ecc_count_t'(color_corr_count_q),
            uncorrected: ecc_count_t'(color_uncorr_count_q),
            array_id: ARR_COLOR_LUT,
            index: 32'(color_event_index_q)
        };

    // Hold the GM entry until the colour entry arrives
    always_ff @(posedge clk_i) begin
      gm_q[StGm+1] <= gm_entry_t'(gm_read_data[lane][EntryW-1:0]);
      for (int unsigned stage = StGm + 2; stage <= StOut; stage++) gm_q[stage] <= gm_q[stage-1];
    end

    always_ff @(posedge clk_i) begin
      gm_poison_q[StGm+1] <= gm_poison[read_set] || gm_read_data[lane][EntryW];
      for (int unsigned stage = StGm + 2; stage <= StOut; stage++) begin
        gm_poison_q[stage] <= gm_poison_q[stage-1];
      end
      color_poison_q[StColor+1] <= color_poison[read_set] || color_read_data[lane][EntryW];
      for (int unsigned stage = StColor + 2; stage <= StOut; stage++) begin
        color_poison_q[stage] <= color_poison_q[stage-1];
      end
    end

    // Modulate opacity by the gradient magnitude
    assign color = color_entry_t'(color_read_data[lane][EntryW-1:0]);

    mvr_mul #(
        .A_W   (CHAN_W),
        .B_W   (CHAN_W),
        .SIGNED(1'b0)
    ) u_opacity_mul (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(group_q[StColor]),
        .a_i    (color.alpha),
        .b_i    (gm_q[StColor].ga),
        .valid_o(unused_opacity_valid),
        .p_o    (opacity_product)
    );

    always_ff @(posedge clk_i) begin
      color12_q[StColor+1][0] <= {color.red, color.red[7:4]};
      color12_q[StColor+1][1] <= {color.green, color.green[7:4]};
      color12_q[StColor+1][2] <= {color.blue, color.blue[7:4]};
      for (int unsigned stage = StColor + 2; stage <= StOut; stage++) begin
        color12_q[stage] <= color12_q[stage-1];
      end
    end

    always_ff @(posedge clk_i) begin
      remove_q[RegionLatency+1] <= remove[lane];
      for (int unsigned stage = RegionLatency + 2; stage <= StOut; stage++) begin
        remove_q[stage] <= remove_q[stage-1];
      end
    end

    // Assemble the output
    // MIP and MinIP take only the window index, so their samples ignore LUT poison.
    always_ff @(posedge clk_i) begin
      out_class_o[lane] <= '{
          take: carry_q[StOut-1].owned && !carry_q[StOut-1].skipped && !remove_q[StOut-1],
          poisoned: carry_q[StOut-1].poisoned || (job_q.desc.mode == MODE_COMPOSITE &&
              (gm_poison_q[StOut-1] || color_poison_q[StOut-1])),
          index: index_q[StOut-1],
          alpha: chan_t'((opacity_product + Half) >> 12),
          red: color12_q[StOut-1][0],
          green: color12_q[StOut-1][1],
          blue: color12_q[StOut-1][2],
          gd: gm_q[StOut-1].gd,
          gs: gm_q[StOut-1].gs,
          face: carry_q[StOut-1].face,
          qa: carry_q[StOut-1].qa,
          qb: carry_q[StOut-1].qb
      };
    end

    logic unused_lane;
    assign unused_lane = ^{unused_gm_rvalid, unused_color_rvalid, unused_window_valid,
                           unused_opacity_valid};
  end

  assign out_valid_o = valid_q[StOut];
  assign out_meta_o  = meta_q[StOut];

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
  assign unused_inputs = ^{lut_data_i[63:EntryW], lut_index_i, job_q};

`ifndef SYNTHESIS
  initial begin
    assert (RegionLatency + 1 < StOut)
    else $fatal(1, "crop and cut results arrive after the output stage");
    assert (RegionLatency == u_region.LATENCY)
    else $fatal(1, "crop and cut latency differs from the region block");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lut_we_i && lut_kind_i inside {LUT_COLOR, LUT_GM} |-> lut_bank_i != active_bank_i ||
      valid_q == '0)
  else $error("LUT DMA writes the active set while samples are in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o && out_meta_o.kind == TOK_GROUP |-> !$isunknown(
      out_class_o[0]
  ))
  else $error("unknown classification output");
`endif

endmodule
