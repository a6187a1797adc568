// Reorder buffer abort drain harness

module mvr_vf_rob_abort_formal #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned ID_W = 4,
    parameter int unsigned MAX_OUTSTANDING = 16,
    parameter int unsigned LATENCY = 12,
    parameter int unsigned AR_WAIT = 6,
    parameter int unsigned BOUND = 20,
    localparam int unsigned BEATS = 8,
    localparam int unsigned BeatW = $clog2(BEATS),
    localparam int unsigned Ids = 2 ** ID_W,
    localparam int unsigned AgeW = $clog2(LATENCY + 1),
    localparam int unsigned WaitW = $clog2(AR_WAIT + 1),
    localparam int unsigned BoundW = $clog2(BOUND + 2)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             alloc_valid_i,
    input logic [BeatW-1:0] alloc_len_i,
    input logic [  Ids-1:0] id_reserved_i,
    input logic             ar_grant_i,
    input logic             ar_ready_i,
    input logic             ar_drop_i,
    input logic             r_valid_i,
    input logic [ ID_W-1:0] r_id_i,
    input logic             r_err_i,
    input logic             r_last_i,
    input logic             out_ready_i
);

  logic             started_q = 1'b0;
  logic             alloc_ready;
  logic [  Ids-1:0] id_busy;
  logic             ar_valid;
  logic [ ID_W-1:0] ar_id;
  logic [BeatW-1:0] ar_len;
  logic             r_ready;
  logic             idle;
  logic             ar_ready;
  logic             ar_shown;
  logic             ar_hold_q;
  logic             ar_fire;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  mvr_vf_rob #(
      .DEPTH          (DEPTH),
      .MAX_OUTSTANDING(MAX_OUTSTANDING),
      .ID_W           (ID_W),
      .DATA_W         (1),
      .ADDR_W         (4),
      .BEATS          (BEATS)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .alloc_valid_i(alloc_valid_i),
      .alloc_ready_o(alloc_ready),
      .alloc_addr_i (4'd0),
      .alloc_len_i  (alloc_len_i),
      .id_reserved_i(id_reserved_i),
      .id_busy_o    (id_busy),
      .next_id_o    (),
      .ar_valid_o   (ar_valid),
      .ar_ready_i   (ar_ready),
      .ar_drop_i    (ar_drop_i),
      .ar_addr_o    (),
      .ar_id_o      (ar_id),
      .ar_len_o     (ar_len),
      .r_ready_o    (r_ready),
      .r_valid_i    (r_valid_i),
      .r_id_i       (r_id_i),
      .r_data_i     (1'b0),
      .r_err_i      (r_err_i),
      .r_last_i     (r_last_i),
      .out_valid_o  (),
      .out_ready_i  (out_ready_i),
      .out_data_o   (),
      .out_last_o   (),
      .out_poison_o (),
      .out_tag_o    (),
      .outstanding_o(),
      .count_o      (),
      .idle_o       (idle)
  );

  assign ar_ready = ar_grant_i && ar_ready_i;
  assign ar_shown = ar_valid && ar_grant_i && !ar_drop_i;
  assign ar_fire  = ar_valid && ar_ready;

  // Memory: per ID, the burst in flight, its beats up to the expected last, whether it has
  // passed that beat, and its age
  logic [  Ids-1:0]            flight_q;
  logic [  Ids-1:0][BeatW-1:0] len_q;
  logic [  Ids-1:0][BeatW-1:0] beat_q;
  logic [  Ids-1:0]            over_q;
  logic [  Ids-1:0][ AgeW-1:0] age_q;
  logic [WaitW-1:0]            wait_q;
  logic                        r_burst;

  assign r_burst = r_valid_i && flight_q[r_id_i];

  // Return beats with RLAST anywhere and beats of IDs with no burst, the ID of an address
  // not yet accepted among them, end each burst within the latency, and take an address
  // in time during an abort
  // The frontend keeps an assumption inside a loop for one pass only, so the IDs are
  // gathered into one condition first.
  logic in_time;

  always_comb begin
    in_time = 1'b1;
    for (int id = 0; id < Ids; id++) begin
      if (flight_q[id] && 32'(age_q[id]) >= LATENCY) in_time = 1'b0;
    end
  end

  always_comb begin
    if (r_valid_i) assume (rst_ni && r_ready);
    assume (in_time);
    assume (32'(wait_q) < AR_WAIT);
  end

  // Share the port with another source, and let an abort drop an address not yet shown
  // An address that waits behind the other source when the abort comes is dropped.
  always_comb begin
    if (ar_hold_q) assume (ar_grant_i);
    if (ar_drop_i) assume (flush_i && ar_valid && !ar_ready && !ar_hold_q);
    if (flush_i && ar_valid && !ar_hold_q && !ar_grant_i) assume (ar_drop_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flight_q <= '0;
      wait_q   <= '0;
    end else begin
      wait_q <= flush_i && ar_valid && !ar_ready && !ar_drop_i ? wait_q + 1'b1 : '0;
      for (int id = 0; id < Ids; id++) begin
        if (flight_q[id] && 32'(age_q[id]) < LATENCY) age_q[id] <= age_q[id] + 1'b1;
      end
      if (ar_fire) begin
        flight_q[ar_id] <= 1'b1;
        len_q[ar_id]    <= ar_len;
        beat_q[ar_id]   <= '0;
        over_q[ar_id]   <= 1'b0;
        age_q[ar_id]    <= '0;
      end
      if (r_burst && !over_q[r_id_i]) begin
        beat_q[r_id_i] <= beat_q[r_id_i] + 1'b1;
        if (!r_last_i && beat_q[r_id_i] == len_q[r_id_i]) over_q[r_id_i] <= 1'b1;
      end
      if (r_burst && r_last_i) flight_q[r_id_i] <= 1'b0;
    end
  end

  `include "abort_checks.svh"

  // Keep the accounting in step with the memory, so that induction closes
  logic [Ids-1:0] waiting;

  assign waiting = ar_valid ? Ids'(1) << ar_id : '0;

  ap_outstanding_busy :
  assert property (@(posedge clk_i) !rst_ni || 32'(dut.outstanding_q) == $countones(dut.busy_q));
  ap_busy_split :
  assert property (@(posedge clk_i) !rst_ni || (dut.busy_q & ~flight_q) == waiting);
  ap_wait_age :
  assert property (@(posedge clk_i)
      !rst_ni || !flush_i || !ar_valid || wait_q == WaitW'(flush_age_q));
  ap_queue_split :
  assert property (@(posedge clk_i)
      !rst_ni || 32'(dut.queued_q) == 32'(dut.fifo_count) + $countones(
      dut.u_ram.valid_q
  ) + $countones(
      dut.blank_q
  ));

  // A burst is past its expected last beat only while in flight
  ap_over_flight :
  assert property (@(posedge clk_i) !rst_ni || (dut.over_q & ~flight_q) == '0);

  ap_ar_entry :
  assert property (@(posedge clk_i)
      !rst_ni || !ar_valid || (dut.beat_q[ar_id] == '0 &&
                               dut.len_q[{dut.id_hi_q[ar_id], ar_id}] == ar_len));

  for (genvar id = 0; id < Ids; id++) begin : g_burst
    ap_burst_count :
    assert property (@(posedge clk_i)
        !rst_ni || !flight_q[id] || (dut.beat_q[id] == beat_q[id] &&
                                     dut.over_q[id] == over_q[id] &&
                                     dut.len_q[{dut.id_hi_q[id], ID_W'(id)}] == len_q[id]));
  end
  ap_queue_bound :
  assert property (@(posedge clk_i) !rst_ni || 32'(dut.queued_q) <= dut.OutDepth);
  ap_queue_start :
  assert property (@(posedge clk_i) !rst_ni || dut.u_out_fifo.running || dut.queued_q == '0);
  ap_no_read :
  assert property (@(posedge clk_i)
      !rst_ni || !flush_q || (dut.u_ram.valid_q[0] == 1'b0 && dut.blank_q[0] == 1'b0));

  for (genvar id = 0; id < Ids; id++) begin : g_age
    ap_flight_age :
    assert property (@(posedge clk_i)
        !rst_ni || !flush_i || !flight_q[id] || 32'(age_q[id]) + AR_WAIT >= 32'(flush_age_q));
  end

  // Reach an abort with bursts out, and its end after the latency
  cp_abort_busy :
  cover property (@(posedge clk_i) rst_ni && flush_i && !flush_q && $countones(flight_q) > 1);
  cp_late_idle :
  cover property (@(posedge clk_i) rst_ni && flush_i && idle && 32'(flush_age_q) > LATENCY);

  // Reach a stray beat on the waiting address's ID and a burst of the wrong length in an abort
  cp_stray_waiting :
  cover property (@(posedge clk_i) rst_ni && flush_i && r_valid_i && ar_valid && r_id_i == ar_id);
  cp_wrong_length :
  cover property (@(posedge clk_i) rst_ni && flush_i && dut.len_err);

endmodule
