// Reorder buffer scoreboard and abort drain checks

module mvr_vf_rob_check #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned MAX_OUTSTANDING = 16,
    parameter int unsigned ID_W = 4,
    parameter int unsigned DATA_W = 128,
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned BEATS = 8,
    parameter int unsigned FAST_LATENCY = 12,
    parameter int unsigned FAST_BOUND = 20,
    parameter int unsigned LATENCY = 168,
    parameter int unsigned AR_WAIT = 6,
    parameter int unsigned BOUND = 176,
    localparam int unsigned TagW = $clog2(DEPTH),
    localparam int unsigned BeatW = $clog2(BEATS),
    localparam int unsigned Ids = 2 ** ID_W,
    localparam int unsigned CountW = TagW + 1,
    localparam int unsigned OutW = $clog2(MAX_OUTSTANDING + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  flush_i,
    input logic                  alloc_valid_i,
    input logic                  alloc_ready_o,
    input logic [    ADDR_W-1:0] alloc_addr_i,
    input logic [     BeatW-1:0] alloc_len_i,
    input logic [       Ids-1:0] id_busy_o,
    input logic                  ar_valid_o,
    input logic                  ar_ready_i,
    input logic                  ar_drop_i,
    input logic [    ADDR_W-1:0] ar_addr_o,
    input logic [      ID_W-1:0] ar_id_o,
    input logic [     BeatW-1:0] ar_len_o,
    input logic                  r_ready_o,
    input logic                  r_valid_i,
    input logic [      ID_W-1:0] r_id_i,
    input logic [    DATA_W-1:0] r_data_i,
    input logic                  r_err_i,
    input logic                  r_last_i,
    input logic                  out_valid_o,
    input logic                  out_ready_i,
    input logic [    DATA_W-1:0] out_data_o,
    input logic                  out_last_o,
    input logic                  out_poison_o,
    input logic [      TagW-1:0] out_tag_o,
    input logic                  axi_err_o,
    input logic [      OutW-1:0] outstanding_o,
    input logic [    CountW-1:0] count_o,
    input logic                  idle_o,
    input logic [      TagW-1:0] wr_ptr,
    input logic                  head_read,
    input logic                  ram_re,
    input logic [TagW+BeatW-1:0] ram_raddr,
    input logic                  rd_last,
    input logic [     DEPTH-1:0] err,
    input logic [     DEPTH-1:0] len_err
);

  localparam int unsigned WaitW = $clog2(AR_WAIT + 2);
  localparam int unsigned FlushW = $clog2(BOUND + 2);

  logic alloc_fire;
  logic ar_fire;
  logic out_fire;

  assign alloc_fire = alloc_valid_i && alloc_ready_o;
  assign ar_fire    = ar_valid_o && ar_ready_i;
  assign out_fire   = out_valid_o && out_ready_i;

  // Address waiting to be issued, at most one
  logic        [       1:0]            ar_wait_q;
  logic        [ADDR_W-1:0]            wait_addr_q;
  logic        [ BeatW-1:0]            wait_len_q;
  logic        [  TagW-1:0]            wait_tag_q;

  // Length, beats, error and wrong length of each brick
  logic        [ BeatW-1:0]            brick_len_q   [DEPTH];
  logic        [DATA_W-1:0]            brick_data_q  [DEPTH] [BEATS];
  logic        [ DEPTH-1:0]            brick_err_q;
  logic        [ DEPTH-1:0]            brick_wrong_q;
  logic        [ DEPTH-1:0]            brick_done_q;
  logic        [ DEPTH-1:0]            brick_live_q;

  // Burst in flight on each ID, with its brick and beats up to the expected last
  logic        [   Ids-1:0]            flight_q;
  logic        [   Ids-1:0]            over_of_q;
  logic        [   Ids-1:0][ TagW-1:0] tag_of_q;
  logic        [   Ids-1:0][BeatW-1:0] beat_of_q;
  int unsigned                         issued_q      [  Ids];
  int unsigned                         now_q;
  logic                                r_stray;
  logic                                r_kept;
  logic                                r_wrong;
  logic        [  TagW-1:0]            r_tag;

  assign r_tag   = tag_of_q[r_id_i];
  assign r_stray = r_valid_i && !flight_q[r_id_i];
  assign r_kept  = r_valid_i && flight_q[r_id_i] && !over_of_q[r_id_i];
  assign r_wrong = r_kept && r_last_i != (beat_of_q[r_id_i] == brick_len_q[r_tag]);

  // Read and send pointers of the bricks in request order
  logic [TagW-1:0] read_tag_q;
  logic [BeatW-1:0] read_beat_q;
  logic [TagW-1:0] send_tag_q;
  logic [BeatW-1:0] send_beat_q;

  // Stray beats, erroring beats and bursts of the wrong length not yet reported
  logic [2:0] owed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_wait_q     <= '0;
      flight_q      <= '0;
      over_of_q     <= '0;
      brick_err_q   <= '0;
      brick_wrong_q <= '0;
      brick_done_q  <= '0;
      brick_live_q  <= '0;
      read_tag_q    <= '0;
      read_beat_q   <= '0;
      send_tag_q    <= '0;
      send_beat_q   <= '0;
      owed_q        <= '0;
      now_q         <= 0;
    end else begin
      now_q  <= now_q + 1;
      owed_q <= owed_q + 3'(r_stray) + 3'(r_kept && r_err_i) + 3'(r_wrong) - 3'(axi_err_o);

      // Request a brick
      if (alloc_fire) begin
        wait_addr_q           <= alloc_addr_i;
        wait_len_q            <= alloc_len_i;
        wait_tag_q            <= wr_ptr;
        brick_len_q[wr_ptr]   <= alloc_len_i;
        brick_err_q[wr_ptr]   <= 1'b0;
        brick_wrong_q[wr_ptr] <= 1'b0;
        brick_done_q[wr_ptr]  <= 1'b0;
        brick_live_q[wr_ptr]  <= 1'b1;
      end
      ar_wait_q <= ar_wait_q + 2'(alloc_fire) - 2'(ar_fire) - 2'(ar_drop_i);

      // Issue its address
      if (ar_fire) begin
        flight_q[ar_id_o]  <= 1'b1;
        over_of_q[ar_id_o] <= 1'b0;
        tag_of_q[ar_id_o]  <= wait_tag_q;
        beat_of_q[ar_id_o] <= '0;
        issued_q[ar_id_o]  <= now_q;
      end

      // Store its beats as the memory returns them, up to the expected last
      if (r_kept) begin
        brick_data_q[r_tag][beat_of_q[r_id_i]] <= r_data_i;
        beat_of_q[r_id_i] <= beat_of_q[r_id_i] + 1'b1;
        if (r_err_i || r_wrong) brick_err_q[r_tag] <= 1'b1;
        if (r_wrong) brick_wrong_q[r_tag] <= 1'b1;
        if (r_wrong && !r_last_i) over_of_q[r_id_i] <= 1'b1;
      end
      if (r_valid_i && flight_q[r_id_i] && r_last_i) begin
        flight_q[r_id_i]    <= 1'b0;
        brick_done_q[r_tag] <= 1'b1;
      end

      // Follow the head read and the beats sent
      if (head_read) begin
        read_beat_q <= rd_last ? '0 : read_beat_q + 1'b1;
        if (rd_last) begin
          read_tag_q <= read_tag_q + 1'b1;
          brick_live_q[read_tag_q] <= 1'b0;
        end
      end
      if (out_fire) begin
        send_beat_q <= out_last_o ? '0 : send_beat_q + 1'b1;
        if (out_last_o) send_tag_q <= send_tag_q + 1'b1;
      end

      // Drop every brick on an abort, after which the buffer restarts at its write pointer
      if (flush_i) begin
        brick_live_q <= '0;
        read_tag_q   <= wr_ptr;
        read_beat_q  <= '0;
        send_tag_q   <= wr_ptr;
        send_beat_q  <= '0;
      end
    end
  end

  logic [BeatW-1:0] send_len;
  logic             send_poison;
  logic [BeatW-1:0] read_len;

  assign send_len    = brick_len_q[send_tag_q];
  assign send_poison = brick_err_q[send_tag_q] || brick_wrong_q[send_tag_q];
  assign read_len    = brick_len_q[read_tag_q];

  // Issue addresses in request order with their own address and length, one at a time
  a_ar_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_fire |-> ar_wait_q == 2'd1 && ar_addr_o == wait_addr_q && ar_len_o == wait_len_q)
  else $error("voxel address issued out of request order or with another brick's fields");

  a_issue_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_wait_q <= 2'd1)
  else $error("more than one voxel address waiting");

  a_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_fire |-> !flight_q[ar_id_o])
  else $error("voxel burst issued on an ID still in flight");

  // Read the head brick whole and once its burst has ended, with its own error flags
  a_read_entry :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_read |-> ram_raddr == {read_tag_q, read_beat_q} && brick_live_q[read_tag_q] &&
      brick_done_q[read_tag_q] && rd_last == (read_beat_q == read_len))
  else $error("reorder buffer read a brick out of order or before its burst ended");

  a_read_flags :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_read |-> ram_re == !brick_wrong_q[read_tag_q] &&
      len_err[read_tag_q] == brick_wrong_q[read_tag_q] &&
      err[read_tag_q] == (brick_err_q[read_tag_q] || brick_wrong_q[read_tag_q]))
  else $error("reorder buffer error flags differ from the beats returned");

  // Send each beat in request order with its own tag, last flag, poison and data
  // A beat poisoned by an uncorrectable RAM word may carry any data.
  a_send_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire |-> out_tag_o == send_tag_q && out_last_o == (send_beat_q == send_len))
  else $error("voxel beat sent out of request order");

  a_send_poison :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_fire && send_poison |-> out_poison_o)
  else $error("beat of an erroring or short burst sent without poison");

  a_send_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_fire && (send_poison || !out_poison_o) |->
      out_data_o == (brick_wrong_q[send_tag_q] ? '0 : brick_data_q[send_tag_q][send_beat_q]))
  else $error("voxel beat sent with data other than the memory returned");

  // Report every event once, one a cycle, one cycle late
  a_events :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_q == 3'(axi_err_o) + 3'(!r_ready_o))
  else $error("reorder buffer events differ from the beats returned");

  // Keep bursts within bound and take every beat returned
  a_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_o) <= MAX_OUTSTANDING)
  else $error("too many voxel bursts outstanding");

  a_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (flight_q & ~id_busy_o) == '0)
  else $error("ID released with its burst in flight");

  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_o) <= DEPTH)
  else $error("reorder buffer count above its depth");

  // Send nothing and take no request during an abort
  a_abort_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> !out_valid_o)
  else $error("beat sent during an abort");

  a_abort_alloc :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_i |-> !alloc_ready_o)
  else $error("brick request taken during an abort");

  // Cycles in the abort, and whether the memory kept the proofs' pace
  logic [FlushW-1:0] flush_age_q;
  logic [ WaitW-1:0] ar_age_q;
  logic              flush_q;
  logic              idle_q;
  logic              ar_hold_q;
  logic              late_q;
  logic              slow_q;

  // Find a burst in flight for at least the latency
  // Only a failing bound calls it, so the drain checks cost little per cycle. The state
  // comes in as arguments, because an assertion samples those but not the variables that
  // a function reads.
  function automatic logic behind(input logic [Ids-1:0] flight, input int unsigned issued[Ids],
                                  input int unsigned now, input int unsigned latency);
    for (int id = 0; id < Ids; id++) begin
      if (flight[id] && now - issued[id] >= latency) return 1'b1;
    end
    return 1'b0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_age_q <= '0;
      ar_age_q    <= '0;
      flush_q     <= 1'b0;
      idle_q      <= 1'b0;
      ar_hold_q   <= 1'b0;
      late_q      <= 1'b0;
      slow_q      <= 1'b0;
    end else begin
      flush_q   <= flush_i;
      idle_q    <= idle_o;
      ar_hold_q <= ar_valid_o && !ar_ready_i && !ar_drop_i;
      if (!ar_valid_o || ar_ready_i || ar_drop_i) ar_age_q <= '0;
      else if (32'(ar_age_q) <= AR_WAIT) ar_age_q <= ar_age_q + 1'b1;
      if (!flush_i) begin
        flush_age_q <= '0;
        late_q      <= 1'b0;
        slow_q      <= 1'b0;
      end else begin
        if (32'(flush_age_q) <= BOUND) flush_age_q <= flush_age_q + 1'b1;
        if (32'(ar_age_q) >= AR_WAIT) begin
          late_q <= 1'b1;
          slow_q <= 1'b1;
        end
        if (r_valid_i && r_last_i && flight_q[r_id_i]) begin
          if (now_q - issued_q[r_id_i] >= FAST_LATENCY) late_q <= 1'b1;
          if (now_q - issued_q[r_id_i] >= LATENCY) slow_q <= 1'b1;
        end
      end
    end
  end

  // Report idle within the bound while the memory accepts an address within AR_WAIT cycles
  // and ends every burst within the latency of its address, as the proofs assume
  a_drain_fast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i && !idle_o && 32'(flush_age_q) >= FAST_BOUND |->
      late_q || 32'(ar_age_q) >= AR_WAIT || behind(
      flight_q, issued_q, now_q, FAST_LATENCY
  ))
  else
    $error(
        "reorder buffer not idle %0d cycles into an abort with a %0d-cycle memory",
        FAST_BOUND,
        FAST_LATENCY
    );

  a_drain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i && !idle_o && 32'(flush_age_q) >= BOUND |->
      slow_q || 32'(ar_age_q) >= AR_WAIT || behind(
      flight_q, issued_q, now_q, LATENCY
  ))
  else
    $error(
        "reorder buffer not idle %0d cycles into an abort with a %0d-cycle memory", BOUND, LATENCY
    );

  a_stays_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_q && idle_q && flush_i |-> idle_o)
  else $error("reorder buffer left idle during an abort");

  a_idle_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> flight_q == '0 && !ar_valid_o)
  else $error("reorder buffer idle with a burst in flight or an address waiting");

  a_no_new_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_q && ar_valid_o && !ar_drop_i |-> ar_hold_q)
  else $error("new voxel address during an abort");

  // Count the drains and those the memory's pace let the bounds check
  int drains;
  int fast_checked;
  int slow_checked;
  int longest;

  always_ff @(posedge clk_i) begin
    if (rst_ni && flush_q && !flush_i) begin
      drains++;
      if (!late_q) fast_checked++;
      if (!slow_q) slow_checked++;
    end
    if (rst_ni && flush_i && !idle_o && 32'(flush_age_q) + 1 > longest)
      longest = 32'(flush_age_q) + 1;
  end

  final begin
    if (drains != 0) begin
      $display(
          "[%m] %0d aborts, longest drain %0d cycles, %0d checked at %0d cycles and %0d at %0d",
          drains, longest, fast_checked, FAST_BOUND, slow_checked, BOUND);
    end
  end

endmodule

bind mvr_vf_rob mvr_vf_rob_check #(
    .DEPTH          (DEPTH),
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .ID_W           (ID_W),
    .DATA_W         (DATA_W),
    .ADDR_W         (ADDR_W),
    .BEATS          (BEATS)
) u_rob_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .flush_i      (flush_i),
    .alloc_valid_i(alloc_valid_i),
    .alloc_ready_o(alloc_ready_o),
    .alloc_addr_i (alloc_addr_i),
    .alloc_len_i  (alloc_len_i),
    .id_busy_o    (id_busy_o),
    .ar_valid_o   (ar_valid_o),
    .ar_ready_i   (ar_ready_i),
    .ar_drop_i    (ar_drop_i),
    .ar_addr_o    (ar_addr_o),
    .ar_id_o      (ar_id_o),
    .ar_len_o     (ar_len_o),
    .r_ready_o    (r_ready_o),
    .r_valid_i    (r_valid_i),
    .r_id_i       (r_id_i),
    .r_data_i     (r_data_i),
    .r_err_i      (r_err_i),
    .r_last_i     (r_last_i),
    .out_valid_o  (out_valid_o),
    .out_ready_i  (out_ready_i),
    .out_data_o   (out_data_o),
    .out_last_o   (out_last_o),
    .out_poison_o (out_poison_o),
    .out_tag_o    (out_tag_o),
    .axi_err_o    (axi_err_o),
    .outstanding_o(outstanding_o),
    .count_o      (count_o),
    .idle_o       (idle_o),
    .wr_ptr       (wr_ptr_q),
    .head_read    (head_read),
    .ram_re       (ram_re),
    .ram_raddr    (ram_raddr),
    .rd_last      (rd_last),
    .err          (err_q),
    .len_err      (len_err_q)
);
