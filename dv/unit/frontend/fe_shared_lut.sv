// LUT load beside another reader on the shared manager

module fe_shared_lut (
    input logic clk_i,
    input logic rst_ni
);

  import mvr_pkg::*;

  localparam int unsigned Clients = 8;
  localparam int unsigned LutClient = 1;
  localparam int unsigned ReaderClient = 4;
  localparam int unsigned ReaderBeats = 8;
  localparam int unsigned ReaderOutstanding = 2;
  localparam int unsigned ColorEntries = 4096;
  localparam int unsigned GmEntries = 256;
  localparam int unsigned ReflEntries = 1734;

  axi_req_t lut_req;
  axi_rsp_t lut_rsp;
  axi_req_t reader_req;
  axi_req_t client_req[Clients];
  axi_rsp_t client_rsp[Clients];
  axi_req_t mgr_req;
  axi_rsp_t mgr_rsp;
  axi_req_t mem_req[1];
  axi_rsp_t mem_rsp[1];
  logic timeout;

  logic dma_valid;
  logic dma_ready;
  axi_addr_t dma_base;
  logic done_valid;
  logic done_bank;
  logic done_loaded;
  logic done_error;
  logic [31:0] done_errors;
  logic error_beat;
  ecc_event_t buffer_evt;
  logic lut_we;
  lut_kind_e lut_kind;
  logic lut_bank;
  logic [11:0] lut_index;
  logic [63:0] lut_data;
  logic lut_poison;
  logic [1:0] set_valid;
  lut_set_t [1:0] set_tag;
  logic dma_busy;

  logic reader_on;
  axi_addr_t reader_base;
  axi_addr_t reader_addr;
  int unsigned reader_outstanding;
  int unsigned reader_bursts;
  int unsigned reader_beats;
  int unsigned reader_bad;
  axi_addr_t reader_expect[$];

  // Checks
  int unsigned held_beats;
  int unsigned lut_beats;
  int unsigned interleaved;
  int unsigned buffer_uncorr;
  int unsigned buffer_corr;
  longint first_lut_beat;
  longint last_lut_beat;
  longint cycle;
  logic [63:0] color_lut[ColorEntries];
  logic [63:0] gm_lut[GmEntries];
  logic [31:0] refl_lut[ReflEntries];
  bit color_poison[ColorEntries];
  bit gm_poison[GmEntries];
  bit refl_poison[ReflEntries];

  mvr_fe_lutdma u_dma (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .req_valid_i  (dma_valid),
      .req_ready_o  (dma_ready),
      .req_base_i   (dma_base),
      .req_set_i    (lut_set_t'(5)),
      .req_reload_i (1'b1),
      .active_bank_i(1'b0),
      .abort_i      (1'b0),
      .uncorr_i     (1'b0),
      .uncorr_bank_i(1'b0),
      .done_valid_o (done_valid),
      .done_bank_o  (done_bank),
      .done_loaded_o(done_loaded),
      .done_error_o (done_error),
      .done_errors_o(done_errors),
      .error_o      (error_beat),
      .evt_o        (buffer_evt),
      .axi_req_o    (lut_req),
      .axi_rsp_i    (lut_rsp),
      .lut_we_o     (lut_we),
      .lut_kind_o   (lut_kind),
      .lut_bank_o   (lut_bank),
      .lut_index_o  (lut_index),
      .lut_data_o   (lut_data),
      .lut_poison_o (lut_poison),
      .set_valid_o  (set_valid),
      .set_tag_o    (set_tag),
      .busy_o       (dma_busy)
  );

  // Reader: bursts of eight beats, data always taken
  always_comb begin
    reader_req = '0;
    reader_req.ar.id = AXI_ID_W'(ReaderClient);
    reader_req.ar.addr = reader_addr;
    reader_req.ar.len = AXI_LEN_W'(ReaderBeats - 1);
    reader_req.ar.size = 3'd4;
    reader_req.ar.burst = AXI_BURST_INCR;
    reader_req.ar.cache = 4'b0011;
    reader_req.ar_valid = reader_on && reader_outstanding < ReaderOutstanding;
    reader_req.r_ready = 1'b1;
    reader_req.b_ready = 1'b1;
  end

  // Other clients stay silent
  always_comb begin
    for (int client = 0; client < Clients; client++) client_req[client] = '0;
    client_req[LutClient] = lut_req;
    client_req[ReaderClient] = reader_req;
  end
  assign lut_rsp = client_rsp[LutClient];

  mvr_axi_shared #(
      .NCLIENT(Clients)
  ) u_shared (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .client_req_i  (client_req),
      .client_rsp_o  (client_rsp),
      .mgr_req_o     (mgr_req),
      .mgr_rsp_i     (mgr_rsp),
      .rsp_timeout_i (32'd0),
      .timeout_o     (timeout),
      .ar_accepted_o (),
      .aw_presented_o()
  );

  // Bursts come back in the order they were asked for, so a held beat blocks the rest
  assign mem_req[0] = mgr_req;
  assign mgr_rsp = mem_rsp[0];

  fe_axi_mem #(
      .PORTS  (1),
      .LATENCY(40)
  ) u_mem (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .req_i (mem_req),
      .rsp_o (mem_rsp)
  );

  always @(posedge clk_i) cycle <= cycle + 1;

  // Reader requests and data
  always @(posedge clk_i) begin
    if (rst_ni) begin
      logic ar_fire;
      logic r_last;
      ar_fire = reader_req.ar_valid && client_rsp[ReaderClient].ar_ready;
      r_last  = client_rsp[ReaderClient].r_valid && client_rsp[ReaderClient].r.last;
      if (ar_fire) begin
        for (int beat = 0; beat < ReaderBeats; beat++)
        reader_expect.push_back(reader_addr + 16 * beat);
        reader_addr <= reader_addr + 16 * ReaderBeats;
        reader_bursts++;
      end
      reader_outstanding <= reader_outstanding + 32'(ar_fire) - 32'(r_last);
      if (client_rsp[ReaderClient].r_valid) begin
        axi_addr_t addr;
        addr = reader_expect.pop_front();
        if (client_rsp[ReaderClient].r.data !== u_mem.read_beat(addr)) reader_bad++;
        reader_beats++;
        if (first_lut_beat >= 0 && (lut_beats < LUT_IMAGE_BYTES / 16)) interleaved++;
      end
    end
  end

  // Every beat on the manager port is taken in the cycle it is shown
  always @(posedge clk_i) begin
    if (rst_ni && mgr_rsp.r_valid) begin
      if (!mgr_req.r_ready) begin
        held_beats++;
        if (held_beats <= 5)
          $error("shared LUT: beat of ID %0d held at cycle %0d", mgr_rsp.r.id, cycle);
      end
      if (mgr_rsp.r.id == AXI_ID_W'(LutClient) && mgr_req.r_ready) begin
        if (first_lut_beat < 0) first_lut_beat = cycle;
        last_lut_beat = cycle;
        lut_beats++;
      end
    end
    if (rst_ni && buffer_evt.uncorrected) buffer_uncorr++;
    if (rst_ni && buffer_evt.corrected) buffer_corr++;
  end

  // Lane copy of the loaded set
  always @(posedge clk_i) begin
    if (rst_ni && lut_we) begin
      unique case (lut_kind)
        LUT_COLOR: begin
          color_lut[lut_index] = lut_data;
          color_poison[lut_index] = lut_poison;
        end
        LUT_GM: begin
          gm_lut[lut_index] = lut_data;
          gm_poison[lut_index] = lut_poison;
        end
        default: begin
          refl_lut[lut_index] = lut_data[31:0];
          refl_poison[lut_index] = lut_poison;
        end
      endcase
    end
  end

  function automatic logic [63:0] mem_dword(axi_addr_t addr);
    return {u_mem.read_word(addr + 4), u_mem.read_word(addr)};
  endfunction

  // Entries that differ from memory, and of those the ones that are not zero
  function automatic int unsigned mismatches(axi_addr_t base, output int unsigned nonzero);
    int unsigned bad;
    bad = 0;
    nonzero = 0;
    for (int i = 0; i < ColorEntries; i++) begin
      if (color_lut[i] !== mem_dword(base + LUT_COLOR_OFFSET + 8 * i)) begin
        bad++;
        if (color_lut[i] !== '0) nonzero++;
      end
    end
    for (int i = 0; i < GmEntries; i++) begin
      if (gm_lut[i] !== mem_dword(base + LUT_GM_OFFSET + 8 * i)) begin
        bad++;
        if (gm_lut[i] !== '0) nonzero++;
      end
    end
    for (int i = 0; i < ReflEntries; i++) begin
      if (refl_lut[i] !== u_mem.read_word(base + LUT_REFL_OFFSET + 4 * i)) begin
        bad++;
        if (refl_lut[i] !== '0) nonzero++;
      end
    end
    return bad;
  endfunction

  // Poison marks against the erroring beat (none for -1): wrong marks and poisoned entries
  // that are not zero are returned, and the count of marked entries
  function automatic int unsigned poison_marks(int error_beat, output int unsigned wrong,
                                               output int unsigned nonzero);
    int unsigned marked;
    marked = 0;
    wrong = 0;
    nonzero = 0;
    for (int i = 0; i < ColorEntries; i++) begin
      if (color_poison[i] !== ((LUT_COLOR_OFFSET + 8 * i) / 16 == error_beat)) wrong++;
      if (color_poison[i]) begin
        marked++;
        if (color_lut[i] !== '0) nonzero++;
      end
    end
    for (int i = 0; i < GmEntries; i++) begin
      if (gm_poison[i] !== ((LUT_GM_OFFSET + 8 * i) / 16 == error_beat)) wrong++;
      if (gm_poison[i]) begin
        marked++;
        if (gm_lut[i] !== '0) nonzero++;
      end
    end
    for (int i = 0; i < ReflEntries; i++) begin
      if (refl_poison[i] !== ((LUT_REFL_OFFSET + 4 * i) / 16 == error_beat)) wrong++;
      if (refl_poison[i]) begin
        marked++;
        if (refl_lut[i] !== '0) nonzero++;
      end
    end
    return marked;
  endfunction

  initial begin
    dma_valid = 1'b0;
    dma_base = '0;
    reader_on = 1'b0;
    reader_addr = '0;
    reader_outstanding = 0;
    cycle = 0;
  end

  // Load one set while the reader keeps two bursts in flight; returns the errors found.
  // With flip_bits at 1 or 2, every buffer word gets that many flipped bits a third of the way
  // through the load. An error_beat of 0 or more answers SLVERR on that beat of the image.
  task automatic run(input string label, input axi_addr_t base, input int unsigned stall,
                     input int unsigned flip_bits, input int error_beat,
                     output int unsigned errors);
    longint start;
    int unsigned bad;
    int unsigned nonzero;
    int unsigned marked;
    int unsigned marks_wrong;
    int unsigned marked_nonzero;
    int unsigned expect_flips;
    errors = 0;
    expect_flips = flip_bits;
    for (int i = 0; i < LUT_IMAGE_BYTES; i += 4) u_mem.write_word(base + i, $urandom());
    u_mem.clear_errors();
    if (error_beat >= 0) u_mem.add_error(base + 16 * error_beat, base + 16 * error_beat + 16);
    u_mem.stall_percent = stall;
    held_beats = 0;
    lut_beats = 0;
    interleaved = 0;
    reader_beats = 0;
    reader_bursts = 0;
    reader_bad = 0;
    buffer_uncorr = 0;
    buffer_corr = 0;
    first_lut_beat = -1;
    reader_expect.delete();
    reader_addr = base + 40'h10_0000;
    reader_on   = 1'b1;
    $display("[%0d] %s: LUT load at %h beside a reader, %0d%% stalls", cycle, label, base, stall);
    repeat (100) @(posedge clk_i);

    dma_base = base;
    dma_valid <= 1'b1;
    @(posedge clk_i);
    while (!dma_ready) @(posedge clk_i);
    dma_valid <= 1'b0;
    start = cycle;
    while (!done_valid) begin
      @(posedge clk_i);
      if (flip_bits != 0 && lut_beats == LUT_IMAGE_BYTES / 48) begin
        $display("[%0d] %s: %0d bits flipped in every buffer word", cycle, label, flip_bits);
        for (int word = 0; word < 32; word++) begin
          u_dma.u_buffer.flip_bit(word, word % 128);
          if (flip_bits == 2) u_dma.u_buffer.flip_bit(word, 130);
        end
        flip_bits = 0;
      end
      if (cycle - start > 100_000) begin
        $error("%s: LUT load did not finish", label);
        errors++;
        break;
      end
    end
    reader_on = 1'b0;
    while (reader_outstanding != 0) @(posedge clk_i);
    repeat (5) @(posedge clk_i);

    bad = mismatches(base, nonzero);
    marked = poison_marks(error_beat, marks_wrong, marked_nonzero);
    $display("[%0d] %s: %0d LUT beats in %0d cycles, %0d reader beats interleaved, %0d held",
             cycle, label, lut_beats, last_lut_beat - first_lut_beat + 1, interleaved, held_beats);
    $display("[%0d] %s: %0d corrected and %0d uncorrectable buffer reads, %0d wrong entries",
             cycle, label, buffer_corr, buffer_uncorr, bad);
    $display("[%0d] %s: %0d entries stored poisoned", cycle, label, marked);
    if (held_beats != 0) begin
      $error("%s: %0d beats held on the shared port", label, held_beats);
      errors++;
    end
    if (interleaved < 100 || reader_bad != 0) begin
      $error("%s: %0d reader beats during the load, %0d with wrong data", label, interleaved,
             reader_bad);
      errors++;
    end

    // A corrected word leaves the set exact; an uncorrectable one or an erroring beat zeroes
    // its entries, stores them poisoned and leaves the set invalid. Only the entries of an
    // erroring beat are poisoned, and a padding beat holds none.
    if (error_beat >= 0) begin
      if (!done_loaded || !done_error || set_valid[1] !== 1'b0 || nonzero != 0 || bad > 4 ||
          marks_wrong != 0 || marked_nonzero != 0) begin
        $error("%s: loaded %b, error %b, valid %b, %0d wrong entries, %0d wrong poison marks",
               label, done_loaded, done_error, set_valid, bad, marks_wrong);
        errors++;
      end
    end else if (buffer_uncorr == 0) begin
      if (lut_beats != LUT_IMAGE_BYTES / 16 || !done_loaded || done_error || bad != 0 ||
          set_valid[1] !== 1'b1 || done_bank !== 1'b1) begin
        $error("%s: %0d beats, loaded %b, error %b, %0d wrong entries, valid %b", label, lut_beats,
               done_loaded, done_error, bad, set_valid);
        errors++;
      end
      if (marked != 0) begin
        $error("%s: %0d entries stored poisoned", label, marked);
        errors++;
      end
    end else if (!done_loaded || !done_error || set_valid[1] !== 1'b0 || nonzero != 0 ||
                 bad > 4 * buffer_uncorr || marked == 0 || marked > 4 * buffer_uncorr ||
                 marked_nonzero != 0) begin
      $error("%s: loaded %b, error %b, valid %b, %0d wrong entries of which %0d not zero, %s",
             label, done_loaded, done_error, set_valid, bad, nonzero,
             $sformatf("%0d poisoned", marked));
      errors++;
    end
    if ((expect_flips == 1 && (buffer_corr == 0 || buffer_uncorr != 0)) ||
        (expect_flips == 2 && buffer_uncorr == 0) || (expect_flips == 0 && buffer_corr +
                                                      buffer_uncorr != 0)) begin
      $error("%s: %0d corrected and %0d uncorrectable buffer reads after %0d-bit flips", label,
             buffer_corr, buffer_uncorr, expect_flips);
      errors++;
    end
    u_mem.stall_percent = 0;
    u_mem.clear_errors();
  endtask

endmodule
