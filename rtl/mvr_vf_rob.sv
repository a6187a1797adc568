// Voxel reorder buffer

module mvr_vf_rob #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    parameter int unsigned DEPTH = CFG.rob_depth,
    parameter int unsigned MAX_OUTSTANDING = CFG.vox_outstanding,
    parameter int unsigned ID_W = mvr_pkg::AXI_ID_W,
    parameter int unsigned DATA_W = mvr_pkg::AXI_DATA_W,
    parameter int unsigned ADDR_W = mvr_pkg::AXI_ADDR_W,
    parameter int unsigned BEATS = 8,
    parameter mvr_pkg::array_id_e ARRAY_ID = mvr_pkg::ARR_ROB,
    parameter logic [3:0] ECC_INDEX_TAG = 4'd0,
    localparam int unsigned TAG_W = $clog2(DEPTH),
    localparam int unsigned BEAT_W = $clog2(BEATS),
    localparam int unsigned IDS = 2 ** ID_W,
    localparam int unsigned HI_W = TAG_W - ID_W,
    localparam int unsigned COUNT_W = TAG_W + 1,
    localparam int unsigned OUT_COUNT_W = $clog2(MAX_OUTSTANDING + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    // Allocation in request order
    input  logic                                  alloc_valid_i,
    output logic                                  alloc_ready_o,
    input  logic                [     ADDR_W-1:0] alloc_addr_i,
    input  logic                [     BEAT_W-1:0] alloc_len_i,
    input  logic                [        IDS-1:0] id_reserved_i,
    output logic                [        IDS-1:0] id_busy_o,
    output logic                [       ID_W-1:0] next_id_o,
    // Read address
    output logic                                  ar_valid_o,
    input  logic                                  ar_ready_i,
    input  logic                                  ar_drop_i,
    output logic                [     ADDR_W-1:0] ar_addr_o,
    output logic                [       ID_W-1:0] ar_id_o,
    output logic                [     BEAT_W-1:0] ar_len_o,
    // Read data, already steered to this buffer
    output logic                                  r_ready_o,
    input  logic                                  r_valid_i,
    input  logic                [       ID_W-1:0] r_id_i,
    input  logic                [     DATA_W-1:0] r_data_i,
    input  logic                                  r_err_i,
    input  logic                                  r_last_i,
    // Beats in request order
    output logic                                  out_valid_o,
    input  logic                                  out_ready_i,
    output logic                [     DATA_W-1:0] out_data_o,
    output logic                                  out_last_o,
    output logic                                  out_poison_o,
    output logic                [      TAG_W-1:0] out_tag_o,
    // Status and events
    output logic                                  axi_err_o,
    output logic                [           31:0] axi_err_index_o,
    output logic                                  axi_stray_o,
    output mvr_pkg::ecc_event_t                   ecc_event_o,
    output logic                [OUT_COUNT_W-1:0] outstanding_o,
    output logic                [    COUNT_W-1:0] count_o,
    output logic                                  idle_o
);

  localparam int unsigned RamDepth = DEPTH * BEATS;
  localparam int unsigned RamAddrW = TAG_W + BEAT_W;
  localparam int unsigned Latency = mvr_pkg::RAM_READ_LATENCY;

  // Size the output queue for a read every cycle
  // A read holds its place from the read until its beat leaves, Latency + 2 cycles. The
  // queue is rounded up to a power of two, so its read pointer never passes the end.
  localparam int unsigned OutDepth = 2 ** $clog2(Latency + 2);
  localparam int unsigned QueuedW = $clog2(OutDepth + 1);

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic              last;
    logic              poison;
    logic [TAG_W-1:0]  tag;
  } beat_t;

  typedef struct packed {
    logic             last;
    logic             err;
    logic [TAG_W-1:0] tag;
  } read_side_t;

  // Entry state
  logic       [      DEPTH-1:0] filled_q;
  logic       [      DEPTH-1:0] err_q;
  logic       [      DEPTH-1:0] len_err_q;
  logic       [     BEAT_W-1:0] len_q           [  DEPTH];
  logic       [      TAG_W-1:0] wr_ptr_q;
  logic       [      TAG_W-1:0] rd_ptr_q;
  logic       [     BEAT_W-1:0] rd_beat_q;
  logic       [    COUNT_W-1:0] count_q;

  // Per-ID state
  logic       [        IDS-1:0] busy_q;
  logic       [       HI_W-1:0] id_hi_q         [    IDS];
  logic       [     BEAT_W-1:0] beat_q          [    IDS];
  logic       [        IDS-1:0] over_q;
  logic       [           31:0] burst_index_q   [    IDS];
  logic       [           31:0] beat_index_q    [    IDS];
  logic       [OUT_COUNT_W-1:0] outstanding_q;

  // Read address register
  logic                         ar_valid_q;
  logic       [     ADDR_W-1:0] ar_addr_q;
  logic       [       ID_W-1:0] ar_id_q;
  logic       [     BEAT_W-1:0] ar_len_q;

  // Read pipeline
  logic       [    QueuedW-1:0] queued_q;
  read_side_t                   side_q          [Latency];
  logic       [    Latency-1:0] blank_q;
  logic                         head_read;
  logic                         ram_re;
  logic       [   RamAddrW-1:0] ram_raddr;
  logic                         ram_rvalid;
  logic       [     DATA_W-1:0] ram_rdata;
  logic                         ram_rpoison;
  logic                         ram_corr;
  logic                         ram_uncorr;
  logic       [   RamAddrW-1:0] ram_ecc_addr;
  logic                         ram_we;
  logic       [   RamAddrW-1:0] ram_waddr;

  logic                         alloc_fire;
  logic       [       ID_W-1:0] wr_id;
  logic                         r_early;
  logic                         r_take;
  logic       [      TAG_W-1:0] r_entry;
  logic                         r_done;
  logic                         r_expected_last;
  logic                         r_keep;
  logic                         r_stray;
  logic                         beat_err;
  logic                         len_err;
  logic                         rd_last;
  logic                         fifo_push;
  logic                         fifo_ready;
  logic                         fifo_valid;
  logic                         fifo_pop;
  beat_t                        fifo_in;
  beat_t                        fifo_out;
  logic       [    QueuedW-1:0] fifo_count;
  logic                         axi_err_q;
  logic       [           31:0] axi_err_index_q;
  logic                         err_held_q;
  logic                         stray_q;
  logic       [           31:0] held_index_q;
  logic                         drained;

  // Allocate the next entry and its ID
  assign wr_id = wr_ptr_q[ID_W-1:0];
  assign next_id_o = wr_id;
  assign id_busy_o = busy_q;
  assign alloc_ready_o = !flush_i && count_q != COUNT_W'(DEPTH) && !busy_q[wr_id] &&
      !id_reserved_i[wr_id] && outstanding_q != OUT_COUNT_W'(MAX_OUTSTANDING) &&
      (!ar_valid_q || ar_ready_i);
  assign alloc_fire = alloc_valid_i && alloc_ready_o;

  // Steer a response beat to its entry
  // A beat on the ID of the waiting address comes before its address was accepted, which
  // AXI forbids, so it is dropped as a stray beat rather than taken as the burst's first.
  assign r_early = ar_valid_q && r_id_i == ar_id_q;
  assign r_take = r_valid_i && busy_q[r_id_i] && !r_early;
  assign r_stray = r_valid_i && !r_take;
  assign r_entry = {id_hi_q[r_id_i], r_id_i};
  assign r_done = r_take && r_last_i;
  assign r_expected_last = beat_q[r_id_i] == len_q[r_entry];
  assign r_keep = r_take && !over_q[r_id_i];
  assign ram_we = r_keep;
  assign ram_waddr = {r_entry, beat_q[r_id_i]};

  // Flag a burst whose RLAST comes early, or is missing on the expected last beat
  assign len_err = r_keep && r_last_i != r_expected_last;
  assign beat_err = r_keep && r_err_i;

  // Hold the read data for one cycle after a beat with two events, so the second is sent
  assign r_ready_o = !err_held_q;

  // Read the head entry beat by beat
  // A burst of the wrong length is sent as zero beats without reading the RAM, because
  // the rows of its missing beats hold stale words that could raise false ECC events.
  assign head_read = !flush_i && count_q != '0 && filled_q[rd_ptr_q] &&
      queued_q != QueuedW'(OutDepth);
  assign ram_re = head_read && !len_err_q[rd_ptr_q];
  assign ram_raddr = {rd_ptr_q, rd_beat_q};
  assign rd_last = rd_beat_q == len_q[rd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      filled_q <= '0;
      err_q <= '0;
      len_err_q <= '0;
      over_q <= '0;
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      rd_beat_q <= '0;
      count_q <= '0;
      busy_q <= '0;
      outstanding_q <= '0;
      for (int unsigned entry = 0; entry < DEPTH; entry++) len_q[entry] <= '0;
      for (int unsigned id = 0; id < IDS; id++) begin
        id_hi_q[id] <= '0;
        beat_q[id]  <= '0;
      end
    end else begin
      // Allocate
      if (alloc_fire) begin
        filled_q[wr_ptr_q] <= 1'b0;
        err_q[wr_ptr_q] <= 1'b0;
        len_err_q[wr_ptr_q] <= 1'b0;
        len_q[wr_ptr_q] <= alloc_len_i;
        wr_ptr_q <= wr_ptr_q + 1'b1;
        busy_q[wr_id] <= 1'b1;
        id_hi_q[wr_id] <= wr_ptr_q[TAG_W-1:ID_W];
        beat_q[wr_id] <= '0;
      end

      // Collect response beats and drop those past the expected last
      if (r_keep) beat_q[r_id_i] <= beat_q[r_id_i] + 1'b1;
      if (beat_err || len_err) err_q[r_entry] <= 1'b1;
      if (len_err) len_err_q[r_entry] <= 1'b1;
      if (len_err && !r_last_i) over_q[r_id_i] <= 1'b1;
      if (r_done) begin
        filled_q[r_entry] <= 1'b1;
        busy_q[r_id_i] <= 1'b0;
        over_q[r_id_i] <= 1'b0;
      end

      // Free the ID of an address that an abort dropped before it was issued
      if (ar_drop_i) busy_q[ar_id_q] <= 1'b0;

      // Release the head after its last beat is read
      if (head_read) begin
        if (rd_last) begin
          rd_beat_q <= '0;
          rd_ptr_q  <= rd_ptr_q + 1'b1;
        end else begin
          rd_beat_q <= rd_beat_q + 1'b1;
        end
      end

      // Count entries and bursts
      if (alloc_fire && !(head_read && rd_last)) count_q <= count_q + 1'b1;
      else if (!alloc_fire && head_read && rd_last) count_q <= count_q - 1'b1;
      outstanding_q <= outstanding_q + OUT_COUNT_W'(alloc_fire) - OUT_COUNT_W'(r_done) -
          OUT_COUNT_W'(ar_drop_i);

      // Empty the buffer once an abort has no burst left
      if (drained) begin
        count_q   <= '0;
        rd_ptr_q  <= wr_ptr_q;
        rd_beat_q <= '0;
        filled_q  <= '0;
      end
    end
  end

  assign drained = flush_i && outstanding_q == '0 && !ar_valid_q;

  // Issue the read address
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (alloc_fire) begin
      ar_valid_q <= 1'b1;
    end else if (ar_ready_i || ar_drop_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      ar_addr_q <= alloc_addr_i;
      ar_id_q <= wr_id;
      ar_len_q <= alloc_len_i;
      burst_index_q[wr_id] <= 32'(alloc_addr_i >> 4);
    end

    // Count each ID's beat address in its own register
    // The response ID then only selects an error index, with no adder behind the input.
    for (int unsigned id = 0; id < IDS; id++) begin
      if (alloc_fire && wr_id == ID_W'(id)) beat_index_q[id] <= 32'(alloc_addr_i >> 4);
      else if (r_keep && r_id_i == ID_W'(id)) beat_index_q[id] <= beat_index_q[id] + 32'd1;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_addr_o  = ar_addr_q;
  assign ar_id_o    = ar_id_q;
  assign ar_len_o   = ar_len_q;

  // Store beats
  mvr_ram_dp #(
      .DEPTH   (RamDepth),
      .DATA_W  (DATA_W),
      .ARRAY_ID(ARRAY_ID)
  ) u_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .we_i        (ram_we),
      .waddr_i     (ram_waddr),
      .wdata_i     (r_data_i),
      .re_i        (ram_re),
      .raddr_i     (ram_raddr),
      .rvalid_o    (ram_rvalid),
      .rdata_o     (ram_rdata),
      .rpoison_o   (ram_rpoison),
      .ecc_corr_o  (ram_corr),
      .ecc_uncorr_o(ram_uncorr),
      .ecc_addr_o  (ram_ecc_addr)
  );

  // Carry beat flags beside the read
  always_ff @(posedge clk_i) begin
    side_q[0] <= '{last: rd_last, err: err_q[rd_ptr_q], tag: rd_ptr_q};
    for (int unsigned stage = 1; stage < Latency; stage++) side_q[stage] <= side_q[stage-1];
  end

  // Time the zero beats like reads
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) blank_q <= '0;
    else begin
      blank_q[0] <= head_read && len_err_q[rd_ptr_q];
      for (int unsigned stage = 1; stage < Latency; stage++) blank_q[stage] <= blank_q[stage-1];
    end
  end

  // Queue read beats
  assign fifo_push = ram_rvalid || blank_q[Latency-1];
  assign fifo_in = '{
          data: blank_q[Latency-1] ? '0 : ram_rdata,
          last: side_q[Latency-1].last,
          poison: side_q[Latency-1].err || ram_rpoison || blank_q[Latency-1],
          tag: side_q[Latency-1].tag
      };
  assign fifo_pop = fifo_valid && (out_ready_i || flush_i);

  mvr_fifo #(
      .T    (beat_t),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(fifo_push),
      .push_ready_o(fifo_ready),
      .push_data_i (fifo_in),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (fifo_pop),
      .pop_data_o  (fifo_out),
      .count_o     (fifo_count)
  );

  // Count beats that hold a place in the queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else if (head_read && !fifo_pop) begin
      queued_q <= queued_q + 1'b1;
    end else if (!head_read && fifo_pop) begin
      queued_q <= queued_q - 1'b1;
    end
  end

  assign out_valid_o  = fifo_valid && !flush_i;
  assign out_data_o   = fifo_out.data;
  assign out_last_o   = fifo_out.last;
  assign out_poison_o = fifo_out.poison;
  assign out_tag_o    = fifo_out.tag;

  // Report erroring beats, bursts of the wrong length and beats of IDs not in flight
  // An erroring beat that also ends or overruns its burst has two events. The burst's
  // event is held for a cycle, in which r_ready_o is low.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_err_q       <= 1'b0;
      axi_err_index_q <= '0;
      err_held_q      <= 1'b0;
      held_index_q    <= '0;
      stray_q         <= 1'b0;
    end else if (err_held_q) begin
      axi_err_q       <= 1'b1;
      axi_err_index_q <= held_index_q;
      err_held_q      <= 1'b0;
      stray_q         <= 1'b0;
    end else begin
      axi_err_q    <= beat_err || len_err || r_stray;
      stray_q      <= r_stray;
      err_held_q   <= beat_err && len_err;
      held_index_q <= burst_index_q[r_id_i];
      if (beat_err) axi_err_index_q <= beat_index_q[r_id_i];
      else if (len_err) axi_err_index_q <= burst_index_q[r_id_i];
      else axi_err_index_q <= '0;
    end
  end

  assign axi_err_o = axi_err_q;
  assign axi_err_index_o = axi_err_index_q;
  assign axi_stray_o = stray_q;

  assign ecc_event_o = '{
          corrected: mvr_pkg::ecc_count_t'(ram_corr),
          uncorrected: mvr_pkg::ecc_count_t'(ram_uncorr),
          array_id: ARRAY_ID,
          index: 32'({ECC_INDEX_TAG, ram_ecc_addr})
      };

  assign outstanding_o = outstanding_q;
  assign count_o = count_q;
  assign idle_o = count_q == '0 && outstanding_q == '0 && !ar_valid_q && queued_q == '0 &&
      !err_held_q;

`ifndef SYNTHESIS
  // Shadow delivery counter for the ordering checks
  logic [TAG_W-1:0] expect_tag_q;
  logic             out_last_fire;

  assign out_last_fire = out_valid_o && out_ready_i && out_last_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_tag_q <= '0;
    end else if (drained) begin
      expect_tag_q <= wr_ptr_q;
    end else if (out_last_fire) begin
      expect_tag_q <= expect_tag_q + 1'b1;
    end
  end

  initial begin
    assert (TAG_W > ID_W)
    else $fatal(1, "DEPTH must exceed the number of IDs");
    assert (MAX_OUTSTANDING <= IDS)
    else $fatal(1, "more outstanding bursts than IDs");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) out_last_fire |-> out_tag_o == expect_tag_q)
  else $error("brick delivered out of order or twice");

  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= COUNT_W'(DEPTH))
  else $error("more entries than the buffer holds");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      outstanding_q <= OUT_COUNT_W'(MAX_OUTSTANDING))
  else $error("too many bursts outstanding");

  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(busy_q) == outstanding_q)
  else $error("IDs in flight do not match the outstanding bursts");

  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_fire |-> !busy_q[wr_id])
  else $error("ID reused while in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> r_ready_o)
  else $error("response beat taken while held");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_take && !over_q[r_id_i] |-> beat_q[r_id_i] <= len_q[r_entry])
  else $error("beat stored past the requested length");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (over_q & ~busy_q) == '0)
  else $error("burst overrun for an ID not in flight");

  assert property (@(posedge clk_i) disable iff (!rst_ni) (len_err_q & ~err_q) == '0)
  else $error("burst of the wrong length not poisoned");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count <= queued_q)
  else $error("queue holds beats that were never read");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_push |-> fifo_ready)
  else $error("read beat without room in the queue");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i && !ar_drop_i |=> ar_valid_o && $stable(
      {ar_addr_o, ar_id_o, ar_len_o}
  ))
  else $error("read address changed before acceptance");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_drop_i |-> flush_i && !ar_ready_i)
  else $error("read address dropped outside an abort");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      {out_data_o, out_last_o, out_tag_o}
  ))
  else $error("output beat changed before acceptance");

  // Entry and read bookkeeping, also the reorder-buffer proof's invariants
  logic [Latency-1:0] reading_q;
  int unsigned reads_in_flight;

  assign reads_in_flight = $countones(reading_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reading_q <= '0;
    else reading_q <= {reading_q[Latency-2:0], head_read};
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) TAG_W'(count_q) == wr_ptr_q - rd_ptr_q)
  else $error("entry count differs from the pointers");

  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_beat_q != '0 |->
                   count_q != '0 && filled_q[rd_ptr_q] && rd_beat_q <= len_q[rd_ptr_q])
  else $error("head read before its burst ended or past its length");

  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_q |->
                   busy_q[ar_id_q] && beat_q[ar_id_q] == '0 && !over_q[ar_id_q] &&
                   len_q[{id_hi_q[ar_id_q], ar_id_q}] == ar_len_q)
  else $error("waiting address out of step with its entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_push == reading_q[Latency-1] &&
                   32'(queued_q) == 32'(fifo_count) + reads_in_flight && 32'(queued_q) <= OutDepth)
  else $error("read beat lost or invented on its way to the queue");

  for (genvar id = 0; id < IDS; id++) begin : g_id_check
    logic [TAG_W-1:0] entry;

    assign entry = {id_hi_q[id], ID_W'(id)};

    assert property (@(posedge clk_i) disable iff (!rst_ni) busy_q[id] |->
                     !filled_q[entry] && COUNT_W'(TAG_W'(entry - rd_ptr_q)) < count_q)
    else $error("ID in flight for an entry outside the buffer");
  end
`endif

endmodule
