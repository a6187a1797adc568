// Bitmap lookup abort drain harness

module mvr_vf_bmp_abort_formal #(
    parameter int unsigned LATENCY = 12,
    parameter int unsigned AR_WAIT = 6,
    parameter int unsigned BOUND = 20,
    parameter int unsigned LINES = 32,
    parameter int unsigned QUEUE_DEPTH = 32,
    localparam int unsigned Ids = 2 ** mvr_pkg::AXI_ID_W,
    localparam int unsigned AgeW = $clog2(LATENCY + 1),
    localparam int unsigned WaitW = $clog2(AR_WAIT + 1),
    localparam int unsigned BoundW = $clog2(BOUND + 2)
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        flush_i,
    input mvr_pkg::job_cfg_t           job_cfg_i,
    input logic                        in_valid_i,
    input mvr_pkg::vf_req_t            in_i,
    input logic                        out_ready_i,
    input logic                        ar_grant_i,
    input logic                        ar_ready_i,
    input logic                        ar_drop_i,
    input logic              [Ids-1:0] id_used_i,
    input mvr_pkg::axi_id_t            id_next_i,
    input logic                        r_valid_i,
    input mvr_pkg::axi_id_t            r_id_i,
    input logic                        r_err_i,
    input logic                        r_last_i
);

  import mvr_pkg::*;

  logic              started_q = 1'b0;
  logic              ar_valid;
  axi_id_t           ar_id;
  logic    [Ids-1:0] id_busy;
  logic              idle;
  logic              ar_ready;
  logic              ar_shown;
  logic              ar_hold_q;
  logic              ar_fire;
  logic              in_ready;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  mvr_vf_bmp #(
      .LINES      (LINES),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .job_cfg_i    (job_cfg_i),
      .in_valid_i   (in_valid_i),
      .in_ready_o   (in_ready),
      .in_i         (in_i),
      .out_valid_o  (),
      .out_ready_i  (out_ready_i),
      .out_o        (),
      .out_empty_o  (),
      .out_error_o  (),
      .out_near_o   (),
      .ar_valid_o   (ar_valid),
      .ar_ready_i   (ar_ready),
      .ar_drop_i    (ar_drop_i),
      .ar_addr_o    (),
      .ar_id_o      (ar_id),
      .id_used_i    (id_used_i),
      .id_next_i    (id_next_i),
      .id_busy_o    (id_busy),
      .r_valid_i    (r_valid_i),
      .r_id_i       (r_id_i),
      .r_data_i     ('0),
      .r_err_i      (r_err_i),
      .r_last_i     (r_last_i),
      .idle_o       (idle)
  );

  assign ar_ready = ar_grant_i && ar_ready_i;
  assign ar_shown = ar_valid && ar_grant_i && !ar_drop_i;
  assign ar_fire  = ar_valid && ar_ready;

  // Memory: per ID, the line read in flight and its age
  logic [  Ids-1:0]           flight_q;
  logic [  Ids-1:0][AgeW-1:0] age_q;
  logic [WaitW-1:0]           wait_q;

  // Answer only reads in flight, ending each within the latency with RLAST on any beat, and
  // take an address in time
  // The frontend keeps an assumption inside a loop for one pass only, so the IDs are
  // gathered into one condition first.
  logic                       in_time;

  always_comb begin
    in_time = 1'b1;
    for (int id = 0; id < Ids; id++) begin
      if (flight_q[id] && 32'(age_q[id]) >= LATENCY) in_time = 1'b0;
    end
  end

  always_comb begin
    if (r_valid_i) assume (rst_ni && flight_q[r_id_i]);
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
        age_q[ar_id]    <= '0;
      end
      if (r_valid_i && r_last_i) flight_q[r_id_i] <= 1'b0;
    end
  end

  `include "abort_checks.svh"

  // Keep the lines, IDs and wait queue in step, so that induction closes
  localparam int unsigned Lines = LINES;
  localparam int unsigned Depth = QUEUE_DEPTH;

  logic [Ids-1:0] waiting;
  logic [Ids-1:0] line_ids;

  assign waiting = ar_valid ? Ids'(1) << ar_id : '0;

  always_comb begin
    line_ids = '0;
    for (int line = 0; line < Lines; line++) begin
      if (dut.line_pending_q[line]) line_ids[dut.line_id_q[line]] = 1'b1;
    end
  end

  ap_request_free :
  assert property (@(posedge clk_i) !rst_ni || !dut.request || !dut.line_pending_q[dut.victim]);
  ap_filled_done :
  assert property (@(posedge clk_i) !rst_ni || (dut.line_filled_q & dut.line_pending_q) == '0);
  ap_queue_count :
  assert property (@(posedge clk_i) !rst_ni || 32'(dut.queue_count) <= Depth);
  ap_queue_drain :
  assert property (@(posedge clk_i) !rst_ni || !flush_i || dut.queue_count == '0 ||
      flush_age_q == '0);
  ap_busy_lines :
  assert property (@(posedge clk_i) !rst_ni || dut.busy_q == line_ids);
  ap_busy_split :
  assert property (@(posedge clk_i) !rst_ni || (dut.busy_q & ~flight_q) == waiting);
  ap_ar_line :
  assert property (@(posedge clk_i) !rst_ni || !ar_valid ||
      (dut.line_pending_q[dut.ar_line_q] && dut.line_id_q[dut.ar_line_q] == ar_id));
  ap_wait_age :
  assert property (@(posedge clk_i)
      !rst_ni || !flush_i || !ar_valid || 32'(wait_q) == 32'(flush_age_q));

  for (genvar line = 0; line < Lines; line++) begin : g_line
    for (genvar other = line + 1; other < Lines; other++) begin : g_other
      ap_ids_differ :
      assert property (@(posedge clk_i) !rst_ni || !dut.line_pending_q[line] ||
          !dut.line_pending_q[other] || dut.line_id_q[line] != dut.line_id_q[other]);
    end
  end

  for (genvar id = 0; id < Ids; id++) begin : g_id
    ap_flight_age :
    assert property (@(posedge clk_i)
        !rst_ni || !flush_i || !flight_q[id] || 32'(age_q[id]) + AR_WAIT >= 32'(flush_age_q));
  end

  // Reach an abort with reads out, and its end after the latency
  cp_abort_busy :
  cover property (@(posedge clk_i) rst_ni && flush_i && !flush_q && $countones(flight_q) > 1);
  cp_late_idle :
  cover property (@(posedge clk_i) rst_ni && flush_i && idle && 32'(flush_age_q) > LATENCY);

endmodule
