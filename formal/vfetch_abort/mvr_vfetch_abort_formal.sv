// Voxel fetch abort proof harness

module mvr_vfetch_abort_formal #(
    parameter int unsigned AR_WAIT = 3,
    parameter int unsigned UNIT_BOUND = 20,
    parameter int unsigned BOUND = 65,
    parameter int unsigned OUTSTANDING = 2,
    localparam int unsigned Ports = 2,
    localparam int unsigned Ids = 2 ** mvr_pkg::AXI_ID_W,
    localparam int unsigned WaitW = $clog2(2 * AR_WAIT + 1),
    localparam int unsigned BoundW = $clog2(BOUND + 2),
    localparam int unsigned RowLatency = mvr_pkg::mul_latency(
        mvr_pkg::BRICK_IDX_W, mvr_pkg::BRICK_IDX_W, 1'b0
    ),
    localparam int unsigned LineLatency = mvr_pkg::mul_latency(
        2 * mvr_pkg::BRICK_IDX_W, mvr_pkg::BRICK_IDX_W, 1'b0
    )
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input mvr_pkg::job_cfg_t                    job_cfg_i,
    input logic                                 cmd_valid_i,
    input mvr_pkg::block_cmd_t                  cmd_i,
    input logic                                 brick_ready_i,
    input logic                                 sb_take_i,
    input logic                                 hold_yield_i,
    input logic                                 opq_ready_i,
    input logic                                 abort_i,
    input logic                [Ports-1:0]      ar_ready_i,
    input logic                [Ports-1:0]      r_valid_i,
    input mvr_pkg::axi_id_t    [Ports-1:0]      r_id_i,
    input logic                [Ports-1:0][1:0] r_resp_i,
    input logic                [Ports-1:0]      r_last_i
);

  import mvr_pkg::*;

  localparam cfg_t Cfg = '{
      npipe: CFG_DEFAULT.npipe,
      strip_w: CFG_DEFAULT.strip_w,
      max_dim: CFG_DEFAULT.max_dim,
      vox_outstanding: OUTSTANDING,
      rob_depth: CFG_DEFAULT.rob_depth,
      rec_depth: CFG_DEFAULT.rec_depth,
      shr_outstanding: CFG_DEFAULT.shr_outstanding
  };

  logic                     started_q = 1'b0;
  logic                     cmd_ready;
  logic                     brick_valid;
  fetch_brick_t             brick;
  axi_req_t     [Ports-1:0] req;
  axi_rsp_t     [Ports-1:0] rsp;
  logic                     abort_done;
  logic                     idle;
  logic         [Ports-1:0] ar_valid;
  logic         [Ports-1:0] ar_fire;
  axi_id_t      [Ports-1:0] ar_id;
  logic         [Ports-1:0] r_burst;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Answer the opacity questions that the port takes, as the compositor does, with no group
  // opaque
  localparam int unsigned OpqLatency = 4;
  logic opq_query_valid;
  logic [OpqLatency-1:0] opq_answer_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) opq_answer_q <= '0;
    else opq_answer_q <= {opq_answer_q[OpqLatency-2:0], opq_query_valid && opq_ready_i};
  end

  mvr_vfetch #(
      .CFG(Cfg)
  ) dut (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .job_cfg_i           (job_cfg_i),
      .cmd_valid_i         (cmd_valid_i),
      .cmd_ready_o         (cmd_ready),
      .cmd_i               (cmd_i),
      .sb_take_i           (sb_take_i),
      .hold_yield_i        (hold_yield_i),
      .opq_query_valid_o   (opq_query_valid),
      .opq_query_ready_i   (opq_ready_i),
      .opq_query_v_o       (),
      .opq_query_seq_o     (),
      .opq_rsp_valid_i     (opq_answer_q[OpqLatency-1]),
      .opq_rsp_rays_i      ('0),
      .opq_strip_done_i    (1'b0),
      .opq_strip_done_seq_i('0),
      .brick_valid_o       (brick_valid),
      .brick_ready_i       (brick_ready_i),
      .brick_o             (brick),
      .vox0_req_o          (req[0]),
      .vox0_rsp_i          (rsp[0]),
      .vox1_req_o          (req[1]),
      .vox1_rsp_i          (rsp[1]),
      .abort_i             (abort_i),
      .abort_done_o        (abort_done),
      .idle_o              (idle),
      .rsp_timeout_i       (32'd0),
      .fatal_o             (),
      .axi_err_o           (),
      .axi_stray_o         (),
      .rob_ecc_o           ()
  );

  // Memory: per port and ID, the burst in flight, its beats up to the expected last, and
  // whether it has passed that beat
  logic [Ports-1:0][  Ids-1:0]      flight_q;
  logic [Ports-1:0][  Ids-1:0][2:0] len_q;
  logic [Ports-1:0][  Ids-1:0][2:0] beat_q;
  logic [Ports-1:0][  Ids-1:0]      over_q;
  logic [Ports-1:0][WaitW-1:0]      wait_q;

  for (genvar port = 0; port < Ports; port++) begin : g_port
    assign ar_valid[port] = req[port].ar_valid;
    assign ar_fire[port] = req[port].ar_valid && ar_ready_i[port];
    assign ar_id[port] = req[port].ar.id;
    assign r_burst[port] = r_valid_i[port] && flight_q[port][r_id_i[port]];

    always_comb begin
      rsp[port]          = '0;
      rsp[port].ar_ready = ar_ready_i[port];
      rsp[port].r_valid  = r_valid_i[port];
      rsp[port].r.id     = r_id_i[port];
      rsp[port].r.resp   = r_resp_i[port];
      rsp[port].r.last   = r_last_i[port];
    end

    // Return beats with RLAST anywhere and beats of IDs with no burst, the ID of an address
    // not yet accepted among them, and take an address in time during an abort
    always_comb begin
      if (r_valid_i[port]) assume (rst_ni && req[port].r_ready);
      assume (32'(wait_q[port]) < AR_WAIT);
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        flight_q[port] <= '0;
        wait_q[port]   <= '0;
      end else begin
        wait_q[port] <= dut.flush && ar_valid[port] && !ar_ready_i[port] ? wait_q[port] + 1'b1 : '0;
        if (ar_fire[port]) begin
          flight_q[port][ar_id[port]] <= 1'b1;
          len_q[port][ar_id[port]] <= req[port].ar.len[2:0];
          beat_q[port][ar_id[port]] <= '0;
          over_q[port][ar_id[port]] <= 1'b0;
        end
        if (r_burst[port] && !over_q[port][r_id_i[port]]) begin
          beat_q[port][r_id_i[port]] <= beat_q[port][r_id_i[port]] + 1'b1;
          if (!r_last_i[port] && beat_q[port][r_id_i[port]] == len_q[port][r_id_i[port]]) begin
            over_q[port][r_id_i[port]] <= 1'b1;
          end
        end
        if (r_burst[port] && r_last_i[port]) flight_q[port][r_id_i[port]] <= 1'b0;
      end
    end
  end

  // Units: each is idle within its proven bound of an abort and stays idle
  // The bounds come from the unit tasks with the same memory latency and twice the
  // address wait, because port 0 serves two sources in turn.
  logic [2:0] unit_idle;
  logic [2:0] unit_idle_q;
  logic [2:0] unit_ar;
  logic [2:0] unit_ar_ready;
  logic [2:0][WaitW-1:0] unit_wait_q;
  logic flush_q;
  logic [BoundW-1:0] flush_age_q;

  assign unit_idle = {dut.map_idle, dut.rob_idle};
  assign unit_ar = {dut.map_ar_valid, dut.rob_ar_valid};
  assign unit_ar_ready = {dut.map_ar_ready, dut.rob_ar_ready};

  always_ff @(posedge clk_i) begin
    flush_q     <= rst_ni && dut.flush;
    unit_idle_q <= unit_idle;
    if (!rst_ni || !dut.flush) flush_age_q <= '0;
    else if (32'(flush_age_q) <= BOUND) flush_age_q <= flush_age_q + 1'b1;
    for (int unit = 0; unit < 3; unit++) begin
      if (!rst_ni) unit_wait_q[unit] <= '0;
      else
        unit_wait_q[unit] <= dut.flush && unit_ar[unit] && !unit_ar_ready[unit] ?
          unit_wait_q[unit] + 1'b1 : '0;
    end
  end

  always_comb begin
    if (rst_ni && dut.flush && 32'(flush_age_q) >= UNIT_BOUND) assume (unit_idle == '1);
    if (rst_ni && dut.flush && flush_q) assume ((unit_idle_q & ~unit_idle) == '0);
  end

  // Keep the units' address wait within what their bounds were proven for
  for (genvar unit = 0; unit < 3; unit++) begin : g_unit
    ap_unit_wait :
    assert property (@(posedge clk_i) !rst_ni || 32'(unit_wait_q[unit]) < 2 * AR_WAIT);
  end

  // Abort: from the pulse to its done, its age, and the addresses left waiting on each port
  // A pulse in the cycle of the done starts the next abort with no gap in the flush.
  logic              aborting_q;
  logic [BoundW-1:0] abort_age_q;
  logic [ Ports-1:0] ar_hold_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || 32'(dut.state_q) == 0) abort_age_q <= BoundW'(1);
    else if (32'(abort_age_q) <= BOUND) abort_age_q <= abort_age_q + 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aborting_q <= 1'b0;
      ar_hold_q  <= '0;
    end else begin
      ar_hold_q <= ar_valid & ~ar_ready_i;
      if (abort_done || !aborting_q) aborting_q <= abort_i;
    end
  end

  // Report the abort done within the bound of the pulse
  ap_bound :
  assert property (@(posedge clk_i) !rst_ni || 32'(dut.state_q) != 1 || 32'(abort_age_q) < BOUND);
  ap_done_asked :
  assert property (@(posedge clk_i) !rst_ni || !abort_done || aborting_q);

  // Empty the request order and the packers at one step a cycle, so that induction closes
  ap_order_age :
  assert property (@(posedge clk_i)
      !rst_ni || !dut.flush || dut.order_count == '0 ||
      32'(dut.order_count) + 32'(flush_age_q) <= 64);
  ap_order_bound :
  assert property (@(posedge clk_i) !rst_ni || 32'(dut.order_count) <= 64);
  ap_skip_bound :
  assert property (@(posedge clk_i) !rst_ni || 32'(dut.skip_count) <= 8);
  ap_skip_age :
  assert property (@(posedge clk_i)
      !rst_ni || !dut.flush || dut.skip_count == '0 ||
      32'(dut.skip_count) + 32'(flush_age_q) <= 8);
  ap_packed_flushed :
  assert property (@(posedge clk_i) !rst_ni || !flush_q || !dut.flush || dut.packed_valid == '0);
  ap_abort_age :
  assert property (@(posedge clk_i)
      !rst_ni || 32'(dut.state_q) != 1 || (abort_age_q != '0 && abort_age_q <= flush_age_q));

  // Follow the abort state and the port 0 grant lock
  ap_abort_state :
  assert property (@(posedge clk_i)
      !rst_ni || (aborting_q && !abort_done) == (32'(dut.state_q) == 1));
  ap_port_lock :
  assert property (@(posedge clk_i) !rst_ni || !dut.run_q || ar_hold_q[0] == dut.ar0_lock_q);

  // Empty the address generator in the first cycle of an abort
  ap_addr_dropped :
  assert property (@(posedge clk_i) !rst_ni || !flush_q || !dut.flush || dut.u_addr.idle_o);
  ap_addr_setup :
  assert property (@(posedge clk_i) !rst_ni || 32'(dut.u_addr.setup_count_q) == $countones(
      {dut.u_addr.row_valid_q, dut.u_addr.line_valid_q}
  ));
  ap_addr_queue :
  assert property (@(posedge clk_i) !rst_ni ||
      32'(dut.u_addr.setup_count_q) + 32'(dut.u_addr.walk_count) <= 4);

  // Walk the opacity query to idle through its multipliers
  // No command is taken during an abort, so the multipliers are empty after their latency.
  localparam int unsigned OpqMulLatency = mvr_pkg::mul_latency(
      mvr_pkg::PLANE_W + 2, mvr_pkg::POS_W, 1'b1
  );

  ap_opq_due :
  assert property (@(posedge clk_i) !rst_ni || 32'(dut.u_opq.mul_due_q) == $countones(
      dut.u_opq.g_mul[0].u_mul.valid_q
  ));
  ap_opq_held :
  assert property (@(posedge clk_i)
      !rst_ni || !dut.flush || flush_age_q == '0 || dut.u_opq.count_q == '0);
  ap_opq_order :
  assert property (@(posedge clk_i) !rst_ni ||
      (dut.u_opq.unasked_q <= dut.u_opq.unjudged_q && dut.u_opq.unjudged_q <= dut.u_opq.count_q &&
       32'(dut.u_opq.count_q) <= 8));
  ap_opq_waiting :
  assert property (@(posedge clk_i) !rst_ni || dut.u_opq.waiting_q <= dut.u_opq.count_q);
  ap_opq_ring :
  assert property (@(posedge clk_i) !rst_ni ||
      dut.u_opq.write_q == dut.u_opq.retire_q + dut.u_opq.count_q[2:0] &&
      dut.u_opq.head_q == dut.u_opq.write_q - dut.u_opq.waiting_q[2:0] &&
      dut.u_opq.judge_q == dut.u_opq.write_q - dut.u_opq.unjudged_q[2:0] &&
      dut.u_opq.ask_q == dut.u_opq.write_q - dut.u_opq.unasked_q[2:0]);

  // The oldest live blocks are judged and the youngest not, with no gap between
  for (genvar age = 0; age < 8; age++) begin : g_opq_judged
    ap_opq_judged :
    assert property (@(posedge clk_i) !rst_ni || 32'(age) >= 32'(dut.u_opq.count_q) ||
        dut.u_opq.judged_q[dut.u_opq.retire_q+3'(age)] ==
        (32'(age) < 32'(dut.u_opq.count_q) - 32'(dut.u_opq.unjudged_q)));
  end

  ap_opq_range_bound :
  assert property (@(posedge clk_i) !rst_ni || 32'(dut.u_opq.range_count) <= 8);
  ap_opq_range_age :
  assert property (@(posedge clk_i) !rst_ni || !dut.flush || dut.u_opq.range_count == '0 ||
      32'(dut.u_opq.range_count) + 32'(flush_age_q) <= 8);
  ap_opq_stale :
  assert property (@(posedge clk_i) !rst_ni || !dut.u_opq.stale_q ||
      (dut.flush && dut.u_opq.count_q == '0));
  ap_opq_pending :
  assert property (@(posedge clk_i) !rst_ni || 32'(dut.u_opq.pending_q) == $countones(
      opq_answer_q
  ));

  // Take the answers still due within the compositor's latency of an abort
  for (genvar stage = 0; stage < OpqLatency; stage++) begin : g_opq_answer
    ap_opq_answer_age :
    assert property (@(posedge clk_i)
        !rst_ni || !dut.flush || !opq_answer_q[stage] || 32'(flush_age_q) <= stage);
  end

  for (genvar stage = 0; stage < OpqMulLatency; stage++) begin : g_opq_stage
    ap_opq_stage_age :
    assert property (@(posedge clk_i)
        !rst_ni || !dut.flush || !dut.u_opq.g_mul[0].u_mul.valid_q[stage] ||
        32'(flush_age_q) <= stage);
  end

  // Issue no address during an abort but one already waiting on the port, and take every beat
  for (genvar port = 0; port < Ports; port++) begin : g_check
    ap_no_new_ar :
    assert property (@(posedge clk_i) !rst_ni || !aborting_q || !ar_valid[port] || ar_hold_q[port]);
    ap_beats_taken :
    assert property (@(posedge clk_i)
        !rst_ni || !dut.run_q || req[port].r_ready || dut.g_port[port].u_rob.err_held_q);

    // A buffer's ID is in flight or its address waits, and its burst is past its expected
    // last beat only while in flight
    ap_busy_split :
    assert property (@(posedge clk_i)
        !rst_ni || (dut.g_port[port].u_rob.busy_q & ~flight_q[port]) == (
        dut.g_port[port].u_rob.ar_valid_q ? Ids'(1) << dut.g_port[port].u_rob.ar_id_q : '0));
    ap_over_flight :
    assert property (@(posedge clk_i)
        !rst_ni || (dut.g_port[port].u_rob.over_q & ~flight_q[port]) == '0);
    ap_over_busy :
    assert property (@(posedge clk_i)
        !rst_ni || (dut.g_port[port].u_rob.over_q & ~dut.g_port[port].u_rob.busy_q) == '0);

    // Keep the buffers' burst counts in step with the memory, so that induction closes
    ap_ar_entry :
    assert property (@(posedge clk_i)
        !rst_ni || !dut.g_port[port].u_rob.ar_valid_q || (
        dut.g_port[port].u_rob.busy_q[dut.g_port[port].u_rob.ar_id_q] &&
        !flight_q[port][dut.g_port[port].u_rob.ar_id_q] &&
        dut.g_port[port].u_rob.beat_q[dut.g_port[port].u_rob.ar_id_q] == '0 &&
        dut.g_port[port].u_rob.len_q[{dut.g_port[port].u_rob.id_hi_q[dut.g_port[port].u_rob.ar_id_q],
                                      dut.g_port[port].u_rob.ar_id_q}] ==
        dut.g_port[port].u_rob.ar_len_q));

    ap_flight_owned :
    assert property (@(posedge clk_i)
        !rst_ni || (flight_q[port] & ~(dut.rob_busy[port] | (port == 0 ? dut.map_busy : '0))) == '0);
    for (genvar id = 0; id < Ids; id++) begin : g_burst
      ap_burst_count :
      assert property (@(posedge clk_i)
          !rst_ni || !flight_q[port][id] || !dut.g_port[port].u_rob.busy_q[id] || (
          dut.g_port[port].u_rob.beat_q[id] == beat_q[port][id] &&
          dut.g_port[port].u_rob.over_q[id] == over_q[port][id] &&
          dut.g_port[port].u_rob.len_q[{dut.g_port[port].u_rob.id_hi_q[id], AXI_ID_W'(id)}] ==
          len_q[port][id]));
    end
  end

  // Port 0 serves the line reads and one buffer on distinct IDs
  ap_ids_apart :
  assert property (@(posedge clk_i) !rst_ni || (dut.map_busy & dut.rob_busy[0]) == '0);
  ap_map_ar_free :
  assert property (@(posedge clk_i)
      !rst_ni || !dut.map_ar_valid || (dut.map_busy[dut.map_ar_id] && !flight_q[0][dut.map_ar_id] &&
                                       !dut.rob_busy[0][dut.map_ar_id]));

  // Reach an abort with bursts out on both ports, and its end
  cp_abort_busy :
  cover property (@(posedge clk_i) rst_ni && abort_i && !aborting_q && flight_q[0] != '0 &&
                  flight_q[1] != '0);
  cp_done :
  cover property (@(posedge clk_i) rst_ni && abort_done && 32'(flush_age_q) > 8);

  // Reach, in an abort, a stray beat on the ID of a waiting address and bursts of the wrong
  // length at a buffer and at the bitmap lookup
  cp_stray_waiting :
  cover property (@(posedge clk_i) rst_ni && dut.flush && r_valid_i[1] && dut.rob_ar_valid[1] &&
                  r_id_i[1] == dut.rob_ar_id[1]);
  cp_wrong_length :
  cover property (@(posedge clk_i) rst_ni && dut.flush && dut.g_port[0].u_rob.len_err);
  cp_line_wrong_length :
  cover property (@(posedge clk_i) rst_ni && dut.flush && dut.u_bmp.len_err);

endmodule
