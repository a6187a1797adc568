// Compositor

module mvr_composite #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  mvr_pkg::job_cfg_t                               job_i,
    input  logic                                            job_start_i,
    input  logic                                            abort_i,
    // Shaded samples and tokens
    input  logic                                            in_valid_i,
    input  mvr_pkg::lane_meta_t                             in_meta_i,
    input  mvr_pkg::lane_shade_t                            in_shade_i       [  CFG.npipe],
    // Strip descriptors
    input  logic                                            strip_desc_valid_i,
    output logic                                            strip_desc_ready_o,
    input  mvr_pkg::strip_desc_t                            strip_desc_i,
    // Accumulator ring
    output logic                 [  mvr_pkg::ACC_ROW_W-1:0] rows_ready_o,
    // Opaque flags
    input  logic                                            opq_query_valid_i,
    input  mvr_pkg::bp_coord_t                              opq_query_v_i,
    input  logic                 [mvr_pkg::STRIP_SEQ_W-1:0] opq_query_seq_i,
    output logic                                            opq_rsp_valid_o,
    output logic                 [             CFG.strip_w-1:0] opq_rsp_rays_o,
    output logic                                            opq_strip_done_o,
    output logic                 [mvr_pkg::STRIP_SEQ_W-1:0] opq_strip_done_seq_o,
    // Base-plane writes
    output axi_req_t                                        bp_req_o,
    input  axi_rsp_t                                        bp_rsp_i,
    output logic                                            bp_writes_done_o,
    output logic                 [                    31:0] bp_signature_o,
    output logic                                            bp_axi_error_o,
    // Partial-result reads
    output axi_req_t                                        part_req_o,
    input  axi_rsp_t                                        part_rsp_i,
    output mvr_pkg::ecc_event_t                             part_evt_o,
    output logic                                            abort_done_o,
    output logic                                            poison_used_o,
    // Error events, two banks per lane
    output mvr_pkg::ecc_event_t                             ecc_acc_o        [2*CFG.npipe],
    output mvr_pkg::ecc_event_t                             ecc_opq_o
);

  import mvr_pkg::*;

  localparam int unsigned Npipe = CFG.npipe;
  localparam int unsigned StripW = CFG.strip_w;
  localparam int unsigned Groups = StripW / Npipe;
  localparam int unsigned GroupW = Groups > 1 ? $clog2(Groups) : 1;
  localparam int unsigned RingRows = 2 * CFG.max_dim;
  localparam int unsigned RowW = $clog2(RingRows);
  localparam int unsigned BankDepth = RingRows / 2;
  localparam int unsigned BankAddrW = RowW - 1;
  localparam int unsigned RayW = 4 * ACC_W;
  localparam int unsigned WordW = Groups * RayW;
  localparam int unsigned Parts = Groups % 2 == 0 ? 2 : 1;
  localparam int unsigned PartW = WordW / Parts;
  localparam int unsigned BufDepth = 4;
  localparam int unsigned StripDepth = 8;

  // Pipeline stages: sample in, pass word at StWord, ray state at StBase, new alpha from
  // StEarly, colour read at StColor, merge into the row at StResult, row write at StWrite
  // The pass word waits one stage more when the read latency is odd, to keep StWrite odd.
  // A pass read and a row write in the same cycle then always fall in different banks.
  // Bank requests are registered once before the RAMs, so data returns a stage after the
  // RAM latency.
  localparam int unsigned StData = RAM_READ_LATENCY + 1;
  localparam int unsigned StWord = StData + 1;
  localparam int unsigned StBase = StWord + StData % 2;
  localparam int unsigned StEarly = StBase + 4;
  localparam int unsigned StColor = StBase + 6;
  localparam int unsigned StResult = StBase + 7;
  localparam int unsigned StWrite = StResult + 1;

  typedef logic [RowW-1:0] row_t;
  typedef logic [WordW-1:0] word_t;
  typedef logic [Groups-1:0] groups_t;

  typedef struct packed {
    logic                   valid;
    tok_kind_e              kind;
    row_t                   row;
    logic [GroupW-1:0]      group;
    logic [PLANE_W-1:0]     m;
    logic                   first;
    logic                   last;
    logic [STRIP_SEQ_W-1:0] seq;
    bp_coord_t              u0;
  } ctl_t;

  typedef struct packed {
    row_t      row;
    bp_coord_t u0;
    bp_coord_t last;
    logic      tracked;
    logic      live;
  } strip_t;

  // ---------------------------------------------------------------------
  // Control pipeline
  // ---------------------------------------------------------------------

  ctl_t ctl_q[StWrite+1];
  logic aborting_q;
  logic flush;
  logic [StWrite:0] is_group;
  logic first_in;
  logic continues;

  assign flush = abort_i || aborting_q;

  for (genvar stage = 0; stage <= StWrite; stage++) begin : g_is_group
    assign is_group[stage] = ctl_q[stage].valid && ctl_q[stage].kind == TOK_GROUP;
  end

  // Find pass boundaries: a pass is a run of groups of one row on one plane
  assign first_in = is_group[0] && !(is_group[1] && ctl_q[1].row == ctl_q[0].row &&
      ctl_q[1].m == ctl_q[0].m);
  assign continues = is_group[0] && is_group[1] && ctl_q[1].row == ctl_q[0].row &&
      ctl_q[1].m == ctl_q[0].m;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage <= StWrite; stage++) ctl_q[stage] <= '0;
    end else begin
      ctl_q[0] <= '{
          valid: in_valid_i && !flush,
          kind: in_meta_i.kind,
          row: row_t'(in_meta_i.acc_row),
          group: GroupW'(in_meta_i.group),
          m: in_meta_i.m,
          first: 1'b0,
          last: 1'b0,
          seq: in_meta_i.strip_seq,
          u0: in_meta_i.u0
      };
      ctl_q[1] <= ctl_q[0];
      ctl_q[1].first <= first_in;
      ctl_q[1].valid <= ctl_q[0].valid && !flush;
      ctl_q[2] <= ctl_q[1];
      ctl_q[2].last <= !continues;
      ctl_q[2].valid <= ctl_q[1].valid && !flush;
      for (int unsigned stage = 3; stage <= StWrite; stage++) begin
        ctl_q[stage] <= ctl_q[stage-1];
        ctl_q[stage].valid <= ctl_q[stage-1].valid && !flush;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Fresh bits, write buffer and bank use
  // ---------------------------------------------------------------------

  groups_t fresh_q[RingRows];
  logic [BufDepth-1:0] buf_valid_q;
  row_t buf_row_q[BufDepth];
  word_t asm_q[Npipe];
  row_t asm_row_q;
  logic asm_valid_q;
  groups_t asm_groups_q;

  logic write_valid;
  row_t write_row;
  logic read_now;
  row_t read_row;
  logic direct;
  logic push;
  logic retire;
  logic [$clog2(BufDepth)-1:0] retire_slot;
  logic [$clog2(BufDepth)-1:0] push_slot;
  logic push_hit;
  logic drain_read;
  row_t drain_row;
  logic drain_unwritten;
  logic drain_wanted;
  groups_t fresh_in;
  logic written_q;
  logic [1:0] bank_busy;
  logic [BufDepth-1:0] buf_blocked;
  logic [BufDepth-1:0] buf_hit_write;
  logic [BufDepth-1:0] buf_hit_drain;
  logic [BufDepth-1:0] buf_hit_read;
  logic row_freed;
  row_t freed_row;
  logic opaque_write;
  bp_coord_t write_u_first;
  logic load_valid;
  logic [ACC_ROW_W-1:0] load_position;
  logic [StripW*64-1:0] load_pixels;
  logic load_go;
  row_t load_row;
  word_t load_words[Npipe];
  logic load_poison;

  assign load_row = row_t'(load_position);

  // Split a loaded row into the lanes' words
  always_comb begin
    for (int unsigned lane = 0; lane < Npipe; lane++) begin
      for (int unsigned group = 0; group < Groups; group++) begin
        load_words[lane][group*RayW+:RayW] = load_pixels[(group*Npipe+lane)*RayW+:RayW];
      end
    end
  end

  // Look up the fresh bits of an arriving row, with this cycle's updates
  // The lookup is registered beside the row so that no ring-wide select lies in front of
  // the bank controls.
  always_comb begin
    fresh_in = fresh_q[row_t'(in_meta_i.acc_row)];
    if (write_valid && write_row == row_t'(in_meta_i.acc_row)) fresh_in = fresh_in & ~asm_groups_q;
    if (flush || (row_freed && freed_row == row_t'(in_meta_i.acc_row))) fresh_in = '1;
  end

  always_ff @(posedge clk_i) begin
    written_q <= fresh_in != '1;
  end

  // Issue a pass read only when some group of the row is in the RAM: a row still in the
  // write buffer, or written in this cycle, is taken from there instead
  // Bank accesses leave out the abort input, which reaches them only in its own cycle. Such
  // an access is harmless because the abort resets the fresh bits, the write buffer and the
  // drain, and the input then stays off the paths to the bank controls.
  assign read_now = first_in && !aborting_q && written_q && buf_hit_read == '0 &&
      !(write_valid && write_row == ctl_q[0].row);
  assign read_row = ctl_q[0].row;
  assign write_valid = is_group[StWrite] && ctl_q[StWrite].last && !aborting_q;
  assign write_row = ctl_q[StWrite].row;

  // The read owns its bank, so a write that meets it waits in the buffer
  assign direct = write_valid && !(read_now && read_row[0] == write_row[0]);
  assign push = write_valid && !direct;

  // A buffered row is held while a pass read of the same row is in flight
  always_comb begin
    for (int unsigned slot = 0; slot < BufDepth; slot++) begin
      buf_hit_write[slot] = buf_valid_q[slot] && buf_row_q[slot] == write_row;
      buf_hit_drain[slot] = buf_valid_q[slot] && buf_row_q[slot] == drain_row;
      buf_hit_read[slot]  = buf_valid_q[slot] && buf_row_q[slot] == ctl_q[0].row;
      buf_blocked[slot]   = is_group[0] && first_in && ctl_q[0].row == buf_row_q[slot];
      for (int unsigned stage = 1; stage < StData; stage++) begin
        if (is_group[stage] && ctl_q[stage].first && ctl_q[stage].row == buf_row_q[slot]) begin
          buf_blocked[slot] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    bank_busy = '0;
    if (read_now) bank_busy[read_row[0]] = 1'b1;
    if (direct) bank_busy[write_row[0]] = 1'b1;
    retire = 1'b0;
    retire_slot = '0;
    for (int unsigned slot = 0; slot < BufDepth; slot++) begin
      if (!retire && buf_valid_q[slot] && !buf_blocked[slot] && !bank_busy[buf_row_q[slot][0]] &&
          !(direct && buf_hit_write[slot])) begin
        retire = 1'b1;
        retire_slot = slot[$clog2(BufDepth)-1:0];
      end
    end
    if (retire) bank_busy[buf_row_q[retire_slot][0]] = 1'b1;
    drain_read = drain_wanted && !bank_busy[drain_row[0]] && buf_hit_drain == '0;
    if (drain_read) bank_busy[drain_row[0]] = 1'b1;
    load_go = load_valid && !bank_busy[load_row[0]];
    push_hit   = 1'b0;
    push_slot  = '0;
    for (int unsigned slot = 0; slot < BufDepth; slot++) begin
      if (buf_hit_write[slot]) begin
        push_hit  = 1'b1;
        push_slot = slot[$clog2(BufDepth)-1:0];
      end
    end
    if (!push_hit) begin
      for (int unsigned slot = BufDepth; slot > 0; slot--) begin
        if (!buf_valid_q[slot-1] || (retire && 32'(retire_slot) == slot - 1)) begin
          push_slot = $clog2(BufDepth)'(slot - 1);
        end
      end
    end
  end

  // Keep one buffered word per row, the newest
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_valid_q <= '0;
    end else if (flush) begin
      buf_valid_q <= '0;
    end else begin
      if (retire) buf_valid_q[retire_slot] <= 1'b0;
      if (direct) buf_valid_q <= buf_valid_q & ~buf_hit_write & ~(BufDepth'(retire) << retire_slot);
      if (push) begin
        buf_valid_q[push_slot] <= 1'b1;
        buf_row_q[push_slot]   <= write_row;
      end
    end
  end

  // Mark groups written, and whole rows fresh again once drained
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned row = 0; row < RingRows; row++) fresh_q[row] <= '1;
    end else if (flush) begin
      for (int unsigned row = 0; row < RingRows; row++) fresh_q[row] <= '1;
    end else begin
      if (write_valid) fresh_q[write_row] <= fresh_q[write_row] & ~asm_groups_q;
      if (row_freed) fresh_q[freed_row] <= '1;
      if (load_go) fresh_q[load_row] <= '0;
    end
  end

  // ---------------------------------------------------------------------
  // Lanes
  // ---------------------------------------------------------------------

  logic [StData-1:0] read_issue_q;
  groups_t merge_fresh;
  logic [StData:1] capture;
  word_t drain_word[Npipe];
  groups_t lane_opaque[Npipe];
  logic [StripW-1:0] rays_opaque;
  logic [Npipe-1:0] lane_poison;
  logic [Npipe-1:0] read_poison;
  groups_t drain_fresh_q[1:StData];
  logic [BP_COORD_W-1:0] drain_v_q;
  logic drain_busy_q;
  row_t drain_row_q[1:StData];
  logic [StData:1] drain_live_q;
  logic [StData:1] drain_first_q;
  bp_coord_t drain_u0_q[1:StData];

  assign merge_fresh = fresh_q[ctl_q[StData].row];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_issue_q <= '0;
    else read_issue_q <= {read_issue_q[StData-2:0], read_now};
  end

  // Note writes of a row whose pass read is in flight
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture <= '0;
    end else begin
      capture[1] <= write_valid && ctl_q[0].row == write_row;
      for (int unsigned stage = 2; stage <= StData; stage++) begin
        capture[stage] <= capture[stage-1] || (write_valid && ctl_q[stage-1].row == write_row);
      end
    end
  end

  for (genvar lane = 0; lane < Npipe; lane++) begin : g_lane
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

    // Hold this lane's share of the write buffer
    // Each lane keeps its own slots, so no flop array grows past the limit for flop memories.
    always_ff @(posedge clk_i) begin
      if (push) buf_data_q[push_slot] <= asm_q[lane];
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
        wdata = asm_q[lane];
        if (read_now && read_row[0] == bank[0]) begin
          req  = 1'b1;
          addr = read_row[RowW-1:1];
        end else if (direct && write_row[0] == bank[0]) begin
          req  = 1'b1;
          we   = 1'b1;
          addr = write_row[RowW-1:1];
        end else if (retire && buf_row_q[retire_slot][0] == bank[0]) begin
          req   = 1'b1;
          we    = 1'b1;
          addr  = buf_row_q[retire_slot][RowW-1:1];
          wdata = buf_data_q[retire_slot];
        end else if (drain_read && drain_row[0] == bank[0] && !drain_unwritten) begin
          req  = 1'b1;
          addr = drain_row[RowW-1:1];
        end else if (load_go && load_row[0] == bank[0]) begin
          req   = 1'b1;
          we    = 1'b1;
          addr  = load_row[RowW-1:1];
          wdata = load_words[lane];
        end
      end

      // Register the request
      // The choice between pass read, write, retire and drain fans out to every macro of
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

      assign rvalid[bank] = part_rvalid[0];
      assign rpoison[bank] = |part_poison;
      // Count each half's read
      always_comb begin
        corr[bank]   = '0;
        uncorr[bank] = '0;
        for (int part = 0; part < Parts; part++) begin
          corr[bank]   += ecc_count_t'(part_corr[part]);
          uncorr[bank] += ecc_count_t'(part_uncorr[part]);
        end
      end
      assign ecc_addr[bank] = part_addr[0];

      logic unused_part;
      assign unused_part = ^{part_rvalid, part_addr[Parts-1]};

      assign ecc_acc_o[2*lane+bank] = '{
              corrected: corr[bank],
              uncorrected: uncorr[bank],
              array_id: ARR_ACCUM,
              index: 32'({ecc_addr[bank], bank[0]})
          };
    end

    assign read_poison[lane] = |(rvalid & rpoison);

    // Capture writes that the pass read missed
    always_ff @(posedge clk_i) begin
      if (write_valid && ctl_q[0].row == write_row) cap_q[1] <= asm_q[lane];
      for (int unsigned stage = 2; stage <= StData; stage++) begin
        if (write_valid && ctl_q[stage-1].row == write_row) cap_q[stage] <= asm_q[lane];
        else cap_q[stage] <= cap_q[stage-1];
      end
    end

    // Build the pass word: RAM data with fresh groups as zero, then newer writes
    always_comb begin
      merged = '0;
      if (read_issue_q[StData-1]) merged = rdata[ctl_q[StData].row[0]];
      for (int unsigned group = 0; group < Groups; group++) begin
        if (merge_fresh[group]) merged[group*RayW+:RayW] = '0;
      end
      if (capture[StData]) merged = cap_q[StData];
      for (int unsigned slot = 0; slot < BufDepth; slot++) begin
        if (buf_valid_q[slot] && buf_row_q[slot] == ctl_q[StData].row) begin
          merged = buf_data_q[slot];
        end
      end
      if (write_valid && write_row == ctl_q[StData].row) merged = asm_q[lane];
    end

    // Carry the pass word, updated by every write of the same row
    always_ff @(posedge clk_i) begin
      if (is_group[StData] && ctl_q[StData].first) word_q[StWord] <= merged;
      else if (write_valid && write_row == ctl_q[StWord].row) word_q[StWord] <= asm_q[lane];
      for (int unsigned stage = StWord + 1; stage <= StResult; stage++) begin
        if (write_valid && write_row == ctl_q[stage-1].row) word_q[stage] <= asm_q[lane];
        else word_q[stage] <= word_q[stage-1];
      end
    end

    always_ff @(posedge clk_i) begin
      shade_q[0] <= in_shade_i[lane];
      for (int unsigned stage = 1; stage <= StBase; stage++) shade_q[stage] <= shade_q[stage-1];
    end

    // Read the ray's alpha and red: in-flight samples first, then the row being assembled
    always_comb begin
      logic  found;
      word_t word;
      found = 1'b0;
      if (asm_valid_q && asm_row_q == ctl_q[StBase].row) word = asm_q[lane];
      else word = word_q[StBase];
      state_alpha = word[ctl_q[StBase].group*RayW+3*ACC_W+:ACC_W];
      state_red   = word[ctl_q[StBase].group*RayW+:ACC_W];
      for (int unsigned ahead = 0; ahead < 4; ahead++) begin
        if (!found && is_group[StEarly+ahead] && ctl_q[StEarly+ahead].row == ctl_q[StBase].row &&
            ctl_q[StEarly+ahead].group == ctl_q[StBase].group) begin
          found = 1'b1;
          state_alpha = early_alpha[ahead];
          state_red = early_red[ahead];
        end
      end
    end

    // Read the ray's colour
    always_comb begin
      if (asm_valid_q && asm_row_q == ctl_q[StColor].row) begin
        color_ray = asm_q[lane][ctl_q[StColor].group*RayW+:3*ACC_W];
      end else begin
        color_ray = word_q[StColor][ctl_q[StColor].group*RayW+:3*ACC_W];
      end
    end

    mvr_co_blend u_blend (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .mode_i       (job_i.desc.mode),
        .threshold_i  (job_i.desc.threshold),
        .valid_i      (is_group[StBase] && !flush),
        .shade_i      (shade_q[StBase]),
        .alpha_i      (state_alpha),
        .red_i        (state_red),
        .early_alpha_o(early_alpha),
        .early_red_o  (early_red),
        .base_red_i   (color_ray[0+:ACC_W]),
        .base_green_i (color_ray[ACC_W+:ACC_W]),
        .base_blue_i  (color_ray[2*ACC_W+:ACC_W]),
        .result_o     (result),
        .poison_used_o(lane_poison[lane])
    );

    // Merge the result into the row being assembled
    always_comb begin
      if (asm_valid_q && asm_row_q == ctl_q[StResult].row) merge_base = asm_q[lane];
      else merge_base = word_q[StResult];
      asm_next = ctl_q[StResult].first ? merge_base : asm_q[lane];
      asm_next[ctl_q[StResult].group*RayW+:RayW] = result;
    end

    always_ff @(posedge clk_i) begin
      if (is_group[StResult]) asm_q[lane] <= asm_next;
    end

    // Ray is opaque when it has reached the threshold or lies right of the base plane
    always_comb begin
      for (int unsigned group = 0; group < Groups; group++) begin
        ray_opaque[group] = asm_q[lane][group*RayW+3*ACC_W+4+:CHAN_W] >= job_i.desc.threshold ||
            {1'b0, write_u_first} + (BP_COORD_W + 1)'(group * Npipe + lane) >=
            {1'b0, job_i.setup.bp_width};
      end
    end
    assign lane_opaque[lane] = ray_opaque;

    // Drained word, fresh groups as zero
    always_comb begin
      drain_word[lane] = rdata[drain_row_q[StData][0]];
      for (int unsigned group = 0; group < Groups; group++) begin
        if (drain_fresh_q[StData][group]) drain_word[lane][group*RayW+:RayW] = '0;
      end
    end
  end

  // Track the row being assembled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asm_valid_q  <= 1'b0;
      asm_row_q    <= '0;
      asm_groups_q <= '0;
    end else if (flush) begin
      asm_valid_q <= 1'b0;
    end else if (is_group[StResult]) begin
      asm_valid_q <= 1'b1;
      asm_row_q <= ctl_q[StResult].row;
      asm_groups_q <= (ctl_q[StResult].first ? '0 : asm_groups_q) |
          (groups_t'(1) << ctl_q[StResult].group);
    end else if (ctl_q[StResult].valid && ctl_q[StResult].kind != TOK_GROUP &&
                 ctl_q[StResult].kind != TOK_SCRUB) begin
      asm_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) poison_used_o <= 1'b0;
    else poison_used_o <= |lane_poison || |read_poison || load_poison;
  end

  // ---------------------------------------------------------------------
  // Drain
  // ---------------------------------------------------------------------

  logic strip_push;
  logic strip_ready;
  logic strip_valid;
  logic strip_valid_q;
  groups_t drain_fresh;
  strip_t strip_head;
  logic strip_pop;
  logic [$clog2(StripDepth+1)-1:0] strip_count;
  logic row_ready;
  logic drain_idle;
  logic [StripW*64-1:0] row_pixels;
  logic [ACC_ROW_W-1:0] free_count_q;
  logic job_end_q;
  logic [31:0] signature;
  logic strip_tracked;
  strip_desc_t end_desc;
  logic end_valid;
  axi_addr_t head_line;
  axi_addr_t writer_base_q;
  logic clear_valid;
  logic clear_take;
  logic clear_first;
  bp_coord_t clear_u0;
  logic clear_done;
  logic load_hold;
  logic load_idle;
  logic [ACC_ROW_W-1:0] loaded;
  logic [31:0] load_signature;
  logic unloaded;
  logic [ACC_ROW_W-1:0] loaded_ahead;
  logic skip_go;
  logic drain_pending;
  strip_t strip_in;

  assign strip_push = ctl_q[StWrite].valid && ctl_q[StWrite].kind == TOK_STRIP_END && !flush;

  // Pair the strip end with its descriptor, which gives a partial strip's rows
  assign strip_tracked = end_valid && end_desc.strip_seq == ctl_q[StWrite].seq;

  always_comb begin
    strip_in = '{
        row: ctl_q[StWrite].row,
        u0: ctl_q[StWrite].u0,
        last: job_i.setup.bp_height - 1'b1,
        tracked: strip_tracked,
        live: 1'b1
    };
    if (strip_tracked && end_desc.partial) begin
      strip_in.row  = row_t'(end_desc.acc_row_first);
      strip_in.u0   = end_desc.u_first;
      strip_in.last = end_desc.v_last - end_desc.v_first;
      strip_in.live = end_desc.live;
    end
  end

  mvr_fifo #(
      .T    (strip_t),
      .DEPTH(StripDepth)
  ) u_strips (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(strip_push),
      .push_ready_o(strip_ready),
      .push_data_i (strip_in),
      .pop_valid_o (strip_valid),
      .pop_ready_i (strip_pop || (flush && strip_valid)),
      .pop_data_o  (strip_head),
      .count_o     (strip_count)
  );

  // Find the next row to drain and its fresh bits one cycle ahead
  // A drain read keeps the drain busy for longer than that, and the head of the strip queue
  // must be valid for two cycles, so the registered row is never stale when it is read. A
  // finished strip's rows take no more writes, so their fresh bits hold.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) strip_valid_q <= 1'b0;
    else strip_valid_q <= strip_valid && !flush;
  end

  always_ff @(posedge clk_i) begin
    drain_row   <= strip_head.row + row_t'(drain_v_q);
    drain_fresh <= fresh_q[strip_head.row+row_t'(drain_v_q)];
  end

  // A partial strip's row drains only once it is loaded, and never past a waiting load
  assign unloaded = job_i.desc.supervolume && free_count_q == loaded;
  assign drain_unwritten = drain_fresh == '1;
  assign drain_wanted = strip_valid && strip_valid_q && strip_head.live && !drain_busy_q &&
      row_ready && !aborting_q && !load_hold && !unloaded;

  // Tell the loader whether the writer has a loaded row to write
  assign drain_pending = strip_valid && strip_valid_q && strip_head.live && !unloaded;

  // Give back a strip that was never live in one step, once the loader has passed it
  // Its rows were neither loaded nor written, so they are still fresh and not opaque.
  assign loaded_ahead = loaded - free_count_q;
  assign skip_go = strip_valid && strip_valid_q && !strip_head.live && !drain_busy_q && !flush &&
      loaded_ahead > ACC_ROW_W'(strip_head.last);

  assign strip_pop = drain_read && drain_v_q == strip_head.last || skip_go;

  // Give the writer the first line of the strip being drained, or the base for the clear
  // The value is set well ahead of the strip's first row and held until the next strip, so
  // the writer may register it.
  always_ff @(posedge clk_i) begin
    if (job_start_i) writer_base_q <= job_i.desc.bp_base;
    else if (drain_read && drain_v_q == '0) begin
      writer_base_q <= strip_head.tracked ? head_line : job_i.desc.bp_base;
    end
  end

  // Read one row at a time, then free it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_v_q     <= '0;
      drain_busy_q  <= 1'b0;
      drain_live_q  <= '0;
      drain_first_q <= '0;
    end else begin
      drain_live_q  <= {drain_live_q[StData-1:1], drain_read};
      drain_first_q <= {drain_first_q[StData-1:1], drain_v_q == '0};
      if (flush) begin
        drain_v_q    <= '0;
        drain_busy_q <= 1'b0;
        drain_live_q <= '0;
      end else begin
        if (drain_read) begin
          drain_busy_q <= 1'b1;
          drain_v_q    <= strip_pop ? '0 : drain_v_q + 1'b1;
        end
        if (drain_live_q[StData]) drain_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    drain_row_q[1] <= drain_row;
    drain_u0_q[1] <= strip_head.u0;
    drain_fresh_q[1] <= drain_fresh;
    for (int unsigned stage = 2; stage <= StData; stage++) begin
      drain_row_q[stage] <= drain_row_q[stage-1];
      drain_u0_q[stage] <= drain_u0_q[stage-1];
      drain_fresh_q[stage] <= drain_fresh_q[stage-1];
    end
  end

  // Rows with no written group are not read and drain as zero
  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        row_pixels[(group*Npipe+lane)*RayW+:RayW] = drain_fresh_q[StData] == '1 ? '0 :
            drain_word[lane][group*RayW+:RayW];
      end
    end
  end

  assign row_freed = drain_live_q[StData] && !flush;
  assign freed_row = drain_row_q[StData];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    // The ring is empty after an abort, and the issue stage restarts it at row 0
    if (!rst_ni) free_count_q <= '0;
    else if (abort_i) free_count_q <= '0;
    else if (skip_go) free_count_q <= free_count_q + ACC_ROW_W'(strip_head.last) + 1'b1;
    else if (row_freed) free_count_q <= free_count_q + 1'b1;
  end

  // Offer a supervolume job's rows as they are loaded rather than as they drain
  assign rows_ready_o = job_i.desc.supervolume ? loaded : free_count_q + ACC_ROW_W'(RingRows);

  // Feed clear rows to the writer ahead of any drained row
  assign clear_take = clear_valid && row_ready && !row_freed;

  mvr_co_load #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_load (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .job_i        (job_i),
      .job_start_i  (job_start_i),
      .abort_i      (abort_i),
      .desc_valid_i (strip_desc_valid_i),
      .desc_ready_o (strip_desc_ready_o),
      .desc_i       (strip_desc_i),
      .clear_valid_o(clear_valid),
      .clear_take_i (clear_take),
      .clear_first_o(clear_first),
      .clear_u0_o   (clear_u0),
      .clear_done_o (clear_done),
      .writes_idle_i(drain_idle && !drain_busy_q),
      .writer_pending_i(drain_pending),
      .drained_i    (free_count_q),
      .hold_drain_o (load_hold),
      .end_valid_o  (end_valid),
      .end_desc_o   (end_desc),
      .end_take_i   (strip_push && strip_tracked),
      .head_line_o  (head_line),
      .close_i      (strip_pop && strip_head.tracked),
      .row_valid_o  (load_valid),
      .row_o        (load_position),
      .row_pixels_o (load_pixels),
      .row_ack_i    (load_go),
      .loaded_o     (loaded),
      .part_req_o   (part_req_o),
      .part_rsp_i   (part_rsp_i),
      .signature_o  (load_signature),
      .evt_o        (part_evt_o),
      .poison_o     (load_poison),
      .idle_o       (load_idle)
  );

  mvr_co_drain #(
      .CFG      (CFG),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_drain (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .bp_base_i   (writer_base_q),
      .bp_pitch_i  (job_i.desc.bp_pitch),
      .bp_width_i  (job_i.setup.bp_width),
      .job_start_i (job_start_i),
      .abort_i     (abort_i),
      .row_valid_i (row_freed || clear_take),
      .row_ready_o (row_ready),
      .row_first_i (row_freed ? drain_first_q[StData] : clear_first),
      .row_u0_i    (row_freed ? drain_u0_q[StData] : clear_u0),
      .row_pixels_i(row_freed ? row_pixels : '0),
      .bp_req_o    (bp_req_o),
      .bp_rsp_i    (bp_rsp_i),
      .idle_o      (drain_idle),
      .signature_o (signature),
      .axi_error_o (bp_axi_error_o)
  );

  // Report the job's writes once all have their responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_end_q        <= 1'b0;
      aborting_q       <= 1'b0;
      bp_writes_done_o <= 1'b0;
      abort_done_o     <= 1'b0;
      bp_signature_o   <= '0;
    end else begin
      bp_writes_done_o <= 1'b0;
      abort_done_o     <= 1'b0;
      if (abort_i) begin
        aborting_q <= 1'b1;
        job_end_q  <= 1'b0;
      end else if (aborting_q) begin
        if (drain_idle && !drain_busy_q && load_idle) begin
          aborting_q   <= 1'b0;
          abort_done_o <= 1'b1;
        end
      end else if (job_start_i) begin
        job_end_q <= 1'b0;
      end else if (ctl_q[StWrite].valid && ctl_q[StWrite].kind == TOK_JOB_END) begin
        job_end_q <= 1'b1;
      end else if (job_end_q && !strip_valid && !drain_busy_q && drain_idle && load_idle &&
                   clear_done) begin
        job_end_q        <= 1'b0;
        bp_writes_done_o <= 1'b1;
        bp_signature_o   <= signature - load_signature;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Opaque flags
  // ---------------------------------------------------------------------

  logic query_valid_q;
  logic query_known_q;
  row_t query_row_q;
  logic [STRIP_SEQ_W-1:0] query_seq_q;
  logic in_known_q;
  logic [STRIP_SEQ_W-1:0] in_seq_q;
  row_t in_base_q;
  row_t in_base;

  // Number the row's rays across the strip
  always_comb begin
    for (int unsigned group = 0; group < Groups; group++) begin
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        rays_opaque[group*Npipe+lane] = lane_opaque[lane][group];
      end
    end
  end

  assign opaque_write = write_valid && job_i.desc.mode == MODE_COMPOSITE && rays_opaque != '0;
  assign write_u_first = ctl_q[StWrite].u0 - bp_coord_t'(32'(ctl_q[StWrite].group) * Npipe);

  // Note the ring row of beam 0 of the strip entering
  // The fetch names a row by its strip and beam, and only the strip now arriving can be
  // translated. A query for any other strip answers not opaque.
  assign in_base = row_t'(in_meta_i.acc_row) - row_t'(in_meta_i.v);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_known_q <= 1'b0;
      in_seq_q   <= '0;
      in_base_q  <= '0;
    end else if (flush) begin
      in_known_q <= 1'b0;
    end else if (in_valid_i && in_meta_i.kind == TOK_GROUP) begin
      in_known_q <= 1'b1;
      in_seq_q   <= in_meta_i.strip_seq;
      in_base_q  <= in_base;
    end
  end

  // Register the query with its ring row
  // The ring holds a power of two rows, so the sum wraps by itself.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_valid_q <= 1'b0;
      query_known_q <= 1'b0;
    end else begin
      query_valid_q <= opq_query_valid_i;
      query_known_q <= in_known_q && !flush && opq_query_seq_i == in_seq_q;
    end
  end

  always_ff @(posedge clk_i) begin
    query_row_q <= in_base_q + row_t'(opq_query_v_i);
    query_seq_q <= opq_query_seq_i;
  end

  mvr_co_opaque #(
      .CFG(CFG)
  ) u_opaque (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush),
      .rows_i       (job_i.setup.bp_height),
      .set_i        (opaque_write),
      .set_row_i    (write_row),
      .set_seq_i    (ctl_q[StWrite].seq),
      .set_rays_i   (rays_opaque),
      .clear_i      (row_freed),
      .clear_row_i  (freed_row),
      .query_valid_i   (query_valid_q),
      .query_known_i   (query_known_q),
      .query_row_i     (query_row_q),
      .query_seq_i     (query_seq_q),
      .rsp_valid_o     (opq_rsp_valid_o),
      .rsp_rays_o      (opq_rsp_rays_o),
      .strip_done_o    (opq_strip_done_o),
      .strip_done_seq_o(opq_strip_done_seq_o),
      .ecc_o           (ecc_opq_o)
  );

  logic unused_inputs;
  assign unused_inputs = ^{in_meta_i, opq_query_v_i, strip_count, job_i.ring_slot,
                           load_position[ACC_ROW_W-1:RowW], end_desc.strip, end_desc.u_last};

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

`ifndef SYNTHESIS
  word_t shadow_q[RingRows][Npipe];
  acc_t alpha_shadow_q[RingRows][Groups][Npipe];
  logic [3*ACC_W-1:0] color_shadow_q[RingRows][Groups][Npipe];
  acc_t early_alpha_at[Npipe];
  logic [RayW-1:0] result_at[Npipe];
  logic [1:0] bank_uses[2];
  logic ray_poisoned_q[RingRows][Groups][Npipe];
  groups_t pass_poisoned[Npipe];
  groups_t drain_poisoned[Npipe];
  groups_t pass_fed[Npipe];

  always_comb begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      bank_uses[bank] = 2'(read_now && read_row[0] == bank[0]) +
          2'(direct && write_row[0] == bank[0]) +
          2'(retire && buf_row_q[retire_slot][0] == bank[0]) +
          2'(drain_read && drain_row[0] == bank[0] && !drain_unwritten) +
          2'(load_go && load_row[0] == bank[0]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_valid) begin
      for (int unsigned lane = 0; lane < Npipe; lane++) shadow_q[write_row][lane] <= asm_q[lane];
    end
    if (load_go) begin
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        shadow_q[load_row][lane] <= load_words[lane];
      end
    end
  end

  function automatic word_t shadow_masked(word_t shadow, groups_t fresh);
    word_t word;
    word = shadow;
    for (int unsigned group = 0; group < Groups; group++) begin
      if (fresh[group]) word[group*RayW+:RayW] = '0;
    end
    return word;
  endfunction

  // Compare a word with the last write group by group
  // A group in an uncorrectable half may also read as zero, which is how such a half is used.
  function automatic logic word_matches(word_t word, word_t shadow, groups_t fresh,
                                        groups_t poisoned);
    word_t expected;
    expected = shadow_masked(shadow, fresh);
    for (int unsigned group = 0; group < Groups; group++) begin
      if (word[group*RayW+:RayW] != expected[group*RayW+:RayW] &&
          !(poisoned[group] && word[group*RayW+:RayW] == '0))
        return 1'b0;
    end
    return 1'b1;
  endfunction

  for (genvar lane = 0; lane < Npipe; lane++) begin : g_check
    logic [Parts-1:0] part_poison[2];

    assign early_alpha_at[lane] = g_lane[lane].early_alpha[0];
    assign result_at[lane] = g_lane[lane].result;
    assign part_poison[0] = g_lane[lane].g_bank[0].part_poison;
    assign part_poison[1] = g_lane[lane].g_bank[1].part_poison;

    // Find the groups that a read took from an uncorrectable half
    always_comb begin
      for (int unsigned group = 0; group < Groups; group++) begin
        pass_poisoned[lane][group] = read_issue_q[StData-1] &&
            part_poison[ctl_q[StData].row[0]][group/(Groups/Parts)];
        drain_poisoned[lane][group] = part_poison[drain_row_q[StData][0]][group/(Groups/Parts)];
      end
    end

    // Find the rays whose pass word lost its last write to such a half
    always_comb begin
      word_t expected;
      expected = shadow_masked(shadow_q[ctl_q[StData].row][lane], merge_fresh);
      for (int unsigned group = 0; group < Groups; group++) begin
        pass_fed[lane][group] = pass_poisoned[lane][group] &&
            !(write_valid && write_row == ctl_q[StData].row) &&
            g_lane[lane].merged[group*RayW+:RayW] != expected[group*RayW+:RayW];
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        is_group[StData] && ctl_q[StData].first && !flush &&
        !(write_valid && write_row == ctl_q[StData].row) |->
        word_matches(
        g_lane[lane].merged, shadow_q[ctl_q[StData].row][lane], merge_fresh, pass_poisoned[lane]
    ))
    else $error("lane %0d: pass read of row %0d missed a write in flight", lane, ctl_q[StData].row);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_live_q[StData] && !flush && drain_fresh_q[StData] != '1 |->
        drain_word[lane] == shadow_masked(
        shadow_q[drain_row_q[StData]][lane], drain_fresh_q[StData] | drain_poisoned[lane]
    ))
    else $error("lane %0d: drained row %0d differs from its last write", lane, drain_row_q[StData]);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        is_group[StBase] && !flush &&
        !ray_poisoned_q[ctl_q[StBase].row][ctl_q[StBase].group][lane] |->
        g_lane[lane].state_alpha == ((is_group[StEarly] && ctl_q[StEarly].row == ctl_q[StBase].row &&
        ctl_q[StEarly].group == ctl_q[StBase].group) ? early_alpha_at[lane] :
        alpha_shadow_q[ctl_q[StBase].row][ctl_q[StBase].group][lane]))
    else
      $error(
          "lane %0d: alpha of ray (row %0d, group %0d) not forwarded",
          lane,
          ctl_q[StBase].row,
          ctl_q[StBase].group
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        is_group[StColor] && !flush &&
        !ray_poisoned_q[ctl_q[StColor].row][ctl_q[StColor].group][lane] |->
        g_lane[lane].color_ray ==
        color_shadow_q[ctl_q[StColor].row][ctl_q[StColor].group][lane])
    else
      $error(
          "lane %0d: colour of ray (row %0d, group %0d) not forwarded",
          lane,
          ctl_q[StColor].row,
          ctl_q[StColor].group
      );

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        is_group[StEarly] && !flush &&
        !ray_poisoned_q[ctl_q[StEarly].row][ctl_q[StEarly].group][lane] |->
        g_lane[lane].early_alpha[0] >=
        alpha_shadow_q[ctl_q[StEarly].row][ctl_q[StEarly].group][lane] &&
        g_lane[lane].early_alpha[0] <= ACC_ONE)
    else $error("lane %0d: ray alpha decreased or passed one", lane);
  end

  // Follow every ray's alpha and colour as the samples leave the blend
  // A ray whose pass word took zero from an uncorrectable half no longer follows its samples,
  // so the forwarding checks leave it out until its row drains.
  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      for (int unsigned row = 0; row < RingRows; row++) begin
        for (int unsigned group = 0; group < Groups; group++) begin
          for (int unsigned lane = 0; lane < Npipe; lane++) begin
            alpha_shadow_q[row][group][lane] <= '0;
            color_shadow_q[row][group][lane] <= '0;
            ray_poisoned_q[row][group][lane] <= 1'b0;
          end
        end
      end
    end else begin
      if (is_group[StData] && ctl_q[StData].first) begin
        for (int unsigned group = 0; group < Groups; group++) begin
          for (int unsigned lane = 0; lane < Npipe; lane++) begin
            if (pass_fed[lane][group]) ray_poisoned_q[ctl_q[StData].row][group][lane] <= 1'b1;
          end
        end
      end
      for (int unsigned lane = 0; lane < Npipe; lane++) begin
        if (is_group[StEarly]) begin
          alpha_shadow_q[ctl_q[StEarly].row][ctl_q[StEarly].group][lane] <= early_alpha_at[lane];
        end
        if (is_group[StResult]) begin
          color_shadow_q[ctl_q[StResult].row][ctl_q[StResult].group][lane] <=
              result_at[lane][0+:3*ACC_W];
        end
      end
      if (row_freed) begin
        for (int unsigned group = 0; group < Groups; group++) begin
          for (int unsigned lane = 0; lane < Npipe; lane++) begin
            alpha_shadow_q[freed_row][group][lane] <= '0;
            color_shadow_q[freed_row][group][lane] <= '0;
            ray_poisoned_q[freed_row][group][lane] <= 1'b0;
          end
        end
      end
      if (load_go) begin
        for (int unsigned group = 0; group < Groups; group++) begin
          for (int unsigned lane = 0; lane < Npipe; lane++) begin
            alpha_shadow_q[load_row][group][lane] <=
                load_words[lane][group*RayW+3*ACC_W+:ACC_W];
            color_shadow_q[load_row][group][lane] <= load_words[lane][group*RayW+:3*ACC_W];
          end
        end
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_check
    assert property (@(posedge clk_i) disable iff (!rst_ni) bank_uses[bank] <= 2'd1)
    else $error("accumulator bank %0d accessed twice in one cycle", bank);
  end

  // A ray may return no sooner than four cycles after its previous sample
  for (genvar ahead = 1; ahead < 4; ahead++) begin : g_return_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(is_group[StBase] && is_group[StBase+ahead] &&
        ctl_q[StBase+ahead].row == ctl_q[StBase].row &&
        ctl_q[StBase+ahead].group == ctl_q[StBase].group))
    else
      $error(
          "ray (row %0d, group %0d) returned after %0d cycles",
          ctl_q[StBase].row,
          ctl_q[StBase].group,
          ahead
      );
  end

  // Check that passes starting here in adjacent cycles have rows of opposite parity
  // A pass starts at its first group to arrive, so the rule covers passes whose leading
  // groups carried no sample. It keeps at most three row writes in the buffer. Without it a
  // repeated empty cycle and two starts in one bank fill a buffer of any depth.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_in && !flush && is_group[1] && ctl_q[1].first |-> ctl_q[0].row[0] != ctl_q[1].row[0])
  else
    $error(
        "pass of row %0d starts right after a pass of row %0d of the same parity",
        $sampled(
            ctl_q[0].row
        ),
        $sampled(
            ctl_q[1].row
        )
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> push_hit || buf_valid_q != '1 || retire)
  else $error("accumulator write buffer overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(buf_valid_q) <= 3)
  else
    $error(
        "%0d row writes wait in the buffer, more than the parity rule allows",
        $countones(
            $sampled(buf_valid_q)
        )
    );

  assert property (@(posedge clk_i) disable iff (!rst_ni) strip_push |-> strip_ready)
  else $error("more strips waiting to drain than the queue holds");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      strip_push && job_i.desc.supervolume |-> strip_tracked && end_desc.partial)
  else $error("supervolume strip end without its partial strip descriptor");

  assert property (@(posedge clk_i) disable iff (!rst_ni) load_go |-> fresh_q[load_row] == '1)
  else $error("partial result loaded into a row in use");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      is_group[0] && job_i.desc.supervolume |-> fresh_q[ctl_q[0].row] != '1 || flush)
  else $error("sample for row %0d before its partial result was loaded", $sampled(ctl_q[0].row));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      row_freed |-> freed_row == row_t'(free_count_q))
  else $error("drained row %0d is not the oldest allocated row", freed_row);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      skip_go |-> !row_freed && strip_head.row == row_t'(free_count_q) && drain_v_q == '0 &&
      job_i.desc.supervolume)
  else $error("strip given back out of ring order");

  row_t head_row;
  assign head_row = strip_head.row + row_t'(drain_v_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(is_group[0] && ctl_q[0].row == head_row && strip_valid))
  else $error("sample for row %0d while it waits to drain", $sampled(head_row));

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_read |-> drain_row == head_row && drain_fresh == fresh_q[head_row])
  else $error("drain read of a stale row");

  initial begin
    assert (StripW % Npipe == 0 && Groups <= 16 && RingRows == (1 << RowW))
    else $fatal(1, "unsupported strip width, lane count or ring size");
  end
`endif

endmodule
