// Reorder buffer proof harness

module mvr_vf_rob_formal #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned ID_W = 1,
    parameter int unsigned MAX_OUTSTANDING = 2,
    parameter int unsigned BEATS = 2,
    parameter int unsigned DATA_W = 2,
    localparam int unsigned TagW = $clog2(DEPTH),
    localparam int unsigned BeatW = $clog2(BEATS),
    localparam int unsigned Ids = 2 ** ID_W,
    localparam int unsigned AddrW = 4,
    localparam int unsigned LiveW = TagW + 2,
    localparam int unsigned QueueW = 4,
    localparam int unsigned OutW = $clog2(MAX_OUTSTANDING + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              flush_i,
    input logic              alloc_valid_i,
    input logic [ AddrW-1:0] alloc_addr_i,
    input logic [ BeatW-1:0] alloc_len_i,
    input logic [   Ids-1:0] id_reserved_i,
    input logic              ar_grant_i,
    input logic              ar_ready_i,
    input logic              ar_drop_i,
    input logic              r_valid_i,
    input logic [  ID_W-1:0] r_id_i,
    input logic [DATA_W-1:0] r_data_i,
    input logic              r_err_i,
    input logic              r_last_i,
    input logic              out_ready_i,
    input logic              pick_i,
    input logic              pick_beat_i,
    input logic [  TagW-1:0] watch_tag_i
);

  logic [  TagW-1:0] watch_tag;
  logic [  TagW-1:0] watch_tag_q;

  logic              started_q = 1'b0;
  logic              alloc_ready;
  logic [   Ids-1:0] id_busy;
  logic [  ID_W-1:0] next_id;
  logic              ar_valid;
  logic [ AddrW-1:0] ar_addr;
  logic [  ID_W-1:0] ar_id;
  logic [ BeatW-1:0] ar_len;
  logic              r_ready;
  logic              axi_err;
  logic              out_valid;
  logic [DATA_W-1:0] out_data;
  logic              out_last;
  logic              out_poison;
  logic [  TagW-1:0] out_tag;
  logic [  OutW-1:0] outstanding;
  logic [    TagW:0] count;
  logic              idle;

  logic              ar_ready;
  logic              ar_held_q;
  logic              alloc_fire;
  logic              ar_fire;
  logic              out_fire;
  logic              out_last_fire;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Hold the watched tag, an unconstrained constant, so every tag is covered at once
  // The frontend ignores the anyconst attribute, so a free input is held instead.
  assign watch_tag = watch_tag_i;

  always_ff @(posedge clk_i) watch_tag_q <= watch_tag_i;

  always_comb begin
    if (started_q) assume (watch_tag_i == watch_tag_q);
  end

  mvr_vf_rob #(
      .DEPTH          (DEPTH),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .ID_W           (ID_W),
      .DATA_W         (DATA_W),
      .ADDR_W         (AddrW),
      .BEATS          (BEATS)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .alloc_valid_i(alloc_valid_i),
      .alloc_ready_o(alloc_ready),
      .alloc_addr_i (alloc_addr_i),
      .alloc_len_i  (alloc_len_i),
      .id_reserved_i(id_reserved_i),
      .id_busy_o    (id_busy),
      .next_id_o    (next_id),
      .ar_valid_o   (ar_valid),
      .ar_ready_i   (ar_ready),
      .ar_drop_i    (ar_drop_i),
      .ar_addr_o    (ar_addr),
      .ar_id_o      (ar_id),
      .ar_len_o     (ar_len),
      .r_ready_o    (r_ready),
      .r_valid_i    (r_valid_i),
      .r_id_i       (r_id_i),
      .r_data_i     (r_data_i),
      .r_err_i      (r_err_i),
      .r_last_i     (r_last_i),
      .out_valid_o  (out_valid),
      .out_ready_i  (out_ready_i),
      .out_data_o   (out_data),
      .out_last_o   (out_last),
      .out_poison_o (out_poison),
      .out_tag_o    (out_tag),
      .axi_err_o    (axi_err),
      .outstanding_o(outstanding),
      .count_o      (count),
      .idle_o       (idle)
  );

  assign alloc_fire = alloc_valid_i && alloc_ready;
  assign ar_ready = ar_grant_i && ar_ready_i;
  assign ar_fire = ar_valid && ar_ready;
  assign out_fire = out_valid && out_ready_i;
  assign out_last_fire = out_fire && out_last;

  // Share the port with another source, and let an abort drop an address not yet shown
  always_comb begin
    if (ar_held_q) assume (ar_grant_i);
    if (ar_drop_i) assume (flush_i && ar_valid && !ar_ready && !ar_held_q);
  end

  always_ff @(posedge clk_i) begin
    ar_held_q <= rst_ni && ar_valid && ar_grant_i && !ar_ready_i && !ar_drop_i;
  end

  // Memory: bursts accepted and beats returned per ID, past the expected last beat or not
  logic [  Ids-1:0] flight_q;
  logic [  Ids-1:0] over_of_q;
  logic [BeatW-1:0] len_of_q  [Ids];
  logic [BeatW-1:0] beat_of_q [Ids];
  logic             aborted_q;
  logic             r_stray;
  logic             r_kept;
  logic             r_wrong;

  // Return any number of beats with RLAST anywhere, and beats of IDs with no burst, the
  // ID of an address not yet accepted among them
  always_comb begin
    if (r_valid_i) assume (rst_ni && r_ready);
  end

  assign r_stray = r_valid_i && !flight_q[r_id_i];
  assign r_kept  = r_valid_i && flight_q[r_id_i] && !over_of_q[r_id_i];
  assign r_wrong = r_kept && r_last_i != (beat_of_q[r_id_i] == len_of_q[r_id_i]);

  // Hold an abort until the buffer reports idle, as the voxel fetch does
  logic flush_q;
  logic idle_q;

  always_comb begin
    if (started_q && rst_ni && flush_q && !idle_q) assume (flush_i);
  end

  always_ff @(posedge clk_i) begin
    flush_q <= rst_ni && flush_i;
    idle_q  <= idle;
    if (!rst_ni) aborted_q <= 1'b0;
    else if (flush_i) aborted_q <= 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flight_q  <= '0;
      over_of_q <= '0;
      for (int id = 0; id < Ids; id++) begin
        len_of_q[id]  <= '0;
        beat_of_q[id] <= '0;
      end
    end else begin
      if (ar_fire) begin
        flight_q[ar_id]  <= 1'b1;
        over_of_q[ar_id] <= 1'b0;
        len_of_q[ar_id]  <= ar_len;
        beat_of_q[ar_id] <= '0;
      end
      if (r_kept) beat_of_q[r_id_i] <= beat_of_q[r_id_i] + 1'b1;
      if (r_wrong && !r_last_i) over_of_q[r_id_i] <= 1'b1;
      if (r_valid_i && flight_q[r_id_i] && r_last_i) flight_q[r_id_i] <= 1'b0;
    end
  end

  // Events: every stray beat, every erroring beat up to the expected last, and every burst
  // of the wrong length, each reported once, one a cycle, one cycle late
  // At most one further event waits, while the read data is held.
  logic [2:0] owed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) owed_q <= '0;
    else owed_q <= owed_q + 3'(r_stray) + 3'(r_kept && r_err_i) + 3'(r_wrong) - 3'(axi_err);
  end

  ap_events :
  assert property (@(posedge clk_i) !rst_ni || owed_q == 3'(axi_err) + 3'(!r_ready));

  // Requests: tag, bricks not yet read out, addresses not yet issued, beats read but not taken
  logic [  TagW-1:0] tag_q;
  logic [ LiveW-1:0] live_q;
  logic [ LiveW-1:0] ar_wait_q;
  logic [QueueW-1:0] queue_q;
  logic              ram_read;
  logic              brick_read;
  logic              queue_pop;
  logic [DATA_W-1:0] read_word;

  assign ram_read   = dut.head_read;
  assign brick_read = dut.head_read && dut.rd_last;
  assign queue_pop  = dut.fifo_pop;

  // Follow each read through the RAM latency to the queue
  localparam int unsigned Latency = mvr_pkg::RAM_READ_LATENCY;
  logic [Latency-1:0] reading_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) reading_q <= '0;
    else reading_q <= {reading_q[Latency-2:0], ram_read};
  end

  // Take the word a read sees, with a write to the same row forwarded
  assign read_word = dut.ram_we && dut.ram_waddr == dut.ram_raddr ? r_data_i :
      dut.u_ram.words[dut.ram_raddr];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_q     <= '0;
      live_q    <= '0;
      ar_wait_q <= '0;
      queue_q   <= '0;
    end else begin
      if (alloc_fire) tag_q <= tag_q + 1'b1;
      live_q    <= flush_i ? '0 : live_q + LiveW'(alloc_fire) - LiveW'(brick_read);
      ar_wait_q <= ar_wait_q + LiveW'(alloc_fire) - LiveW'(ar_fire) - LiveW'(ar_drop_i);
      queue_q   <= queue_q + QueueW'(ram_read) - QueueW'(queue_pop);
    end
  end

  // Tracked brick: one request with the watched tag, picked at random
  logic              track_q;
  logic [ LiveW-1:0] ahead_q;
  logic              issued_q;
  logic [  ID_W-1:0] id_q;
  logic [ AddrW-1:0] addr_q;
  logic [ BeatW-1:0] len_q;
  logic [   BeatW:0] received_q;
  logic [   BeatW:0] read_q;
  logic              err_q;
  logic              wrong_q;
  logic              over_q;
  logic              done_q;
  logic [DATA_W-1:0] data_q      [BEATS];
  logic              track_start;
  logic              track_ar;
  logic              track_r;
  logic              track_read;

  // Addresses leave in request order, one at a time, so the tracked one is the next
  // after the allocation
  assign track_start = alloc_fire && tag_q == watch_tag && pick_i && !track_q;
  assign track_ar = track_q && !issued_q && ar_fire;
  assign track_r = track_q && issued_q && !done_q && r_valid_i && r_id_i == id_q;
  assign track_read = track_q && ram_read && ahead_q == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      track_q <= 1'b0;
    end else begin
      // Count the bricks still to be read ahead of the new request
      if (track_start) begin
        track_q    <= 1'b1;
        issued_q   <= 1'b0;
        ahead_q    <= live_q - LiveW'(brick_read);
        addr_q     <= alloc_addr_i;
        len_q      <= alloc_len_i;
        received_q <= '0;
        read_q     <= '0;
        err_q      <= 1'b0;
        wrong_q    <= 1'b0;
        over_q     <= 1'b0;
        done_q     <= 1'b0;
      end

      if (track_ar) begin
        issued_q <= 1'b1;
        id_q     <= ar_id;
      end

      // Record the beats as the memory returns them, up to the expected last
      if (track_r && !over_q) begin
        data_q[received_q[BeatW-1:0]] <= r_data_i;
        received_q <= received_q + 1'b1;
        if (r_err_i) err_q <= 1'b1;
        if (r_last_i != (received_q == {1'b0, len_q})) wrong_q <= 1'b1;
        if (!r_last_i && received_q == {1'b0, len_q}) over_q <= 1'b1;
      end
      if (track_r && r_last_i) done_q <= 1'b1;

      if (track_q && brick_read && ahead_q != '0) ahead_q <= ahead_q - 1'b1;
      if (track_read) begin
        read_q <= read_q + 1'b1;
        if (dut.rd_last) track_q <= 1'b0;
      end

      // Drop the brick on an abort
      if (flush_i) track_q <= 1'b0;
    end
  end

  // Tracked beat: one read picked at random, followed to the output
  logic                         beat_q;
  logic                         dropped_q;
  logic [           QueueW-1:0] beat_ahead_q;
  logic [             TagW-1:0] beat_tag_q;
  logic                         beat_last_q;
  logic                         beat_poison_q;
  logic [           DATA_W-1:0] beat_data_q;
  logic                         beat_blank_q;
  logic [$clog2(Latency+1)-1:0] beat_age_q;
  logic                         beat_start;
  logic                         beat_leave;

  assign beat_start = ram_read && pick_beat_i && !beat_q;
  assign beat_leave = beat_q && queue_pop && beat_ahead_q == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_q <= 1'b0;
    end else begin
      if (beat_start) begin
        beat_q        <= 1'b1;
        dropped_q     <= 1'b0;
        beat_ahead_q  <= queue_q - QueueW'(queue_pop);
        beat_tag_q    <= dut.rd_ptr_q;
        beat_last_q   <= dut.rd_last;
        beat_poison_q <= dut.err_q[dut.rd_ptr_q];
        beat_data_q   <= dut.len_err_q[dut.rd_ptr_q] ? '0 : read_word;
        beat_blank_q  <= dut.len_err_q[dut.rd_ptr_q];
        beat_age_q    <= '0;
      end else if (beat_q && 32'(beat_age_q) < Latency) begin
        beat_age_q <= beat_age_q + 1'b1;
      end
      if (beat_q && queue_pop && beat_ahead_q != '0) beat_ahead_q <= beat_ahead_q - 1'b1;
      if (beat_leave) beat_q <= 1'b0;
      if (beat_q && flush_i) dropped_q <= 1'b1;
    end
  end

  // Addresses leave in request order with their own address and length
  always_comb begin
    if (rst_ni && track_ar) begin
      ap_ar_addr : assert (ar_addr == addr_q);
      ap_ar_len : assert (ar_len == len_q);
    end
  end

  // The tracked brick is read next, whole and once its burst has ended, with its own
  // beats and error, or as a poisoned brick that reads no RAM when its length was wrong
  always_comb begin
    if (rst_ni && track_read) begin
      ap_read_entry : assert (dut.ram_raddr == {watch_tag, read_q[BeatW-1:0]});
      ap_read_done : assert (done_q);
      ap_read_filled : assert (wrong_q || received_q == {1'b0, len_q} + 1'b1);
      ap_read_wrong : assert (dut.len_err_q[watch_tag] == wrong_q);
      ap_read_ram : assert (dut.ram_re == !wrong_q);
      ap_read_data : assert (wrong_q || read_word == data_q[read_q[BeatW-1:0]]);
      ap_read_last : assert (dut.rd_last == (read_q[BeatW-1:0] == len_q));
      ap_read_error : assert (dut.err_q[watch_tag] == (err_q || wrong_q));
    end
  end

  // Follow the tracked brick through the buffer, so that induction closes
  logic [ID_W-1:0] watch_id;
  logic [TagW-ID_W-1:0] watch_hi;

  assign watch_id = watch_tag[ID_W-1:0];
  assign watch_hi = watch_tag[TagW-1:ID_W];

  ap_track_place :
  assert property (@(posedge clk_i)
      !rst_ni || !track_q || (dut.rd_ptr_q + TagW'(ahead_q) == watch_tag && ahead_q < live_q));
  ap_track_beat :
  assert property (@(posedge clk_i)
      !rst_ni || !track_q || (ahead_q == '0 ? dut.rd_beat_q == read_q[BeatW-1:0] : read_q == '0));
  ap_track_reading :
  assert property (@(posedge clk_i)
      !rst_ni || !track_q || read_q == '0 || (done_q && ahead_q == '0 && read_q <= {1'b0, len_q}));
  ap_track_len :
  assert property (@(posedge clk_i) !rst_ni || !track_q || dut.len_q[watch_tag] == len_q);
  ap_track_waiting :
  assert property (@(posedge clk_i)
      !rst_ni || !track_q || issued_q || (
      dut.ar_valid_q && dut.ar_id_q == watch_id && ar_addr == addr_q && ar_len == len_q &&
      dut.wr_ptr_q == watch_tag + 1'b1 && dut.busy_q[watch_id] && !flight_q[watch_id] &&
      dut.id_hi_q[watch_id] == watch_hi &&
      dut.beat_q[watch_id] == '0 && !dut.over_q[watch_id] && !dut.filled_q[watch_tag] &&
      !done_q && received_q == '0 && !err_q && !wrong_q && !over_q));
  ap_track_id :
  assert property (@(posedge clk_i) !rst_ni || !track_q || !issued_q || id_q == watch_id);
  ap_track_flight :
  assert property (@(posedge clk_i)
      !rst_ni || !track_q || !issued_q || done_q || (
      dut.busy_q[id_q] && flight_q[id_q] && dut.id_hi_q[id_q] == watch_hi &&
      dut.beat_q[id_q] == received_q[BeatW-1:0] && dut.over_q[id_q] == over_q &&
      !dut.filled_q[watch_tag]));
  ap_track_done :
  assert property (@(posedge clk_i)
      !rst_ni || !track_q || (done_q == dut.filled_q[watch_tag] &&
                              (!done_q || wrong_q || received_q == {1'b0, len_q} + 1'b1)));
  ap_track_received :
  assert property (@(posedge clk_i)
      !rst_ni || !track_q || (received_q <= {1'b0, len_q} + 1'b1 &&
                              (over_q || done_q || received_q <= {1'b0, len_q}) &&
                              (!over_q || (wrong_q && received_q == {1'b0, len_q} + 1'b1))));
  ap_track_error :
  assert property (@(posedge clk_i)
      !rst_ni || !track_q || (dut.err_q[watch_tag] == (err_q || wrong_q) &&
                              dut.len_err_q[watch_tag] == wrong_q));

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_word
    logic [DATA_W-1:0] stored;
    logic [DATA_W-1:0] returned;

    assign stored   = dut.u_ram.words[{watch_tag, BeatW'(beat)}];
    assign returned = data_q[beat];

    ap_track_word :
    assert property (@(posedge clk_i)
        !rst_ni || !track_q || 32'(received_q) <= beat || stored == returned);
  end

  // Keep the buffer in step with the memory and the request count
  logic [  Ids-1:0] waiting;
  logic [BeatW-1:0] waiting_length;
  logic [BeatW-1:0] head_length;

  assign waiting_length = dut.len_q[{dut.id_hi_q[dut.ar_id_q], dut.ar_id_q}];
  assign head_length = dut.len_q[dut.rd_ptr_q];

  always_comb begin
    waiting = '0;
    if (dut.ar_valid_q) waiting[dut.ar_id_q] = 1'b1;
  end

  ap_link_address :
  assert property (@(posedge clk_i) !rst_ni || !dut.ar_valid_q || waiting_length == ar_len);
  ap_link_head :
  assert property (@(posedge clk_i)
      !rst_ni || dut.rd_beat_q == '0 || (
      dut.count_q != '0 && dut.filled_q[dut.rd_ptr_q] && dut.rd_beat_q <= head_length));
  ap_link_issue :
  assert property (@(posedge clk_i) !rst_ni || ar_wait_q == LiveW'(dut.ar_valid_q));
  ap_link_tag :
  assert property (@(posedge clk_i) !rst_ni || tag_q == dut.wr_ptr_q);
  ap_link_live :
  assert property (@(posedge clk_i) !rst_ni || live_q == (flush_q ? '0 : LiveW'(dut.count_q)));
  ap_link_window :
  assert property (@(posedge clk_i) !rst_ni || TagW'(dut.count_q) == dut.wr_ptr_q - dut.rd_ptr_q);
  ap_link_count :
  assert property (@(posedge clk_i) !rst_ni || count <= (TagW + 1)'(DEPTH));
  ap_link_waiting :
  assert property (@(posedge clk_i) !rst_ni || (dut.busy_q & ~flight_q) == waiting);
  ap_link_taken :
  assert property (@(posedge clk_i) !rst_ni || (flight_q & ~dut.busy_q) == '0);
  ap_link_busy :
  assert property (@(posedge clk_i) !rst_ni || 32'(outstanding) == $countones(dut.busy_q));
  ap_link_over :
  assert property (@(posedge clk_i) !rst_ni || (dut.over_q & ~dut.busy_q) == '0);
  ap_link_poison :
  assert property (@(posedge clk_i) !rst_ni || (dut.len_err_q & ~dut.err_q) == '0);

  for (genvar id = 0; id < Ids; id++) begin : g_id
    logic [BeatW-1:0] beat;
    logic [BeatW-1:0] length;
    logic [BeatW-1:0] memory_beat;
    logic [BeatW-1:0] memory_length;
    logic [ TagW-1:0] entry;

    assign beat = dut.beat_q[id];
    assign length = dut.len_q[entry];
    assign memory_beat = beat_of_q[id];
    assign memory_length = len_of_q[id];
    assign entry = {dut.id_hi_q[id], ID_W'(id)};

    ap_link_entry :
    assert property (@(posedge clk_i)
        !rst_ni || !dut.busy_q[id] || (
        !dut.filled_q[entry] && (TagW + 1)'(TagW'(entry - dut.rd_ptr_q)) < dut.count_q));

    ap_link_burst :
    assert property (@(posedge clk_i)
        !rst_ni || !dut.busy_q[id] || (
        beat == (flight_q[id] ? memory_beat : '0) &&
        dut.over_q[id] == (flight_q[id] && over_of_q[id]) &&
        (!flight_q[id] || length == memory_length)));
  end

  // Follow the tracked beat through the RAM latency and the queue, so that induction closes
  // The beat is at stage beat_age_q of the read pipeline, and in the queue from the age
  // equal to the latency.
  localparam int unsigned OutDepth = 2 ** $clog2(Latency + 2);
  localparam int unsigned PtrW = $clog2(OutDepth);
  localparam int unsigned SlotW = DATA_W + TagW + 2;

  logic [Latency-1:0] ram_valid;
  logic [Latency-1:0] blank;
  logic [Latency-1:0] older;
  logic [TagW+1:0] side;
  logic [DATA_W-1:0] stage_word;
  logic [SlotW-1:0] slot;
  logic [31:0] in_flight;
  logic [31:0] older_in_flight;

  assign ram_valid = dut.u_ram.valid_q;
  assign blank = dut.blank_q;
  assign older = reading_q & Latency'(~((32'd2 << beat_age_q) - 32'd1));
  assign side = dut.side_q[beat_age_q];
  assign stage_word = dut.u_ram.read_q[beat_age_q];
  assign slot = dut.u_out_fifo.entries[dut.u_out_fifo.read_ptr+PtrW'(beat_ahead_q)];
  assign in_flight = $countones(reading_q);
  assign older_in_flight = $countones(older);

  ap_pipe_reads :
  assert property (@(posedge clk_i)
      !rst_ni || (reading_q == (ram_valid | blank) && (ram_valid & blank) == '0));
  ap_pipe_places :
  assert property (@(posedge clk_i)
      !rst_ni || 32'(dut.queued_q) == 32'(dut.fifo_count) + in_flight);
  ap_pipe_bound :
  assert property (@(posedge clk_i) !rst_ni || 32'(dut.queued_q) <= OutDepth);
  ap_pipe_queue :
  assert property (@(posedge clk_i) !rst_ni || queue_q == QueueW'(dut.queued_q));
  ap_pipe_fifo :
  assert property (@(posedge clk_i)
      !rst_ni || dut.u_out_fifo.write_ptr - dut.u_out_fifo.read_ptr ==
      PtrW'(dut.u_out_fifo.count));
  ap_beat_abort :
  assert property (@(posedge clk_i) !rst_ni || !beat_q || !dropped_q || (flush_q && flush_i));
  ap_beat_stage :
  assert property (@(posedge clk_i)
      !rst_ni || !beat_q || 32'(beat_age_q) == Latency || (
      reading_q[beat_age_q] && 32'(beat_ahead_q) == 32'(dut.fifo_count) + older_in_flight &&
      side == {beat_last_q, beat_poison_q, beat_tag_q} && blank[beat_age_q] == beat_blank_q &&
      (beat_blank_q ? beat_data_q == '0 : stage_word == beat_data_q)));
  ap_beat_queued :
  assert property (@(posedge clk_i)
      !rst_ni || !beat_q || 32'(beat_age_q) != Latency || (
      32'(beat_ahead_q) < 32'(dut.fifo_count) &&
      slot == {beat_data_q, beat_last_q, beat_poison_q, beat_tag_q}));
  ap_beat_poison :
  assert property (@(posedge clk_i) !rst_ni || !beat_q || !beat_blank_q || beat_poison_q);

  // A beat read leaves next after those read before it, unchanged, unless an abort drops it
  always_comb begin
    if (rst_ni && beat_leave) begin
      if (dropped_q || flush_i) begin
        ap_dropped : assert (!out_fire);
      end else begin
        ap_sent : assert (out_fire);
        ap_tag : assert (out_tag == beat_tag_q);
        ap_last : assert (out_last == beat_last_q);
        ap_poison : assert (out_poison == beat_poison_q);
        ap_data : assert (out_data == beat_data_q);
      end
    end
  end

  // Nothing is read that was not requested, and nothing leaves or is requested during an abort
  ap_requested :
  assert property (@(posedge clk_i) !rst_ni || !ram_read || live_q != '0);
  ap_abort_out :
  assert property (@(posedge clk_i) !rst_ni || !flush_i || !out_valid);
  ap_abort_alloc :
  assert property (@(posedge clk_i) !rst_ni || !flush_i || !alloc_ready);
  ap_issue_order :
  assert property (@(posedge clk_i) !rst_ni || !ar_fire || ar_wait_q != '0);
  ap_issue_single :
  assert property (@(posedge clk_i) !rst_ni || ar_wait_q <= LiveW'(1));
  ap_queue_room :
  assert property (@(posedge clk_i) !rst_ni || !dut.fifo_push || dut.fifo_ready);

  // Bursts stay within bound on distinct IDs, and every beat returned is taken
  ap_outstanding :
  assert property (@(posedge clk_i) !rst_ni || outstanding <= OutW'(MAX_OUTSTANDING));
  ap_distinct :
  assert property (@(posedge clk_i) !rst_ni || !ar_fire || !flight_q[ar_id]);
  ap_taken :
  assert property (@(posedge clk_i) !rst_ni || (flight_q & ~id_busy) == '0);
  ap_count :
  assert property (@(posedge clk_i) !rst_ni || count <= (TagW + 1)'(DEPTH));

  // Reach a full buffer, a tag wrap, a beat stored as another is read or sent, and an
  // abort with bursts out
  cp_full :
  cover property (@(posedge clk_i) rst_ni && count == (TagW + 1)'(DEPTH));
  cp_wrap :
  cover property (@(posedge clk_i)
      rst_ni && beat_leave && out_fire && out_last && out_tag == TagW'(DEPTH - 1));
  cp_store_and_read :
  cover property (@(posedge clk_i) rst_ni && dut.ram_we && dut.ram_re);
  cp_store_and_send :
  cover property (@(posedge clk_i) rst_ni && r_valid_i && out_fire);
  cp_abort_busy :
  cover property (@(posedge clk_i) rst_ni && flush_i && outstanding == OutW'(MAX_OUTSTANDING));
  cp_abort_drop :
  cover property (@(posedge clk_i) rst_ni && beat_leave && dropped_q);
  cp_after_abort :
  cover property (@(posedge clk_i) rst_ni && aborted_q && beat_leave && out_fire && out_last);

  // Reach an early and a late RLAST, a stray beat, a held beat and a short brick sent
  cp_early :
  cover property (@(posedge clk_i) rst_ni && r_wrong && r_last_i);
  cp_late :
  cover property (@(posedge clk_i) rst_ni && r_valid_i && flight_q[r_id_i] && over_of_q[r_id_i]);
  cp_stray :
  cover property (@(posedge clk_i) rst_ni && r_stray);
  cp_stray_waiting :
  cover property (@(posedge clk_i) rst_ni && r_valid_i && ar_valid && r_id_i == ar_id);
  cp_held :
  cover property (@(posedge clk_i) rst_ni && !r_ready);
  cp_short_sent :
  cover property (@(posedge clk_i) rst_ni && beat_leave && out_fire && out_poison && out_last &&
                  out_data == '0 && dut.len_err_q[out_tag]);

endmodule
