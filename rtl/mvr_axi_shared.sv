// Shared AXI manager

module mvr_axi_shared #(
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t,
    parameter int unsigned NCLIENT = 8,
    parameter int unsigned FAVOURED = 2,
    parameter int unsigned FAVOUR_LIMIT = 3
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  axi_req_t               client_req_i  [NCLIENT],
    output axi_rsp_t               client_rsp_o  [NCLIENT],
    output axi_req_t               mgr_req_o,
    input  axi_rsp_t               mgr_rsp_i,
    input  logic     [       31:0] rsp_timeout_i,
    output logic                   timeout_o,
    output logic     [NCLIENT-1:0] ar_accepted_o,
    output logic     [NCLIENT-1:0] aw_presented_o
);

  import mvr_pkg::*;

  localparam int unsigned IDX_W = $clog2(NCLIENT);
  localparam int unsigned WQ_DEPTH = 4;
  localparam int unsigned OUTST_W = 8;
  localparam int unsigned MAX_OUTSTANDING = 8;

  // Outputs stay quiet until the first cycle after reset
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Bursts granted and not yet answered, limited on the manager port
  logic    [OUTST_W-1:0] reads_q;
  logic    [OUTST_W-1:0] writes_q;
  logic    [OUTST_W-1:0] in_flight;
  logic                  r_last_held;
  logic                  b_held;
  logic                  ar_room;
  logic                  aw_room;


  // Read address arbitration into a register stage
  logic    [NCLIENT-1:0] ar_req;
  logic    [NCLIENT-1:0] ar_grant;
  logic    [  IDX_W-1:0] ar_grant_idx;
  logic                  ar_take;
  logic                  ar_full_q;
  axi_ax_t               ar_q;

  always_comb begin
    for (int k = 0; k < NCLIENT; k++) begin
      ar_req[k] = client_req_i[k].ar_valid && active_q;
    end
  end

  assign ar_take = |ar_req && (!ar_full_q || mgr_rsp_i.ar_ready) && ar_room;

  mvr_rr_arb #(
      .N(NCLIENT)
  ) u_ar_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ar_req),
      .grant_o    (ar_grant),
      .grant_idx_o(ar_grant_idx),
      .advance_i  (ar_take)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q <= 1'b0;
    end else if (ar_take) begin
      ar_full_q <= 1'b1;
    end else if (mgr_rsp_i.ar_ready) begin
      ar_full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_take) begin
      ar_q    <= client_req_i[ar_grant_idx].ar;
      ar_q.id <= AXI_ID_W'(ar_grant_idx);
    end
  end

  // Write address arbitration, with the base-plane drain favoured
  logic    [NCLIENT-1:0] aw_req;
  logic    [NCLIENT-1:0] aw_req_rr;
  // The round-robin one-hot grant is not needed on the write side
  /* verilator lint_off UNUSEDSIGNAL */
  logic    [NCLIENT-1:0] aw_rr_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [  IDX_W-1:0] aw_rr_idx;
  logic    [  IDX_W-1:0] aw_grant_idx;
  logic                  aw_take;
  logic                  aw_full_q;
  axi_ax_t               aw_q;
  logic    [        1:0] passed_q;
  logic                  favour;
  logic                  wq_full;

  always_comb begin
    for (int k = 0; k < NCLIENT; k++) begin
      aw_req[k] = client_req_i[k].aw_valid && active_q;
    end
  end

  // Favour the drain until others have been passed over FAVOUR_LIMIT times
  assign favour = aw_req[FAVOURED] && (passed_q < 2'(FAVOUR_LIMIT));

  always_comb begin
    aw_req_rr = aw_req;
    if (passed_q >= 2'(FAVOUR_LIMIT)) begin
      aw_req_rr[FAVOURED] = 1'b0;
    end
    if (aw_req_rr == '0) begin
      aw_req_rr = aw_req;
    end
  end

  assign aw_grant_idx = favour ? IDX_W'(FAVOURED) : aw_rr_idx;
  assign aw_take = |aw_req && (!aw_full_q || mgr_rsp_i.aw_ready) && !wq_full && aw_room;

  mvr_rr_arb #(
      .N(NCLIENT)
  ) u_aw_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (aw_req_rr),
      .grant_o    (aw_rr_grant),
      .grant_idx_o(aw_rr_idx),
      .advance_i  (aw_take && !favour)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else if (aw_take) begin
      if (aw_grant_idx == IDX_W'(FAVOURED)) begin
        passed_q <= (aw_req & ~(NCLIENT'(1) << FAVOURED)) != '0 ? passed_q + 2'd1 : '0;
      end else begin
        passed_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
    end else if (aw_take) begin
      aw_full_q <= 1'b1;
    end else if (mgr_rsp_i.aw_ready) begin
      aw_full_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_take) begin
      aw_q    <= client_req_i[aw_grant_idx].aw;
      aw_q.id <= AXI_ID_W'(aw_grant_idx);
    end
  end

  // Write data follows write addresses in grant order
  logic                          wq_pop_valid;
  logic [             IDX_W-1:0] wq_head;
  logic                          w_fire;
  logic                          wq_push_ready;
  // The queue level is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(WQ_DEPTH+1)-1:0] wq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  mvr_fifo #(
      .T    (logic [IDX_W-1:0]),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(aw_take),
      .push_ready_o(wq_push_ready),
      .push_data_i (aw_grant_idx),
      .pop_valid_o (wq_pop_valid),
      .pop_ready_i (w_fire && mgr_req_o.w.last),
      .pop_data_o  (wq_head),
      .count_o     (wq_count)
  );

  assign wq_full = !wq_push_ready;
  assign w_fire = mgr_req_o.w_valid && mgr_rsp_i.w_ready;

  // Room for another burst
  assign in_flight = reads_q + writes_q + OUTST_W'(ar_full_q) + OUTST_W'(aw_full_q) +
                     OUTST_W'(r_last_held) + OUTST_W'(b_held);
  assign ar_room = in_flight < OUTST_W'(MAX_OUTSTANDING);
  assign aw_room = in_flight + OUTST_W'(ar_take) < OUTST_W'(MAX_OUTSTANDING);

  // Response holds
  // A beat passes to its client in the cycle the port takes it and is held only if that
  // client is not ready. The port's r_ready and b_ready are the holds' empty flags, so they
  // leave registers and never follow the ID of the beat on the port.
  axi_r_t           r_hold_q;
  logic             r_hold_full_q;
  axi_r_t           r_head;
  logic             r_head_valid;
  logic [IDX_W-1:0] r_client;
  axi_b_t           b_hold_q;
  logic             b_hold_full_q;
  axi_b_t           b_head;
  logic             b_head_valid;
  logic [IDX_W-1:0] b_client;
  logic             r_port_fire;
  logic             b_port_fire;
  logic             r_taken;
  logic             b_taken;

  // Manager request
  always_comb begin
    mgr_req_o          = '0;
    mgr_req_o.ar       = ar_q;
    mgr_req_o.ar_valid = ar_full_q;
    mgr_req_o.aw       = aw_q;
    mgr_req_o.aw_valid = aw_full_q;
    mgr_req_o.w        = client_req_i[wq_head].w;
    mgr_req_o.w_valid  = wq_pop_valid && client_req_i[wq_head].w_valid;
    mgr_req_o.r_ready  = active_q && !r_hold_full_q;
    mgr_req_o.b_ready  = active_q && !b_hold_full_q;
  end

  // Offer the held beat, or else the beat the port takes
  assign r_port_fire  = mgr_rsp_i.r_valid && mgr_req_o.r_ready;
  assign b_port_fire  = mgr_rsp_i.b_valid && mgr_req_o.b_ready;
  assign r_head       = r_hold_full_q ? r_hold_q : mgr_rsp_i.r;
  assign r_head_valid = r_hold_full_q || r_port_fire;
  assign b_head       = b_hold_full_q ? b_hold_q : mgr_rsp_i.b;
  assign b_head_valid = b_hold_full_q || b_port_fire;

  // Route each response by its ID
  assign r_client = r_head.id[IDX_W-1:0];
  assign b_client = b_head.id[IDX_W-1:0];
  assign r_taken  = r_head_valid && client_req_i[r_client].r_ready;
  assign b_taken  = b_head_valid && client_req_i[b_client].b_ready;

  // Hold a beat its client did not take
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_hold_full_q <= 1'b0;
      b_hold_full_q <= 1'b0;
    end else begin
      r_hold_full_q <= r_head_valid && !r_taken;
      b_hold_full_q <= b_head_valid && !b_taken;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_port_fire && !r_taken) begin
      r_hold_q <= mgr_rsp_i.r;
    end
    if (b_port_fire && !b_taken) begin
      b_hold_q <= mgr_rsp_i.b;
    end
  end

  // Client responses, routed by ID
  always_comb begin
    for (int k = 0; k < NCLIENT; k++) begin
      client_rsp_o[k]          = '0;
      client_rsp_o[k].ar_ready = ar_take && ar_grant[k];
      client_rsp_o[k].aw_ready = aw_take && aw_grant_idx == IDX_W'(k);
      client_rsp_o[k].w_ready  = wq_pop_valid && wq_head == IDX_W'(k) && mgr_rsp_i.w_ready;
      client_rsp_o[k].r        = r_head;
      client_rsp_o[k].r_valid  = r_head_valid && r_client == IDX_W'(k);
      client_rsp_o[k].b        = b_head;
      client_rsp_o[k].b_valid  = b_head_valid && b_client == IDX_W'(k);
    end
  end

  // Response timeout
  logic [31:0] idle_q;
  logic        timeout_q;
  logic        ar_fire;
  logic        aw_fire;
  logic        r_last_fire;
  logic        b_fire;

  assign ar_fire     = mgr_req_o.ar_valid && mgr_rsp_i.ar_ready;
  assign aw_fire     = mgr_req_o.aw_valid && mgr_rsp_i.aw_ready;
  assign r_last_fire = mgr_rsp_i.r_valid && mgr_req_o.r_ready && mgr_rsp_i.r.last;
  assign b_fire      = mgr_rsp_i.b_valid && mgr_req_o.b_ready;

  logic any_fire;
  logic waiting;

  assign any_fire = ar_fire || aw_fire || b_fire || (mgr_req_o.w_valid && mgr_rsp_i.w_ready) ||
                    (mgr_rsp_i.r_valid && mgr_req_o.r_ready);
  assign waiting = mgr_req_o.ar_valid || mgr_req_o.aw_valid || mgr_req_o.w_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q   <= '0;
      writes_q  <= '0;
      idle_q    <= '0;
      timeout_q <= 1'b0;
    end else begin
      reads_q  <= reads_q + OUTST_W'(ar_fire) - OUTST_W'(r_last_fire);
      writes_q <= writes_q + OUTST_W'(aw_fire) - OUTST_W'(b_fire);
      // Restart at any handshake; run while anything is outstanding or waiting
      if (any_fire || !(waiting || reads_q != '0 || writes_q != '0)) begin
        idle_q <= '0;
      end else begin
        idle_q <= idle_q + 32'd1;
      end
      if (rsp_timeout_i != '0 && idle_q >= rsp_timeout_i) begin
        timeout_q <= 1'b1;
      end
    end
  end

  assign timeout_o = timeout_q || (rsp_timeout_i != '0 && idle_q >= rsp_timeout_i);

  // Count bursts whose last response waits for its client
  // A burst keeps its room until its client has the response, so that a client never has
  // more than MAX_OUTSTANDING bursts open.
  assign r_last_held = r_hold_full_q && r_hold_q.last;
  assign b_held      = b_hold_full_q;

  // Port address events by client
  // A write address is valid at the port from the cycle after its grant.
  logic [NCLIENT-1:0] aw_presented_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_presented_q <= '0;
    end else begin
      for (int k = 0; k < NCLIENT; k++) begin
        aw_presented_q[k] <= aw_take && aw_grant_idx == IDX_W'(k);
      end
    end
  end

  always_comb begin
    for (int k = 0; k < NCLIENT; k++) begin
      ar_accepted_o[k] = ar_fire && ar_q.id[IDX_W-1:0] == IDX_W'(k);
    end
  end

  assign aw_presented_o = aw_presented_q;

`ifndef SYNTHESIS
  // Manager address channels hold their payload until accepted
  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mgr_req_o.ar_valid && !mgr_rsp_i.ar_ready |=> mgr_req_o.ar_valid && $stable(
      mgr_req_o.ar
  ));

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mgr_req_o.aw_valid && !mgr_rsp_i.aw_ready |=> mgr_req_o.aw_valid && $stable(
      mgr_req_o.aw
  ));

  // Responses carry a client's ID
  a_r_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mgr_rsp_i.r_valid |-> mgr_rsp_i.r.id < AXI_ID_W'(NCLIENT));

  a_b_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mgr_rsp_i.b_valid |-> mgr_rsp_i.b.id < AXI_ID_W'(NCLIENT));

  // No response without an outstanding request
  a_no_orphan_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_last_fire |-> reads_q != '0);

  a_no_orphan_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_fire |-> writes_q != '0);

  // Bursts open at the port or at a client stay within the limit
  a_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_flight <= OUTST_W'(MAX_OUTSTANDING));

  // Address events name the burst on the port
  a_ar_accepted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(ar_accepted_o) && (ar_accepted_o != '0) == ar_fire);

  a_aw_presented :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(aw_presented_o) && (aw_presented_o != '0) == (mgr_req_o.aw_valid &&
    !$past(mgr_req_o.aw_valid && !mgr_rsp_i.aw_ready)));

  a_aw_presented_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_presented_o != '0 |-> aw_presented_o[mgr_req_o.aw.id[IDX_W-1:0]]);
`endif

endmodule
