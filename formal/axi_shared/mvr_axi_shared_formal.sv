// Shared manager proof harness

module mvr_axi_shared_formal #(
    parameter  int unsigned NCLIENT = 3,
    localparam int unsigned IdxW    = $clog2(NCLIENT)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic [NCLIENT-1:0] ar_valid_i,
    input logic [NCLIENT-1:0] aw_valid_i,
    input logic [NCLIENT-1:0] w_valid_i,
    input logic [NCLIENT-1:0] r_ready_i,
    input logic [NCLIENT-1:0] b_ready_i,
    input logic               ar_ready_i,
    input logic               aw_ready_i,
    input logic               w_ready_i,
    input logic               r_valid_i,
    input logic [   IdxW-1:0] r_id_i,
    input logic               r_last_i,
    input logic [        7:0] r_data_i,
    input logic               b_valid_i,
    input logic [   IdxW-1:0] b_id_i,
    input logic [        1:0] b_resp_i
);

  import mvr_pkg::*;

  localparam int unsigned CountW = 4;
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned OrderW = $clog2(OrderDepth);
  localparam int unsigned MaxOutstanding = 8;

  typedef logic [NCLIENT-1:0][CountW-1:0] counts_t;

  logic                                started_q = 1'b0;
  axi_req_t                            client_req       [NCLIENT];
  axi_rsp_t                            client_rsp       [NCLIENT];
  axi_req_t                            mgr_req;
  axi_rsp_t                            mgr_rsp;

  // Client side: bursts accepted, write beats sent, beat within the burst
  counts_t                             ar_taken_q;
  counts_t                             aw_taken_q;
  counts_t                             w_sent_q;
  logic     [   NCLIENT-1:0]           w_beat_q;
  logic     [   NCLIENT-1:0]           ar_wait_q;
  logic     [   NCLIENT-1:0]           aw_wait_q;
  logic     [   NCLIENT-1:0]           w_wait_q;

  // Manager side: bursts issued and answered, write beats per ID
  counts_t                             ar_issued_q;
  counts_t                             aw_issued_q;
  counts_t                             w_issued_q;
  counts_t                             w_bursts_q;
  counts_t                             r_done_q;
  counts_t                             b_done_q;

  // Response taken at the port and not yet by a client
  axi_r_t                              r_held_q;
  axi_b_t                              b_held_q;
  logic     [           1:0]           r_count_q;
  logic     [           1:0]           b_count_q;
  axi_r_t                              r_expect;
  axi_b_t                              b_expect;
  logic                                r_expect_valid;
  logic                                b_expect_valid;

  // Order in which write bursts were granted
  logic     [OrderDepth-1:0][IdxW-1:0] order_q;
  logic     [      OrderW:0]           order_count_q;
  logic     [      IdxW-1:0]           order_head;

  logic     [   NCLIENT-1:0]           client_ar;
  logic     [   NCLIENT-1:0]           client_aw;
  logic     [   NCLIENT-1:0]           client_w;
  logic     [   NCLIENT-1:0]           client_r;
  logic     [   NCLIENT-1:0]           client_b;
  logic     [   NCLIENT-1:0]           client_r_valid;
  logic     [   NCLIENT-1:0]           client_b_valid;
  logic                                mgr_ar;
  logic                                mgr_aw;
  logic                                mgr_w;
  logic                                mgr_r;
  logic                                mgr_b;
  logic     [      IdxW-1:0]           ar_client;
  logic     [      IdxW-1:0]           aw_client;
  logic     [      IdxW-1:0]           w_client;
  logic     [    CountW-1:0]           outstanding;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Clients hold a request until it is taken
  always_comb begin
    for (int client = 0; client < NCLIENT; client++) begin
      if (ar_wait_q[client]) assume (ar_valid_i[client]);
      if (aw_wait_q[client]) assume (aw_valid_i[client]);
      if (w_wait_q[client]) assume (w_valid_i[client]);
    end
  end

  // The subordinate answers only bursts it has been given, writes after their data
  always_comb begin
    if (r_valid_i) begin
      assume (32'(r_id_i) < NCLIENT);
      assume (ar_issued_q[r_id_i] != r_done_q[r_id_i]);
    end
    if (b_valid_i) begin
      assume (32'(b_id_i) < NCLIENT);
      assume (aw_issued_q[b_id_i] != b_done_q[b_id_i]);
      assume (w_bursts_q[b_id_i] != b_done_q[b_id_i]);
    end
  end

  // Tag every request with its client and its number; client k writes k[0] + 1 beats
  always_comb begin
    for (int client = 0; client < NCLIENT; client++) begin
      client_req[client]          = '0;
      client_req[client].ar.addr  = AXI_ADDR_W'({client[IdxW-1:0], ar_taken_q[client]});
      client_req[client].ar_valid = ar_valid_i[client];
      client_req[client].aw.addr  = AXI_ADDR_W'({client[IdxW-1:0], aw_taken_q[client]});
      client_req[client].aw.len   = AXI_LEN_W'(client[0]);
      client_req[client].aw_valid = aw_valid_i[client];
      client_req[client].w.data   = AXI_DATA_W'({client[IdxW-1:0], w_sent_q[client]});
      client_req[client].w.last   = w_beat_q[client] == client[0];
      client_req[client].w_valid  = w_valid_i[client];
      client_req[client].r_ready  = r_ready_i[client];
      client_req[client].b_ready  = b_ready_i[client];
    end
  end

  always_comb begin
    mgr_rsp          = '0;
    mgr_rsp.ar_ready = ar_ready_i;
    mgr_rsp.aw_ready = aw_ready_i;
    mgr_rsp.w_ready  = w_ready_i;
    mgr_rsp.r_valid  = r_valid_i;
    mgr_rsp.r.id     = AXI_ID_W'(r_id_i);
    mgr_rsp.r.last   = r_last_i;
    mgr_rsp.r.data   = AXI_DATA_W'(r_data_i);
    mgr_rsp.b_valid  = b_valid_i;
    mgr_rsp.b.id     = AXI_ID_W'(b_id_i);
    mgr_rsp.b.resp   = b_resp_i;
  end

  mvr_axi_shared #(
      .NCLIENT     (NCLIENT),
      .FAVOURED    (2),
      .FAVOUR_LIMIT(3)
  ) dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .client_req_i  (client_req),
      .client_rsp_o  (client_rsp),
      .mgr_req_o     (mgr_req),
      .mgr_rsp_i     (mgr_rsp),
      .rsp_timeout_i (32'd0),
      .timeout_o     (),
      .ar_accepted_o (),
      .aw_presented_o()
  );

  // Handshakes on both sides
  always_comb begin
    for (int client = 0; client < NCLIENT; client++) begin
      client_ar[client]      = ar_valid_i[client] && client_rsp[client].ar_ready;
      client_aw[client]      = aw_valid_i[client] && client_rsp[client].aw_ready;
      client_w[client]       = w_valid_i[client] && client_rsp[client].w_ready;
      client_r_valid[client] = client_rsp[client].r_valid;
      client_b_valid[client] = client_rsp[client].b_valid;
      client_r[client]       = client_r_valid[client] && r_ready_i[client];
      client_b[client]       = client_b_valid[client] && b_ready_i[client];
    end
  end

  assign mgr_ar     = mgr_req.ar_valid && ar_ready_i;
  assign mgr_aw     = mgr_req.aw_valid && aw_ready_i;
  assign mgr_w      = mgr_req.w_valid && w_ready_i;
  assign mgr_r      = r_valid_i && mgr_req.r_ready;
  assign mgr_b      = b_valid_i && mgr_req.b_ready;
  assign ar_client  = mgr_req.ar.addr[CountW+:IdxW];
  assign aw_client  = mgr_req.aw.addr[CountW+:IdxW];
  assign w_client   = mgr_req.w.data[CountW+:IdxW];
  assign order_head = order_q[0];

  // Expect the held beat first, else the beat the port takes
  assign r_expect       = r_count_q != '0 ? r_held_q : mgr_rsp.r;
  assign r_expect_valid = r_count_q != '0 || mgr_r;
  assign b_expect       = b_count_q != '0 ? b_held_q : mgr_rsp.b;
  assign b_expect_valid = b_count_q != '0 || mgr_b;

  // Bursts the manager port has issued and not yet seen answered
  always_comb begin
    outstanding = '0;
    for (int client = 0; client < NCLIENT; client++) begin
      outstanding = outstanding + (ar_issued_q[client] - r_done_q[client]) +
          (aw_issued_q[client] - b_done_q[client]);
    end
  end

  // Count every handshake
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ar_taken_q    <= '0;
      aw_taken_q    <= '0;
      w_sent_q      <= '0;
      w_beat_q      <= '0;
      ar_wait_q     <= '0;
      aw_wait_q     <= '0;
      w_wait_q      <= '0;
      ar_issued_q   <= '0;
      aw_issued_q   <= '0;
      w_issued_q    <= '0;
      w_bursts_q    <= '0;
      r_done_q      <= '0;
      b_done_q      <= '0;
      order_count_q <= '0;
      r_count_q     <= '0;
      b_count_q     <= '0;
    end else begin
      r_count_q <= r_count_q + 2'(mgr_r) - 2'(client_r != '0);
      b_count_q <= b_count_q + 2'(mgr_b) - 2'(client_b != '0);
      if (mgr_r && (r_count_q != '0 || client_r == '0)) r_held_q <= mgr_rsp.r;
      if (mgr_b && (b_count_q != '0 || client_b == '0)) b_held_q <= mgr_rsp.b;

      for (int client = 0; client < NCLIENT; client++) begin
        ar_wait_q[client] <= ar_valid_i[client] && !client_rsp[client].ar_ready;
        aw_wait_q[client] <= aw_valid_i[client] && !client_rsp[client].aw_ready;
        w_wait_q[client]  <= w_valid_i[client] && !client_rsp[client].w_ready;
        if (client_ar[client]) ar_taken_q[client] <= ar_taken_q[client] + 1'b1;
        if (client_aw[client]) aw_taken_q[client] <= aw_taken_q[client] + 1'b1;
        if (client_w[client]) begin
          w_sent_q[client] <= w_sent_q[client] + 1'b1;
          w_beat_q[client] <= client_req[client].w.last ? 1'b0 : 1'b1;
        end
      end
      if (mgr_ar)
        ar_issued_q[mgr_req.ar.id[IdxW-1:0]] <= ar_issued_q[mgr_req.ar.id[IdxW-1:0]] + 1'b1;
      if (mgr_aw)
        aw_issued_q[mgr_req.aw.id[IdxW-1:0]] <= aw_issued_q[mgr_req.aw.id[IdxW-1:0]] + 1'b1;
      if (mgr_w) begin
        w_issued_q[order_head] <= w_issued_q[order_head] + 1'b1;
        if (mgr_req.w.last) w_bursts_q[order_head] <= w_bursts_q[order_head] + 1'b1;
      end
      if (mgr_r && r_last_i) r_done_q[r_id_i] <= r_done_q[r_id_i] + 1'b1;
      if (mgr_b) b_done_q[b_id_i] <= b_done_q[b_id_i] + 1'b1;

      // Keep the grant order of write bursts
      if (mgr_w && mgr_req.w.last) begin
        for (int slot = 0; slot < OrderDepth - 1; slot++) order_q[slot] <= order_q[slot+1];
      end
      for (int client = 0; client < NCLIENT; client++) begin
        if (client_aw[client]) begin
          order_q[OrderW'(order_count_q)-OrderW'(mgr_w&&mgr_req.w.last)] <= IdxW'(client);
        end
      end
      order_count_q <= order_count_q + (OrderW + 1)'(client_aw != '0) -
          (OrderW + 1)'(mgr_w && mgr_req.w.last);
    end
  end

  for (genvar client = 0; client < NCLIENT; client++) begin : g_client
    // Each accepted address leaves the manager port once, in order, with its own ID
    ap_ar_count :
    assert property (@(posedge clk_i)
        !rst_ni || ar_taken_q[client] - ar_issued_q[client] ==
        CountW'(mgr_req.ar_valid && mgr_req.ar.id == AXI_ID_W'(client)));
    ap_aw_count :
    assert property (@(posedge clk_i)
        !rst_ni || aw_taken_q[client] - aw_issued_q[client] ==
        CountW'(mgr_req.aw_valid && mgr_req.aw.id == AXI_ID_W'(client)));

    // Each write beat taken from a client leaves the port in the same cycle
    ap_w_pass :
    assert property (@(posedge clk_i)
        !rst_ni || client_w[client] == (mgr_w && order_count_q != '0 &&
        order_head == IdxW'(client)));

    // The held response, or else the one the port takes, goes to the client its ID names
    ap_r_route :
    assert property (@(posedge clk_i)
        !rst_ni || client_r_valid[client] == (r_expect_valid && r_expect.id == AXI_ID_W'(client)));
    ap_r_data :
    assert property (@(posedge clk_i)
        !rst_ni || !client_r_valid[client] || client_rsp[client].r == r_expect);
    ap_b_route :
    assert property (@(posedge clk_i)
        !rst_ni || client_b_valid[client] == (b_expect_valid && b_expect.id == AXI_ID_W'(client)));
    ap_b_data :
    assert property (@(posedge clk_i)
        !rst_ni || !client_b_valid[client] || client_rsp[client].b == b_expect);
  end

  // Issued addresses carry the client's own ID and its next number
  ap_ar_id :
  assert property (@(posedge clk_i)
      !rst_ni || !mgr_req.ar_valid || (mgr_req.ar.id == AXI_ID_W'(ar_client) &&
      mgr_req.ar.addr[CountW-1:0] == ar_issued_q[ar_client]));
  ap_aw_id :
  assert property (@(posedge clk_i)
      !rst_ni || !mgr_req.aw_valid || (mgr_req.aw.id == AXI_ID_W'(aw_client) &&
      mgr_req.aw.addr[CountW-1:0] == aw_issued_q[aw_client]));

  // Write data follows the grant order, beat by beat
  ap_w_order :
  assert property (@(posedge clk_i)
      !rst_ni || !mgr_req.w_valid || (order_count_q != '0 && w_client == order_head &&
      mgr_req.w.data[CountW-1:0] == w_issued_q[order_head]));
  ap_order_room :
  assert property (@(posedge clk_i) !rst_ni || 32'(order_count_q) < OrderDepth);

  // At most one response is held per channel, and the port's ready is low while it is
  ap_r_hold :
  assert property (@(posedge clk_i)
      !rst_ni || (r_count_q <= 2'd1 && !(mgr_req.r_ready && r_count_q != '0)));
  ap_b_hold :
  assert property (@(posedge clk_i)
      !rst_ni || (b_count_q <= 2'd1 && !(mgr_req.b_ready && b_count_q != '0)));

  // Each response is taken by one client
  ap_r_once :
  assert property (@(posedge clk_i) !rst_ni || (client_r & (client_r - 1'b1)) == '0);
  ap_b_once :
  assert property (@(posedge clk_i) !rst_ni || (client_b & (client_b - 1'b1)) == '0);

  cp_reorder :
  cover property (@(posedge clk_i)
      rst_ni && mgr_r && r_last_i && r_id_i == '0 && ar_issued_q[1] != r_done_q[1]);
  cp_full :
  cover property (@(posedge clk_i) rst_ni && 32'(outstanding) == MaxOutstanding);

endmodule
