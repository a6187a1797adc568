// Record queue order and write checks

module mvr_fe_recq_check #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    parameter int unsigned NUM_POST = 4,
    localparam int unsigned Depth = CFG.rec_depth,
    localparam int unsigned PtrW = Depth > 1 ? $clog2(Depth) : 1
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input mvr_pkg::axi_addr_t        rec_base_i,
    input logic                      alloc_valid_i,
    input logic                      alloc_ready_o,
    input logic               [15:0] alloc_slot_i,
    input mvr_pkg::rec_idx_t         alloc_index_o,
    input logic                      desc_accepted_i,
    input logic                      rec_presented_i,
    input logic                      post_valid_i    [NUM_POST],
    input mvr_pkg::fe_done_t         post_i          [NUM_POST],
    input mvr_pkg::axi_req_t         axi_req_o,
    input mvr_pkg::axi_rsp_t         axi_rsp_i,
    input logic               [ 3:0] count_o,
    input logic                      record_written_o,
    input logic                      entry_read,
    input logic                      entry_uncorr
);

  import mvr_pkg::*;

  localparam int unsigned HeldW = PtrW + 2;

  // Slot, posted result and job of each entry
  logic    [     15:0] slot_q     [Depth];
  job_id_t             job_q      [Depth];
  logic    [Depth-1:0] posted_q;

  // Entries in allocation order, and the write in progress
  logic    [ PtrW-1:0] order_q    [Depth];
  logic    [ PtrW-1:0] order_wr_q;
  logic    [ PtrW-1:0] order_rd_q;
  logic    [HeldW-1:0] held_q;
  logic                aw_done_q;
  logic    [      1:0] beats_q;
  logic                b_fire_q;
  logic                uncorr_q;
  logic                start_wait_q;
  logic    [ PtrW-1:0] start_entry_q;
  logic    [     63:0] cycle_q;
  logic    [     63:0] start_at_q [Depth];
  logic    [     63:0] presented_at_q;
  logic    [ PtrW-1:0] head;
  logic                alloc;
  logic                aw_fire;
  logic                w_fire;
  logic                b_fire;

  assign alloc   = alloc_valid_i && alloc_ready_o;
  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire  = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign b_fire  = axi_rsp_i.b_valid && axi_req_o.b_ready;
  assign head    = order_q[order_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_q   <= '0;
      order_wr_q <= '0;
      order_rd_q <= '0;
      held_q     <= '0;
      aw_done_q  <= 1'b0;
      beats_q    <= '0;
      b_fire_q   <= 1'b0;
      uncorr_q   <= 1'b0;
      start_wait_q <= 1'b0;
      cycle_q      <= '0;
    end else begin
      b_fire_q <= b_fire;
      cycle_q  <= cycle_q + 64'd1;

      // Note the port events of each job's cycle count
      if (alloc) begin
        start_wait_q  <= 1'b1;
        start_entry_q <= PtrW'(alloc_index_o);
      end else if (desc_accepted_i) begin
        start_wait_q <= 1'b0;
      end
      if (desc_accepted_i) start_at_q[start_entry_q] <= cycle_q;
      if (rec_presented_i) presented_at_q <= cycle_q;
      if (alloc) begin
        slot_q[PtrW'(alloc_index_o)]   <= alloc_slot_i;
        posted_q[PtrW'(alloc_index_o)] <= 1'b0;
        order_q[order_wr_q]            <= PtrW'(alloc_index_o);
        order_wr_q                     <= 32'(order_wr_q) == Depth - 1 ? '0 : order_wr_q + 1'b1;
      end
      for (int source = 0; source < NUM_POST; source++) begin
        if (post_valid_i[source]) begin
          posted_q[PtrW'(post_i[source].index)] <= 1'b1;
          job_q[PtrW'(post_i[source].index)]    <= post_i[source].job_id;
        end
      end
      held_q <= held_q + HeldW'(alloc) - HeldW'(b_fire);

      // An entry read as uncorrectable may carry any slot and job
      if (entry_read) uncorr_q <= entry_uncorr;
      if (aw_fire) aw_done_q <= 1'b1;
      if (w_fire) beats_q <= beats_q + 1'b1;
      if (b_fire) begin
        aw_done_q  <= 1'b0;
        beats_q    <= '0;
        order_rd_q <= 32'(order_rd_q) == Depth - 1 ? '0 : order_rd_q + 1'b1;
      end
    end
  end

  // Write records in allocation order, each once, with the result of its own entry
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid && !uncorr_q |-> axi_req_o.aw.addr == rec_base_i + {19'h0, slot_q[head], 5'h00})
  else $error("record written to the slot of another entry");

  a_payload :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid && !axi_req_o.w.last && !uncorr_q |-> axi_req_o.w.data[15:0] == job_q[head])
  else $error("record carries the job ID of another entry");

  a_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.aw_valid |-> held_q != '0 && posted_q[head])
  else $error("record written before its result was posted");

  a_one_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |-> !aw_done_q)
  else $error("second record address before the response");

  a_two_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_fire |-> beats_q != 2'd2)
  else $error("third record beat");

  a_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req_o.w_valid |-> axi_req_o.w.last == (beats_q == 2'd1))
  else $error("record last flag not on the second beat");

  a_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_written_o == b_fire_q)
  else $error("record written flag differs from the write response");

  // Keep the occupancy at the entries allocated and not yet written
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) HeldW'(count_o) == held_q)
  else $error("record count differs from allocations less writes");

  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      alloc_ready_o == (32'(held_q) < Depth && !start_wait_q))
  else $error("record allocation ready differs from the room");

  // Count from the descriptor read handshake to the record's first address cycle at the port
  a_start_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_accepted_i |-> start_wait_q)
  else $error("descriptor read accepted with no entry waiting for it");

  a_cycles :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid && axi_req_o.w.last && !uncorr_q |->
      axi_req_o.w.data[63:0] == presented_at_q - start_at_q[head])
  else $error("record cycle count differs from the distance of its port events");

endmodule

bind mvr_fe_recq mvr_fe_recq_check #(
    .CFG     (CFG),
    .NUM_POST(NUM_POST)
) u_recq_check (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .rec_base_i      (rec_base_i),
    .alloc_valid_i   (alloc_valid_i),
    .alloc_ready_o   (alloc_ready_o),
    .alloc_slot_i    (alloc_slot_i),
    .alloc_index_o   (alloc_index_o),
    .desc_accepted_i (desc_accepted_i),
    .rec_presented_i (rec_presented_i),
    .post_valid_i    (post_valid_i),
    .post_i          (post_i),
    .axi_req_o       (axi_req_o),
    .axi_rsp_i       (axi_rsp_i),
    .count_o         (count_o),
    .record_written_o(record_written_o),
    .entry_read      (state_q == REC_READ && result_rvalid),
    .entry_uncorr    (accept_uncorr || result_uncorr)
);
