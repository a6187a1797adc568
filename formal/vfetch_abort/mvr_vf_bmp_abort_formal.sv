// Bitmap lookup abort drain harness

module mvr_vf_bmp_abort_formal #(
    parameter int unsigned LATENCY = 12,
    parameter int unsigned AR_WAIT = 6,
    parameter int unsigned BOUND = 20,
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
    input logic                        r_err_i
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

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  mvr_vf_bmp dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .flush_i      (flush_i),
      .job_cfg_i    (job_cfg_i),
      .in_valid_i   (in_valid_i),
      .in_ready_o   (),
      .in_i         (in_i),
      .out_valid_o  (),
      .out_ready_i  (out_ready_i),
      .out_o        (),
      .out_empty_o  (),
      .out_error_o  (),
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
      .r_last_i     (1'b1),
      .rsp_timeout_i(32'd0),
      .idle_o       (idle)
  );

  assign ar_ready = ar_grant_i && ar_ready_i;
  assign ar_shown = ar_valid && ar_grant_i && !ar_drop_i;
  assign ar_fire  = ar_valid && ar_ready;

  // Memory: per ID, the one-beat line read in flight and its age
  logic [  Ids-1:0]           flight_q;
  logic [  Ids-1:0][AgeW-1:0] age_q;
  logic [WaitW-1:0]           wait_q;

  // Answer only reads in flight, each within the latency, and take an address in time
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
      if (r_valid_i) flight_q[r_id_i] <= 1'b0;
    end
  end

  `include "abort_checks.svh"

  // Reach an abort with reads out, and its end after the latency
  cp_abort_busy :
  cover property (@(posedge clk_i) rst_ni && flush_i && !flush_q && $countones(flight_q) > 1);
  cp_late_idle :
  cover property (@(posedge clk_i) rst_ni && flush_i && idle && 32'(flush_age_q) > LATENCY);

endmodule
