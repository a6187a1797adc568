// Voxel fetch abort drain checks

module mvr_vfetch_check #(
    parameter int unsigned FAST_LATENCY = 12,
    parameter int unsigned FAST_BOUND = 65,
    parameter int unsigned LATENCY = 168,
    parameter int unsigned BOUND = 177,
    parameter int unsigned AR_WAIT = 3,
    localparam int unsigned Ports = 2,
    localparam int unsigned Ids = 2 ** mvr_pkg::AXI_ID_W
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input mvr_pkg::axi_req_t       vox0_req_o,
    input mvr_pkg::axi_rsp_t       vox0_rsp_i,
    input mvr_pkg::axi_req_t       vox1_req_o,
    input mvr_pkg::axi_rsp_t       vox1_rsp_i,
    input logic                    abort_i,
    input logic                    abort_done_o,
    input logic                    flush,
    input logic                    aborting,
    input logic              [2:0] unit_ar,
    input logic              [2:0] unit_ar_ready
);

  localparam int unsigned WaitW = $clog2(AR_WAIT + 2);
  localparam int unsigned AbortW = $clog2(BOUND + 2);

  mvr_pkg::axi_req_t [Ports-1:0] req;
  mvr_pkg::axi_rsp_t [Ports-1:0] rsp;

  assign req = {vox1_req_o, vox0_req_o};
  assign rsp = {vox1_rsp_i, vox0_rsp_i};

  // Bursts in flight on each port and their age, and the address wait during the abort
  logic        [Ports-1:0][  Ids-1:0]       flight_q;
  logic        [Ports-1:0][  Ids-1:0][31:0] issued_q;
  int unsigned                              now_q;
  logic        [Ports-1:0][WaitW-1:0]       wait_q;
  logic        [Ports-1:0]                  r_last;
  logic                                     waited;

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign r_last[port] = rsp[port].r_valid && req[port].r_ready && rsp[port].r.last &&
        flight_q[port][rsp[port].r.id];
  end

  assign waited = 32'(wait_q[0]) >= AR_WAIT || 32'(wait_q[1]) >= AR_WAIT;

  // Find a burst in flight for at least the latency
  // Only a failing bound calls it, so the abort checks cost little per cycle. The state
  // comes in as arguments, because an assertion samples those but not the variables that
  // a function reads.
  function automatic logic behind(input logic [Ports-1:0][Ids-1:0] flight,
                                  input logic [Ports-1:0][Ids-1:0][31:0] issued,
                                  input int unsigned now, input int unsigned latency);
    for (int port = 0; port < Ports; port++) begin
      for (int id = 0; id < Ids; id++) begin
        if (flight[port][id] && now - issued[port][id] >= latency) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Find a burst that ended at least the latency after its address
  function automatic logic ended_behind(input int unsigned latency);
    for (int port = 0; port < Ports; port++) begin
      if (r_last[port] && now_q - issued_q[port][rsp[port].r.id] >= latency) return 1'b1;
    end
    return 1'b0;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      wait_q   <= '0;
      now_q    <= 0;
    end else begin
      now_q <= now_q + 1;
      for (int port = 0; port < Ports; port++) begin
        if (req[port].ar_valid && rsp[port].ar_ready) begin
          flight_q[port][req[port].ar.id] <= 1'b1;
          issued_q[port][req[port].ar.id] <= now_q;
        end
        if (rsp[port].r_valid && req[port].r_ready && rsp[port].r.last) begin
          flight_q[port][rsp[port].r.id] <= 1'b0;
        end
        if (flush && req[port].ar_valid && !rsp[port].ar_ready) begin
          if (32'(wait_q[port]) <= AR_WAIT) wait_q[port] <= wait_q[port] + 1'b1;
        end else begin
          wait_q[port] <= '0;
        end
      end
    end
  end

  // Abort from the pulse to its done, and whether the memory kept the proofs' pace
  logic              asked_q;
  logic [AbortW-1:0] abort_age_q;
  logic              late_q;
  logic              slow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      asked_q     <= 1'b0;
      abort_age_q <= AbortW'(1);
      late_q      <= 1'b0;
      slow_q      <= 1'b0;
    end else begin
      if (abort_done_o || !asked_q) asked_q <= abort_i;
      if (!aborting) begin
        abort_age_q <= AbortW'(1);
        late_q      <= 1'b0;
        slow_q      <= 1'b0;
      end else begin
        if (32'(abort_age_q) <= BOUND) abort_age_q <= abort_age_q + 1'b1;
        if (waited || (r_last != '0 && ended_behind(FAST_LATENCY))) late_q <= 1'b1;
        if (waited || (r_last != '0 && ended_behind(LATENCY))) slow_q <= 1'b1;
      end
    end
  end

  // Report the abort done within the bound while the memory accepts an address within
  // AR_WAIT cycles and ends every burst within the latency of its address, as the proofs
  // assume
  a_abort_fast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aborting && 32'(abort_age_q) >= FAST_BOUND |-> late_q || waited || behind(
      flight_q, issued_q, now_q, FAST_LATENCY
  ))
  else
    $error(
        "voxel fetch abort not done within %0d cycles with a %0d-cycle memory",
        FAST_BOUND,
        FAST_LATENCY
    );

  a_abort_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aborting && 32'(abort_age_q) >= BOUND |-> slow_q || waited || behind(
      flight_q, issued_q, now_q, LATENCY
  ))
  else
    $error("voxel fetch abort not done within %0d cycles with a %0d-cycle memory", BOUND, LATENCY);

  a_done_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_done_o |-> asked_q)
  else $error("voxel fetch abort done without an abort");

  // Address wait of each unit during an abort, at most twice the port's because port 0
  // serves two units in turn
  logic [2:0][WaitW:0] unit_wait_q;
  logic                waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_wait_q <= '0;
      waited_q    <= 1'b0;
    end else begin
      waited_q <= flush && (waited_q || waited);
      for (int unit = 0; unit < 3; unit++) begin
        if (flush && unit_ar[unit] && !unit_ar_ready[unit]) begin
          if (32'(unit_wait_q[unit]) < 2 * AR_WAIT) unit_wait_q[unit] <= unit_wait_q[unit] + 1'b1;
        end else begin
          unit_wait_q[unit] <= '0;
        end
      end
    end
  end

  for (genvar unit = 0; unit < 3; unit++) begin : g_unit
    a_unit_wait :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(unit_wait_q[unit]) >= 2 * AR_WAIT |-> waited_q || waited)
    else
      $error(
          "voxel fetch unit %0d waits %0d cycles for its port during an abort", unit, 2 * AR_WAIT
      );
  end

  // Count the aborts and those the memory's pace let the bounds check
  logic aborting_q;
  int   aborts;
  int   fast_checked;
  int   slow_checked;
  int   longest;

  always_ff @(posedge clk_i) begin
    aborting_q <= rst_ni && aborting;
    if (rst_ni && aborting_q && !aborting) begin
      aborts++;
      if (!late_q) fast_checked++;
      if (!slow_q) slow_checked++;
    end
    if (rst_ni && aborting && 32'(abort_age_q) > longest) longest = 32'(abort_age_q);
  end

  final begin
    if (aborts != 0) begin
      $display("[%m] %0d aborts, longest %0d cycles, %0d checked at %0d cycles and %0d at %0d",
               aborts, longest, fast_checked, FAST_BOUND, slow_checked, BOUND);
    end
  end

endmodule

bind mvr_vfetch mvr_vfetch_check u_vfetch_check (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .vox0_req_o   (vox0_req_o),
    .vox0_rsp_i   (vox0_rsp_i),
    .vox1_req_o   (vox1_req_o),
    .vox1_rsp_i   (vox1_rsp_i),
    .abort_i      (abort_i),
    .abort_done_o (abort_done_o),
    .flush        (flush),
    .aborting     (state_q == StAbort),
    .unit_ar      ({map_ar_valid, rob_ar_valid}),
    .unit_ar_ready({map_ar_ready, rob_ar_ready})
);
