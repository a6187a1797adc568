// Compositor lane

module mvr_co_lane #(
    parameter  mvr_pkg::cfg_t CFG          = mvr_pkg::CFG_DEFAULT,
    parameter  int unsigned   LANE         = 0,
    parameter  int unsigned   STAGE_DATA   = 4,
    parameter  int unsigned   STAGE_WORD   = 5,
    parameter  int unsigned   STAGE_BASE   = 6,
    parameter  int unsigned   STAGE_EARLY  = 10,
    parameter  int unsigned   STAGE_COLOR  = 12,
    parameter  int unsigned   STAGE_RESULT = 13,
    parameter  int unsigned   STAGE_WRITE  = 14,
    parameter  int unsigned   BUF_DEPTH    = 4,
    localparam int unsigned   ROW_W        = $clog2(2 * CFG.max_dim),
    localparam int unsigned   GROUPS       = CFG.strip_w / CFG.npipe,
    localparam int unsigned   GROUP_W      = GROUPS > 1 ? $clog2(GROUPS) : 1,
    localparam int unsigned   WORD_W       = GROUPS * 4 * mvr_pkg::ACC_W,
    localparam int unsigned   SLOT_W       = $clog2(BUF_DEPTH)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  mvr_pkg::render_mode_e                       mode_i,
    input  logic                  [mvr_pkg::CHAN_W-1:0] threshold_i,
    input  mvr_pkg::bp_coord_t                          bp_width_i,
    input  logic                                        flush_i,
    input  mvr_pkg::lane_shade_t                        shade_i,
    // Control pipeline, stage by stage
    input  logic                  [      STAGE_WRITE:0] is_group_i,
    input  logic                  [          ROW_W-1:0] row_i            [STAGE_WRITE+1],
    input  logic                  [        GROUP_W-1:0] group_i          [STAGE_WRITE+1],
    input  logic                  [      STAGE_WRITE:0] first_i,
    // Pass word sources
    input  logic                                        read_issue_i,
    input  logic                                        capture_i,
    input  logic                  [         GROUPS-1:0] merge_fresh_i,
    input  logic                                        asm_valid_i,
    input  logic                  [          ROW_W-1:0] asm_row_i,
    // Bank requests
    input  logic                                        read_now_i,
    input  logic                  [          ROW_W-1:0] read_row_i,
    input  logic                                        write_valid_i,
    input  logic                                        direct_i,
    input  logic                  [          ROW_W-1:0] write_row_i,
    input  logic                                        retire_i,
    input  logic                  [         SLOT_W-1:0] retire_slot_i,
    input  logic                                        push_i,
    input  logic                  [         SLOT_W-1:0] push_slot_i,
    input  logic                  [      BUF_DEPTH-1:0] buf_valid_i,
    input  logic                  [          ROW_W-1:0] buf_row_i        [    BUF_DEPTH],
    input  logic                                        drain_read_i,
    input  logic                                        drain_unwritten_i,
    input  logic                  [          ROW_W-1:0] drain_row_i,
    input  logic                                        load_go_i,
    input  logic                  [          ROW_W-1:0] load_row_i,
    input  logic                  [         WORD_W-1:0] load_word_i,
    // Drained row
    input  logic                                        drain_bank_i,
    input  logic                  [         GROUPS-1:0] drain_fresh_i,
    output logic                  [         WORD_W-1:0] drain_word_o,
    // Row being assembled and its opaque rays
    input  mvr_pkg::bp_coord_t                          write_u_first_i,
    output logic                  [         WORD_W-1:0] asm_o,
    output logic                  [         GROUPS-1:0] opaque_o,
    // Taken samples, poison and error events
    output logic                                        read_poison_o,
    output logic                                        taken_o,
    output logic                                        poison_o,
    output mvr_pkg::ecc_event_t                         ecc_o            [            2]
);

  import mvr_pkg::*;

  localparam int unsigned Npipe = CFG.npipe;
  localparam int unsigned Groups = GROUPS;
  localparam int unsigned RingRows = 2 * CFG.max_dim;
  localparam int unsigned RowW = ROW_W;
  localparam int unsigned BankDepth = RingRows / 2;
  localparam int unsigned BankAddrW = RowW - 1;
  localparam int unsigned RayW = 4 * ACC_W;
  localparam int unsigned Parts = Groups % 2 == 0 ? 2 : 1;
  localparam int unsigned PartW = WORD_W / Parts;
  localparam int unsigned BufDepth = BUF_DEPTH;
  localparam int unsigned StData = STAGE_DATA;
  localparam int unsigned StWord = STAGE_WORD;
  localparam int unsigned StBase = STAGE_BASE;
  localparam int unsigned StEarly = STAGE_EARLY;
  localparam int unsigned StColor = STAGE_COLOR;
  localparam int unsigned StResult = STAGE_RESULT;

  typedef logic [WORD_W-1:0] word_t;

  word_t rdata[2];
  logic [1:0] rvalid;
  logic [1:0] rpoison;
  ecc_count_t corr[2];
  ecc_count_t uncorr[2];
  logic [BankAddrW-1:0] ecc_addr[2];
  word_t cap_q[1:StData];
  word_t merged;
  word_t word_q[StWord:StResult];
  lane_shade_t shade_q[StBase+1];
  acc_t state_alpha;
  acc_t state_red;
  acc_t early_alpha[4];
  acc_t early_red[4];
  logic [3*ACC_W-1:0] color_ray;
  logic [RayW-1:0] result;
  word_t merge_base;
  word_t asm_next;
  logic [Groups-1:0] ray_opaque;
  word_t buf_data_q[BufDepth];
  word_t asm_q;

  // Hold this lane's share of the write buffer
  // Each lane keeps its own slots, so no flop array grows past the limit for flop memories.
  always_ff @(posedge clk_i) begin
    if (push_i) buf_data_q[push_slot_i] <= asm_q;
  end

  // Accumulator banks by row parity
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    logic req;
    logic we;
    logic [BankAddrW-1:0] addr;
    word_t wdata;
    logic req_q;
    logic we_q;
    logic [BankAddrW-1:0] addr_q;
    word_t wdata_q;

    always_comb begin
      req = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = asm_q;
      if (read_now_i && read_row_i[0] == bank[0]) begin
        req  = 1'b1;
        addr = read_row_i[RowW-1:1];
      end else if (direct_i && write_row_i[0] == bank[0]) begin
        req  = 1'b1;
        we   = 1'b1;
        addr = write_row_i[RowW-1:1];
      end else if (retire_i && buf_row_i[retire_slot_i][0] == bank[0]) begin
        req   = 1'b1;
        we    = 1'b1;
        addr  = buf_row_i[retire_slot_i][RowW-1:1];
        wdata = buf_data_q[retire_slot_i];
      end else if (drain_read_i && drain_row_i[0] == bank[0] && !drain_unwritten_i) begin
        req  = 1'b1;
        addr = drain_row_i[RowW-1:1];
      end else if (load_go_i && load_row_i[0] == bank[0]) begin
        req   = 1'b1;
        we    = 1'b1;
        addr  = load_row_i[RowW-1:1];
        wdata = load_word_i;
      end
    end

    // Register the request
    // The choice between pass read, write, retire_i and drain fans out to every macro of
    // the bank and missed the clock at the macro pins, so it ends in a register here.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_q <= 1'b0;
        we_q  <= 1'b0;
      end else begin
        req_q <= req;
        we_q  <= we;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req) begin
        addr_q  <= addr;
        wdata_q <= wdata;
      end
    end

    logic [Parts-1:0] part_rvalid;
    logic [Parts-1:0] part_poison;
    logic [Parts-1:0] part_corr;
    logic [Parts-1:0] part_uncorr;
    logic [BankAddrW-1:0] part_addr[Parts];

    // Split the row word in halves with a code each
    // A double-bit error then zeroes only the half that holds it.
    for (genvar part = 0; part < Parts; part++) begin : g_part
      logic [PartW-1:0] part_rdata;

      mvr_ram_sp #(
          .DEPTH   (BankDepth),
          .DATA_W  (PartW),
          .ARRAY_ID(ARR_ACCUM)
      ) u_bank (
          .clk_i       (clk_i),
          .rst_ni      (rst_ni),
          .req_i       (req_q),
          .we_i        (we_q),
          .addr_i      (addr_q),
          .wdata_i     (wdata_q[part*PartW+:PartW]),
          .rvalid_o    (part_rvalid[part]),
          .rdata_o     (part_rdata),
          .rpoison_o   (part_poison[part]),
          .ecc_corr_o  (part_corr[part]),
          .ecc_uncorr_o(part_uncorr[part]),
          .ecc_addr_o  (part_addr[part])
      );

      // Use an uncorrectable half as zero
      // Its decoded bits are arbitrary and could hold an alpha above one.
      assign rdata[bank][part*PartW+:PartW] = part_poison[part] ? '0 : part_rdata;
    end

    assign rvalid[bank]  = part_rvalid[0];
    assign rpoison[bank] = |part_poison;
    // Count each half's read
    always_comb begin
      corr[bank]   = '0;
      uncorr[bank] = '0;
      for (int part = 0; part < Parts; part++) begin
        corr[bank] += ecc_count_t'(part_corr[part]);
        uncorr[bank] += ecc_count_t'(part_uncorr[part]);
      end
    end
    assign ecc_addr[bank] = part_addr[0];

    logic unused_part;
    assign unused_part = ^{part_rvalid, part_addr[Parts-1]};

    // Register the summed events
    // The sum of the halves' counts would otherwise leave the compositor unregistered. The
    // abort waits for the extra cycle, so every event still counts for its job.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ecc_o[bank] <= '0;
      end else begin
        ecc_o[bank] <= '{
            corrected: corr[bank],
            uncorrected: uncorr[bank],
            array_id: ARR_ACCUM,
            index: 32'({ecc_addr[bank], bank[0]})
        };
      end
    end
  end

  assign read_poison_o = |(rvalid & rpoison);

  // Capture writes that the pass read missed
  always_ff @(posedge clk_i) begin
    if (write_valid_i && row_i[0] == write_row_i) cap_q[1] <= asm_q;
    for (int unsigned stage = 2; stage <= StData; stage++) begin
      if (write_valid_i && row_i[stage-1] == write_row_i) cap_q[stage] <= asm_q;
      else cap_q[stage] <= cap_q[stage-1];
    end
  end

  // Build the pass word: RAM data with fresh groups as zero, then newer writes
  always_comb begin
    merged = '0;
    if (read_issue_i) merged = rdata[row_i[StData][0]];
    for (int unsigned group = 0; group < Groups; group++) begin
      if (merge_fresh_i[group]) merged[group*RayW+:RayW] = '0;
    end
    if (capture_i) merged = cap_q[StData];
    for (int unsigned slot = 0; slot < BufDepth; slot++) begin
      if (buf_valid_i[slot] && buf_row_i[slot] == row_i[StData]) begin
        merged = buf_data_q[slot];
      end
    end
    if (write_valid_i && write_row_i == row_i[StData]) merged = asm_q;
  end

  // Carry the pass word, updated by every write of the same row
  always_ff @(posedge clk_i) begin
    if (is_group_i[StData] && first_i[StData]) word_q[StWord] <= merged;
    else if (write_valid_i && write_row_i == row_i[StWord]) word_q[StWord] <= asm_q;
    for (int unsigned stage = StWord + 1; stage <= StResult; stage++) begin
      if (write_valid_i && write_row_i == row_i[stage-1]) word_q[stage] <= asm_q;
      else word_q[stage] <= word_q[stage-1];
    end
  end

  always_ff @(posedge clk_i) begin
    shade_q[0] <= shade_i;
    for (int unsigned stage = 1; stage <= StBase; stage++) shade_q[stage] <= shade_q[stage-1];
  end

  // Read the ray's alpha and red: in-flight samples first, then the row being assembled
  always_comb begin
    logic  found;
    word_t word;
    found = 1'b0;
    if (asm_valid_i && asm_row_i == row_i[StBase]) word = asm_q;
    else word = word_q[StBase];
    state_alpha = word[group_i[StBase]*RayW+3*ACC_W+:ACC_W];
    state_red   = word[group_i[StBase]*RayW+:ACC_W];
    for (int unsigned ahead = 0; ahead < 4; ahead++) begin
      if (!found && is_group_i[StEarly+ahead] && row_i[StEarly+ahead] == row_i[StBase] &&
          group_i[StEarly+ahead] == group_i[StBase]) begin
        found = 1'b1;
        state_alpha = early_alpha[ahead];
        state_red = early_red[ahead];
      end
    end
  end

  // Read the ray's colour
  always_comb begin
    if (asm_valid_i && asm_row_i == row_i[StColor]) begin
      color_ray = asm_q[group_i[StColor]*RayW+:3*ACC_W];
    end else begin
      color_ray = word_q[StColor][group_i[StColor]*RayW+:3*ACC_W];
    end
  end

  mvr_co_blend u_blend (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .mode_i       (mode_i),
      .threshold_i  (threshold_i),
      .valid_i      (is_group_i[StBase] && !flush_i),
      .shade_i      (shade_q[StBase]),
      .alpha_i      (state_alpha),
      .red_i        (state_red),
      .early_alpha_o(early_alpha),
      .early_red_o  (early_red),
      .base_red_i   (color_ray[0+:ACC_W]),
      .base_green_i (color_ray[ACC_W+:ACC_W]),
      .base_blue_i  (color_ray[2*ACC_W+:ACC_W]),
      .result_o     (result),
      .taken_o      (taken_o),
      .poison_used_o(poison_o)
  );

  // Merge the result into the row being assembled
  always_comb begin
    if (asm_valid_i && asm_row_i == row_i[StResult]) merge_base = asm_q;
    else merge_base = word_q[StResult];
    asm_next = first_i[StResult] ? merge_base : asm_q;
    asm_next[group_i[StResult]*RayW+:RayW] = result;
  end

  always_ff @(posedge clk_i) begin
    if (is_group_i[StResult]) asm_q <= asm_next;
  end

  // Ray is opaque when it has reached the threshold or lies right of the base plane
  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      ray_opaque[group] = asm_q[group*RayW+3*ACC_W+4+:CHAN_W] >= threshold_i ||
          {1'b0, write_u_first_i} + (BP_COORD_W + 1)'(group * Npipe + LANE) >=
          {1'b0, bp_width_i};
    end
  end
  assign opaque_o = ray_opaque;

  // Drained word, fresh groups as zero
  always_comb begin
    drain_word_o = rdata[drain_bank_i];
    for (int unsigned group = 0; group < Groups; group++) begin
      if (drain_fresh_i[group]) drain_word_o[group*RayW+:RayW] = '0;
    end
  end

  assign asm_o = asm_q;

endmodule
