// Shared manager routing and order checks

module mvr_axi_shared_check #(
    parameter int unsigned NCLIENT = 8,
    localparam int unsigned IdxW = $clog2(NCLIENT)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input mvr_pkg::axi_req_t client_req_i[NCLIENT],
    input mvr_pkg::axi_rsp_t client_rsp_o[NCLIENT],
    input mvr_pkg::axi_req_t mgr_req_o,
    input mvr_pkg::axi_rsp_t mgr_rsp_i
);

  import mvr_pkg::*;

  localparam int unsigned CountW = 4;
  localparam int unsigned OrderDepth = 8;
  localparam int unsigned OrderW = $clog2(OrderDepth);

  // Client and port handshakes
  logic [NCLIENT-1:0] client_ar;
  logic [NCLIENT-1:0] client_aw;
  logic [NCLIENT-1:0] client_w;
  logic [NCLIENT-1:0] client_r;
  logic [NCLIENT-1:0] client_b;
  logic [NCLIENT-1:0] client_r_valid;
  logic [NCLIENT-1:0] client_b_valid;
  logic               mgr_ar;
  logic               mgr_aw;
  logic               mgr_w;
  logic               mgr_r;
  logic               mgr_b;

  always_comb begin
    for (int client = 0; client < NCLIENT; client++) begin
      client_ar[client]      = client_req_i[client].ar_valid && client_rsp_o[client].ar_ready;
      client_aw[client]      = client_req_i[client].aw_valid && client_rsp_o[client].aw_ready;
      client_w[client]       = client_req_i[client].w_valid && client_rsp_o[client].w_ready;
      client_r_valid[client] = client_rsp_o[client].r_valid;
      client_b_valid[client] = client_rsp_o[client].b_valid;
      client_r[client]       = client_r_valid[client] && client_req_i[client].r_ready;
      client_b[client]       = client_b_valid[client] && client_req_i[client].b_ready;
    end
  end

  assign mgr_ar = mgr_req_o.ar_valid && mgr_rsp_i.ar_ready;
  assign mgr_aw = mgr_req_o.aw_valid && mgr_rsp_i.aw_ready;
  assign mgr_w  = mgr_req_o.w_valid && mgr_rsp_i.w_ready;
  assign mgr_r  = mgr_rsp_i.r_valid && mgr_req_o.r_ready;
  assign mgr_b  = mgr_rsp_i.b_valid && mgr_req_o.b_ready;

  // Addresses taken from each client and not yet issued, with the last one taken
  logic    [   NCLIENT-1:0][CountW-1:0] ar_held_q;
  logic    [   NCLIENT-1:0][CountW-1:0] aw_held_q;
  axi_ax_t                              ar_taken_q    [NCLIENT];
  axi_ax_t                              aw_taken_q    [NCLIENT];
  axi_ax_t                              ar_expect;
  axi_ax_t                              aw_expect;
  logic    [      IdxW-1:0]             ar_client;
  logic    [      IdxW-1:0]             aw_client;

  // Grant order of write bursts
  logic    [OrderDepth-1:0][  IdxW-1:0] order_q;
  logic    [    OrderW-1:0]             order_rd_q;
  logic    [    OrderW-1:0]             order_wr_q;
  logic    [      OrderW:0]             order_count_q;
  logic    [      IdxW-1:0]             order_head;

  assign ar_client  = mgr_req_o.ar.id[IdxW-1:0];
  assign aw_client  = mgr_req_o.aw.id[IdxW-1:0];
  assign order_head = order_q[order_rd_q];

  always_comb begin
    ar_expect    = ar_taken_q[ar_client];
    ar_expect.id = AXI_ID_W'(ar_client);
    aw_expect    = aw_taken_q[aw_client];
    aw_expect.id = AXI_ID_W'(aw_client);
  end

  // Response taken at the port and not yet by a client
  axi_r_t       r_held_q;
  axi_b_t       b_held_q;
  logic   [1:0] r_count_q;
  logic   [1:0] b_count_q;
  axi_r_t       r_expect;
  axi_b_t       b_expect;
  logic         r_expect_valid;
  logic         b_expect_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_count_q <= '0;
      b_count_q <= '0;
    end else begin
      r_count_q <= r_count_q + 2'(mgr_r) - 2'(client_r != '0);
      b_count_q <= b_count_q + 2'(mgr_b) - 2'(client_b != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (mgr_r && (r_count_q != '0 || client_r == '0)) r_held_q <= mgr_rsp_i.r;
    if (mgr_b && (b_count_q != '0 || client_b == '0)) b_held_q <= mgr_rsp_i.b;
  end

  // Expect the held beat first, else the beat the port takes
  assign r_expect       = r_count_q != '0 ? r_held_q : mgr_rsp_i.r;
  assign r_expect_valid = r_count_q != '0 || mgr_r;
  assign b_expect       = b_count_q != '0 ? b_held_q : mgr_rsp_i.b;
  assign b_expect_valid = b_count_q != '0 || mgr_b;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_held_q     <= '0;
      aw_held_q     <= '0;
      order_rd_q    <= '0;
      order_wr_q    <= '0;
      order_count_q <= '0;
    end else begin
      for (int client = 0; client < NCLIENT; client++) begin
        ar_held_q[client] <= ar_held_q[client] + CountW'(client_ar[client]) -
            CountW'(mgr_ar && ar_client == IdxW'(client));
        aw_held_q[client] <= aw_held_q[client] + CountW'(client_aw[client]) -
            CountW'(mgr_aw && aw_client == IdxW'(client));
        if (client_ar[client]) ar_taken_q[client] <= client_req_i[client].ar;
        if (client_aw[client]) aw_taken_q[client] <= client_req_i[client].aw;
        if (client_aw[client]) begin
          order_q[order_wr_q] <= IdxW'(client);
          order_wr_q <= order_wr_q + 1'b1;
        end
      end
      if (mgr_w && mgr_req_o.w.last) order_rd_q <= order_rd_q + 1'b1;
      order_count_q <= order_count_q + (OrderW + 1)'(client_aw != '0) -
          (OrderW + 1)'(mgr_w && mgr_req_o.w.last);
    end
  end

  for (genvar client = 0; client < NCLIENT; client++) begin : g_client
    // Issue each address a client hands over once, with the client's own ID
    a_ar_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        ar_held_q[client] == CountW'(mgr_req_o.ar_valid && ar_client == IdxW'(client)))
    else $error("client %0d read addresses taken and issued differ", client);

    a_aw_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        aw_held_q[client] == CountW'(mgr_req_o.aw_valid && aw_client == IdxW'(client)))
    else $error("client %0d write addresses taken and issued differ", client);

    // Pass each write beat taken from a client to the port in the same cycle
    a_w_pass :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        client_w[client] == (mgr_w && order_count_q != '0 && order_head == IdxW'(client)))
    else $error("client %0d write beat not passed in grant order", client);

    // Offer the held response, or the one on the port, to the client its ID names
    a_r_route :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        client_r_valid[client] == (r_expect_valid && r_expect.id == AXI_ID_W'(client)))
    else $error("read response routed wrongly at client %0d", client);

    a_r_data :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        client_r_valid[client] |-> client_rsp_o[client].r == r_expect)
    else $error("read response changed on its way to client %0d", client);

    a_b_route :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        client_b_valid[client] == (b_expect_valid && b_expect.id == AXI_ID_W'(client)))
    else $error("write response routed wrongly at client %0d", client);

    a_b_data :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        client_b_valid[client] |-> client_rsp_o[client].b == b_expect)
    else $error("write response changed on its way to client %0d", client);
  end

  // Issue addresses with the client's ID and the payload it handed over
  a_ar_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mgr_req_o.ar_valid |-> 32'(mgr_req_o.ar.id) < NCLIENT && mgr_req_o.ar == ar_expect)
  else $error("read address issued with the wrong ID or payload");

  a_aw_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mgr_req_o.aw_valid |-> 32'(mgr_req_o.aw.id) < NCLIENT && mgr_req_o.aw == aw_expect)
  else $error("write address issued with the wrong ID or payload");

  // Send write data in grant order, beat by beat
  a_w_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mgr_req_o.w_valid |-> order_count_q != '0 && client_req_i[order_head].w_valid &&
      mgr_req_o.w == client_req_i[order_head].w)
  else $error("write data not from the oldest granted burst");

  a_order_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(order_count_q) < OrderDepth)
  else $error("too many write bursts granted ahead of their data");

  // Hold at most one response per channel, with the port's ready low while it is held
  a_r_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_count_q <= 2'd1 && !(mgr_req_o.r_ready && r_count_q != '0))
  else $error("read response taken at the port while one is held");

  a_b_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_count_q <= 2'd1 && !(mgr_req_o.b_ready && b_count_q != '0))
  else $error("write response taken at the port while one is held");

  // Hand each response to one client
  a_r_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(client_r))
  else $error("read response taken at more than one client");

  a_b_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(client_b))
  else $error("write response taken at more than one client");

endmodule

bind mvr_axi_shared mvr_axi_shared_check #(
    .NCLIENT(NCLIENT)
) u_axi_shared_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .client_req_i(client_req_i),
    .client_rsp_o(client_rsp_o),
    .mgr_req_o   (mgr_req_o),
    .mgr_rsp_i   (mgr_rsp_i)
);
