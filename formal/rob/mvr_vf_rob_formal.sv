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
      .rsp_timeout_i(32'd0),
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

  // Return any number of beats with RLAST anywhere, and beats of IDs with no burst
  // The one beat excluded is a stray one on the ID of an address not yet accepted,
  // which the buffer cannot tell from the burst's own first beat.
  always_comb begin
    if (r_valid_i) assume (rst_ni && r_ready && (flight_q[r_id_i] || !id_busy[r_id_i]));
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

  assign ram_read = dut.head_read;
  assign brick_read = dut.head_read && dut.rd_last;
  assign queue_pop = dut.fifo_pop;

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
  logic              beat_q;
  logic              dropped_q;
  logic [QueueW-1:0] beat_ahead_q;
  logic [  TagW-1:0] beat_tag_q;
  logic              beat_last_q;
  logic              beat_poison_q;
  logic [DATA_W-1:0] beat_data_q;
  logic              beat_start;
  logic              beat_leave;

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
  cp_held :
  cover property (@(posedge clk_i) rst_ni && !r_ready);
  cp_short_sent :
  cover property (@(posedge clk_i) rst_ni && beat_leave && out_fire && out_poison && out_last &&
                  out_data == '0 && dut.len_err_q[out_tag]);

endmodule
