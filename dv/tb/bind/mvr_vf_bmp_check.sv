// Bitmap lookup abort drain checks

module mvr_vf_bmp_check #(
    parameter int unsigned LATENCY = 12,
    parameter int unsigned AR_WAIT = 6,
    parameter int unsigned BOUND = 20,
    localparam int unsigned Ids = 2 ** mvr_pkg::AXI_ID_W
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          flush_i,
    input logic                          ar_valid_o,
    input logic                          ar_ready_i,
    input logic                          ar_drop_i,
    input mvr_pkg::axi_id_t              ar_id_o,
    input logic                [Ids-1:0] id_busy_o,
    input logic                          r_valid_i,
    input mvr_pkg::axi_id_t              r_id_i,
    input logic                          r_last_i,
    input logic                [    1:0] axi_errors_o,
    input mvr_pkg::ecc_event_t           ecc_o,
    input logic                          idle_o
);

  localparam int unsigned WaitW = $clog2(AR_WAIT + 2);
  localparam int unsigned FlushW = $clog2(BOUND + 2);

  // Line reads in flight and their age
  logic        [   Ids-1:0] flight_q;
  int unsigned              issued_q    [Ids];
  int unsigned              now_q;
  logic        [ WaitW-1:0] ar_age_q;
  logic        [FlushW-1:0] flush_age_q;
  logic                     flush_q;
  logic                     idle_q;
  logic                     ar_hold_q;
  logic                     slow_q;
  logic                     ar_fire;

  assign ar_fire = ar_valid_o && ar_ready_i;

  // Find a line read in flight for at least the latency
  // Only a failing bound calls it, so the drain check costs little per cycle. The state
  // comes in as arguments, because an assertion samples those but not the variables that
  // a function reads.
  function automatic logic behind(input logic [Ids-1:0] flight, input int unsigned issued[Ids],
                                  input int unsigned now);
    for (int id = 0; id < Ids; id++) begin
      if (flight[id] && now - issued[id] >= LATENCY) return 1'b1;
    end
    return 1'b0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q    <= '0;
      now_q       <= 0;
      ar_age_q    <= '0;
      flush_age_q <= '0;
      flush_q     <= 1'b0;
      idle_q      <= 1'b0;
      ar_hold_q   <= 1'b0;
      slow_q      <= 1'b0;
    end else begin
      flush_q   <= flush_i;
      idle_q    <= idle_o;
      ar_hold_q <= ar_valid_o && !ar_ready_i && !ar_drop_i;

      now_q     <= now_q + 1;

      // Follow each line read from its address to its last beat
      if (ar_fire) begin
        flight_q[ar_id_o] <= 1'b1;
        issued_q[ar_id_o] <= now_q;
      end
      if (r_valid_i && r_last_i) flight_q[r_id_i] <= 1'b0;

      if (!ar_valid_o || ar_ready_i || ar_drop_i) ar_age_q <= '0;
      else if (32'(ar_age_q) <= AR_WAIT) ar_age_q <= ar_age_q + 1'b1;
      if (!flush_i) begin
        flush_age_q <= '0;
        slow_q      <= 1'b0;
      end else begin
        if (32'(flush_age_q) <= BOUND) flush_age_q <= flush_age_q + 1'b1;
        if (32'(ar_age_q) >= AR_WAIT) slow_q <= 1'b1;
        if (r_valid_i && r_last_i && flight_q[r_id_i] && now_q - issued_q[r_id_i] >= LATENCY) begin
          slow_q <= 1'b1;
        end
      end
    end
  end

  // Report idle within the bound while the memory accepts an address within AR_WAIT cycles
  // and ends every line read within LATENCY cycles of its address, as the proof assumes
  a_drain_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_i && !idle_o && 32'(flush_age_q) >= BOUND |->
      slow_q || 32'(ar_age_q) >= AR_WAIT || behind(
      flight_q, issued_q, now_q
  ))
  else $error("bitmap lookup not idle %0d cycles into an abort with a memory in time", BOUND);

  a_stays_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) flush_q && idle_q && flush_i |-> idle_o)
  else $error("bitmap lookup left idle during an abort");

  a_idle_drained :
  assert property (@(posedge clk_i) disable iff (!rst_ni) idle_o |-> flight_q == '0 && !ar_valid_o)
  else $error("bitmap lookup idle with a line read in flight or an address waiting");

  a_no_new_ar :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      flush_q && ar_valid_o && !ar_drop_i |-> ar_hold_q)
  else $error("new bitmap address during an abort");

  // Give out every error event of a line read or a brick's reads before idle holds a cycle
  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      idle_q && idle_o |-> axi_errors_o == '0 && ecc_o.corrected == '0 &&
      ecc_o.uncorrected == '0)
  else $error("bitmap lookup event after it reported idle");

  a_beats_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (flight_q & ~id_busy_o) == '0)
  else $error("bitmap ID released with its line read in flight");

  // Count the drains and those the memory's pace let the bounds check
  int drains;
  int slow_checked;
  int longest;

  always_ff @(posedge clk_i) begin
    if (rst_ni && flush_q && !flush_i) begin
      drains++;
      if (!slow_q) slow_checked++;
    end
    if (rst_ni && flush_i && !idle_o && 32'(flush_age_q) + 1 > longest)
      longest = 32'(flush_age_q) + 1;
  end

  final begin
    if (drains != 0) begin
      $display("[%m] %0d aborts, longest drain %0d cycles, %0d checked at %0d cycles", drains,
               longest, slow_checked, BOUND);
    end
  end

endmodule

bind mvr_vf_bmp mvr_vf_bmp_check u_bmp_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (flush_i),
    .ar_valid_o  (ar_valid_o),
    .ar_ready_i  (ar_ready_i),
    .ar_drop_i   (ar_drop_i),
    .ar_id_o     (ar_id_o),
    .id_busy_o   (id_busy_o),
    .r_valid_i   (r_valid_i),
    .r_id_i      (r_id_i),
    .r_last_i    (r_last_i),
    .axi_errors_o(axi_errors_o),
    .ecc_o       (ecc_o),
    .idle_o      (idle_o)
);
