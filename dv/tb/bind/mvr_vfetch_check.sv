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
    input logic              clk_i,
    input logic              rst_ni,
    input mvr_pkg::axi_req_t vox0_req_o,
    input mvr_pkg::axi_rsp_t vox0_rsp_i,
    input mvr_pkg::axi_req_t vox1_req_o,
    input mvr_pkg::axi_rsp_t vox1_rsp_i,
    input logic              abort_i,
    input logic              abort_done_o,
    input logic              flush,
    input logic              aborting
);

  localparam int unsigned AgeW = $clog2(LATENCY + 2);
  localparam int unsigned WaitW = $clog2(AR_WAIT + 2);
  localparam int unsigned AbortW = $clog2(BOUND + 2);

  mvr_pkg::axi_req_t [Ports-1:0] req;
  mvr_pkg::axi_rsp_t [Ports-1:0] rsp;

  assign req = {vox1_req_o, vox0_req_o};
  assign rsp = {vox1_rsp_i, vox0_rsp_i};

  // Bursts in flight on each port and their age, and the address wait during the abort
  logic [Ports-1:0][Ids-1:0]           flight_q;
  logic [Ports-1:0][Ids-1:0][AgeW-1:0] age_q;
  logic [Ports-1:0][WaitW-1:0]         wait_q;
  logic                                late;
  logic                                slow;

  always_comb begin
    late = 1'b0;
    slow = 1'b0;
    for (int port = 0; port < Ports; port++) begin
      if (32'(wait_q[port]) >= AR_WAIT) begin
        late = 1'b1;
        slow = 1'b1;
      end
      for (int id = 0; id < Ids; id++) begin
        if (flight_q[port][id] && 32'(age_q[port][id]) >= FAST_LATENCY) late = 1'b1;
        if (flight_q[port][id] && 32'(age_q[port][id]) >= LATENCY) slow = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      wait_q   <= '0;
    end else begin
      for (int port = 0; port < Ports; port++) begin
        for (int id = 0; id < Ids; id++) begin
          if (flight_q[port][id] && 32'(age_q[port][id]) <= LATENCY) begin
            age_q[port][id] <= age_q[port][id] + 1'b1;
          end
        end
        if (req[port].ar_valid && rsp[port].ar_ready) begin
          flight_q[port][req[port].ar.id] <= 1'b1;
          age_q[port][req[port].ar.id]    <= '0;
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
        late_q      <= late;
        slow_q      <= slow;
      end else begin
        if (32'(abort_age_q) <= BOUND) abort_age_q <= abort_age_q + 1'b1;
        if (late) late_q <= 1'b1;
        if (slow) slow_q <= 1'b1;
      end
    end
  end

  // Report the abort done within the bound while the memory accepts an address within
  // AR_WAIT cycles and ends every burst within the latency of its address, as the proofs
  // assume
  a_abort_fast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aborting && !late_q && !late |-> 32'(abort_age_q) < FAST_BOUND)
  else $error("voxel fetch abort not done within %0d cycles with a %0d-cycle memory",
              FAST_BOUND, FAST_LATENCY);

  a_abort_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aborting && !slow_q && !slow |-> 32'(abort_age_q) < BOUND)
  else $error("voxel fetch abort not done within %0d cycles with a %0d-cycle memory",
              BOUND, LATENCY);

  a_done_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_done_o |-> asked_q)
  else $error("voxel fetch abort done without an abort");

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
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .vox0_req_o  (vox0_req_o),
    .vox0_rsp_i  (vox0_rsp_i),
    .vox1_req_o  (vox1_req_o),
    .vox1_rsp_i  (vox1_rsp_i),
    .abort_i     (abort_i),
    .abort_done_o(abort_done_o),
    .flush       (flush),
    .aborting    (state_q == StAbort)
);
