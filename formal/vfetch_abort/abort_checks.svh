// Abort drain checks shared by the unit harnesses

  // Abort: held until the unit is idle, as the voxel fetch holds it
  logic              flush_q;
  logic              idle_q;
  logic [BoundW-1:0] flush_age_q;

  always_comb begin
    if (started_q && rst_ni && flush_q && !idle_q) assume (flush_i);
  end

  always_ff @(posedge clk_i) begin
    flush_q   <= rst_ni && flush_i;
    idle_q    <= idle;
    ar_hold_q <= rst_ni && ar_shown && !ar_ready_i;
    if (!rst_ni || !flush_i) flush_age_q <= '0;
    else if (32'(flush_age_q) <= BOUND) flush_age_q <= flush_age_q + 1'b1;
  end

  // Report idle within the bound and stay idle, with every read drained and no new address
  ap_bound :
  assert property (@(posedge clk_i) !rst_ni || !flush_i || idle || 32'(flush_age_q) < BOUND);
  ap_stays_idle :
  assert property (@(posedge clk_i) !rst_ni || !flush_q || !idle_q || !flush_i || idle);
  ap_idle_drained :
  assert property (@(posedge clk_i) !rst_ni || !idle || (flight_q == '0 && !ar_valid));
  ap_no_new_ar :
  assert property (@(posedge clk_i) !rst_ni || !flush_q || !ar_shown || ar_hold_q);
  ap_beats_taken :
  assert property (@(posedge clk_i) !rst_ni || (flight_q & ~id_busy) == '0);
