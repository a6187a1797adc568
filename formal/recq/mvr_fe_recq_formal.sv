// Record queue proof harness

module mvr_fe_recq_formal #(
    parameter int unsigned REC_DEPTH = 3,
    localparam int unsigned NumPost = 3,
    localparam int unsigned PtrW = REC_DEPTH > 1 ? $clog2(REC_DEPTH) : 1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         ring_reset_i,
    input logic                         alloc_valid_i,
    input logic                         desc_accepted_i,
    input logic [NumPost-1:0]           post_valid_i,
    input logic [NumPost-1:0][PtrW-1:0] post_index_i,
    input logic                         aw_ready_i,
    input logic                         w_ready_i,
    input logic                         b_valid_i
);

  import mvr_pkg::*;

  localparam int unsigned SeqW = PtrW + 2;  // acceptance numbers wrap well beyond the depth
  localparam int unsigned GapW = $clog2(NumPost + 2);

  localparam cfg_t Cfg = '{
      npipe: CFG_DEFAULT.npipe,
      strip_w: CFG_DEFAULT.strip_w,
      max_dim: CFG_DEFAULT.max_dim,
      vox_outstanding: CFG_DEFAULT.vox_outstanding,
      rob_depth: CFG_DEFAULT.rob_depth,
      rec_depth: REC_DEPTH,
      shr_outstanding: CFG_DEFAULT.shr_outstanding
  };

  typedef logic [SeqW-1:0] seq_t;

  logic                               started_q = 1'b0;
  logic                               alloc_ready;
  rec_idx_t                           alloc_index;
  logic                               post_valid       [NumPost];
  fe_done_t                           post             [NumPost];
  axi_req_t                           axi_req;
  axi_rsp_t                           axi_rsp;
  logic     [          3:0]           count;
  logic                               written;

  seq_t                               accepted_q;
  seq_t                               expect_q;
  logic     [REC_DEPTH-1:0]           busy_q;
  logic     [REC_DEPTH-1:0]           posted_q;
  logic     [REC_DEPTH-1:0][SeqW-1:0] seq_q;
  logic     [  NumPost-1:0][GapW-1:0] gap_q;
  logic                               aw_done_q;
  logic     [          1:0]           beats_q;
  logic                               b_fire_q;
  logic                               start_wait_q;
  logic     [         PtrW-1:0]         start_entry_q;
  logic                               aw_waiting_q;
  logic                               rec_presented;

  logic                               alloc;
  logic                               aw_fire;
  logic                               w_fire;
  logic                               b_fire;
  logic                               head_posted;
  seq_t                               held;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Post each entry once, after its allocation, from a source that has been quiet
  always_comb begin
    for (int source = 0; source < NumPost; source++) begin
      if (post_valid_i[source]) begin
        assume (32'(post_index_i[source]) < REC_DEPTH);
        assume (busy_q[post_index_i[source]] && !posted_q[post_index_i[source]]);
        assume (gap_q[source] == '0);
        for (int other = 0; other < source; other++) begin
          assume (!post_valid_i[other] || post_index_i[other] != post_index_i[source]);
        end
      end
    end
  end

  // Accept the descriptor read of the newest entry once, before any result is posted for it
  always_comb begin
    if (desc_accepted_i) assume (start_wait_q);
    for (int source = 0; source < NumPost; source++) begin
      if (post_valid_i[source] && start_wait_q) assume (post_index_i[source] != start_entry_q);
    end
  end

  // The record address is first valid at the queue's own port
  assign rec_presented = axi_req.aw_valid && !aw_waiting_q;

  // Answer a write only once its address and both beats are taken
  always_comb begin
    if (b_valid_i) assume (aw_done_q && beats_q == 2'd2);
  end

  // Post the acceptance number as the job ID
  always_comb begin
    for (int source = 0; source < NumPost; source++) begin
      post_valid[source]  = post_valid_i[source];
      post[source]        = '0;
      post[source].index  = rec_idx_t'(post_index_i[source]);
      post[source].job_id = job_id_t'(seq_q[post_index_i[source]]);
      post[source].status = ST_OK;
    end
  end

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.aw_ready = aw_ready_i;
    axi_rsp.w_ready  = w_ready_i;
    axi_rsp.b_valid  = b_valid_i;
    axi_rsp.b.id     = AXI_ID_W'(7);
  end

  mvr_fe_recq #(
      .CFG     (Cfg),
      .NUM_POST(NumPost)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rec_base_i      ('0),
      .ring_size_i     (16'hFFFF),
      .ring_reset_i    (ring_reset_i),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_ready_o   (alloc_ready),
      .alloc_slot_i    (16'(accepted_q)),
      .alloc_index_o   (alloc_index),
      .desc_accepted_i (desc_accepted_i),
      .rec_presented_i (rec_presented),
      .post_valid_i    (post_valid),
      .post_i          (post),
      .axi_req_o       (axi_req),
      .axi_rsp_i       (axi_rsp),
      .tail_o          (),
      .count_o         (count),
      .record_written_o(written),
      .irq_set_o       (),
      .ecc_evt_o       ()
  );

  assign alloc   = alloc_valid_i && alloc_ready;
  assign aw_fire = axi_req.aw_valid && aw_ready_i;
  assign w_fire  = axi_req.w_valid && w_ready_i;
  assign b_fire  = b_valid_i && axi_req.b_ready;
  assign held    = accepted_q - expect_q;

  // Find whether the oldest unwritten job has its result
  always_comb begin
    head_posted = 1'b0;
    for (int entry = 0; entry < REC_DEPTH; entry++) begin
      if (busy_q[entry] && posted_q[entry] && seq_q[entry] == expect_q) head_posted = 1'b1;
    end
  end

  // Track entries, sources and the write in progress
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      accepted_q <= '0;
      expect_q   <= '0;
      busy_q     <= '0;
      posted_q   <= '0;
      gap_q      <= '0;
      aw_done_q  <= 1'b0;
      beats_q    <= '0;
      b_fire_q   <= 1'b0;
      start_wait_q <= 1'b0;
      aw_waiting_q <= 1'b0;
    end else begin
      b_fire_q <= b_fire;
      aw_waiting_q <= axi_req.aw_valid && !aw_ready_i;
      if (alloc) begin
        start_wait_q  <= 1'b1;
        start_entry_q <= PtrW'(alloc_index);
      end else if (desc_accepted_i) begin
        start_wait_q <= 1'b0;
      end
      if (alloc) begin
        accepted_q                   <= accepted_q + 1'b1;
        busy_q[PtrW'(alloc_index)]   <= 1'b1;
        posted_q[PtrW'(alloc_index)] <= 1'b0;
        seq_q[PtrW'(alloc_index)]    <= accepted_q;
      end
      for (int source = 0; source < NumPost; source++) begin
        if (post_valid_i[source]) begin
          posted_q[post_index_i[source]] <= 1'b1;
          gap_q[source]                  <= GapW'(NumPost + 1);
        end else if (gap_q[source] != '0) begin
          gap_q[source] <= gap_q[source] - 1'b1;
        end
      end
      if (aw_fire) aw_done_q <= 1'b1;
      if (w_fire) beats_q <= beats_q + 1'b1;
      if (b_fire) begin
        expect_q  <= expect_q + 1'b1;
        aw_done_q <= 1'b0;
        beats_q   <= '0;
        for (int entry = 0; entry < REC_DEPTH; entry++) begin
          if (busy_q[entry] && seq_q[entry] == expect_q) busy_q[entry] <= 1'b0;
        end
      end
    end
  end

  // Records go out in acceptance order, each once, with the result of its own entry
  ap_order :
  assert property (@(posedge clk_i)
      !rst_ni || !axi_req.aw_valid || axi_req.aw.addr == AXI_ADDR_W'({expect_q, 5'h00}));
  ap_payload :
  assert property (@(posedge clk_i)
      !rst_ni || !axi_req.w_valid || axi_req.w.last ||
      axi_req.w.data[15:0] == 16'(expect_q));
  ap_ready :
  assert property (@(posedge clk_i) !rst_ni || !axi_req.aw_valid || head_posted);
  ap_one_address :
  assert property (@(posedge clk_i) !rst_ni || !aw_fire || !aw_done_q);
  ap_two_beats :
  assert property (@(posedge clk_i) !rst_ni || !w_fire || beats_q != 2'd2);
  ap_last :
  assert property (@(posedge clk_i)
      !rst_ni || !axi_req.w_valid || axi_req.w.last == (beats_q == 2'd1));
  ap_written :
  assert property (@(posedge clk_i) !rst_ni || written == b_fire_q);

  // Occupancy matches the jobs accepted and not yet written
  ap_count :
  assert property (@(posedge clk_i) !rst_ni || SeqW'(count) == held);
  ap_room :
  assert property (@(posedge clk_i)
      !rst_ni || alloc_ready == (32'(held) < REC_DEPTH && !start_wait_q));

  // Follow the queue's entries, results and write, so that induction closes
  localparam int unsigned ResultW = $bits(fe_done_t) - REC_IDX_W;
  localparam int unsigned AcceptW = 16 + 64;

  typedef enum logic [1:0] {
    RecIdle,
    RecRead,
    RecSend,
    RecResp
  } rec_state_e;

  rec_state_e state;
  logic [PtrW-1:0] head;
  logic [PtrW-1:0] tail;
  logic [31:0] reads;

  assign state = rec_state_e'(dut.state_q);
  assign head  = dut.head_ptr_q;
  assign tail  = PtrW'((32'(head) + 32'(dut.count_q)) % REC_DEPTH);
  assign reads = $countones(dut.u_result.valid_q);

  function automatic logic [PtrW-1:0] place_of(logic [PtrW-1:0] entry);
    return PtrW'((32'(entry) + REC_DEPTH - 32'(head)) % REC_DEPTH);
  endfunction

  ap_link_pointers :
  assert property (@(posedge clk_i)
      !rst_ni || (32'(head) < REC_DEPTH && 32'(dut.alloc_ptr_q) < REC_DEPTH &&
                  32'(dut.count_q) <= REC_DEPTH));
  ap_link_tail :
  assert property (@(posedge clk_i) !rst_ni || dut.alloc_ptr_q == tail);
  ap_link_idle :
  assert property (@(posedge clk_i)
      !rst_ni || state != RecIdle ||
      (!aw_done_q && beats_q == '0 && dut.u_result.valid_q == '0 && dut.u_accept.valid_q == '0));
  ap_link_read :
  assert property (@(posedge clk_i)
      !rst_ni || state != RecRead || (!aw_done_q && beats_q == '0 && reads == 1 &&
                                      dut.u_accept.valid_q == dut.u_result.valid_q));
  ap_link_send :
  assert property (@(posedge clk_i)
      !rst_ni || state != RecSend || (aw_done_q == dut.aw_sent_q &&
                                      32'(beats_q) == 32'(dut.w_beat_q) + 32'(dut.w_sent_q) &&
                                      (!dut.w_sent_q || dut.w_beat_q) &&
                                      dut.u_result.valid_q == '0));
  ap_link_resp :
  assert property (@(posedge clk_i)
      !rst_ni || state != RecResp || (aw_done_q && beats_q == 2'd2 && dut.u_result.valid_q == '0));
  ap_link_start :
  assert property (@(posedge clk_i)
      !rst_ni || (dut.start_wait_q == start_wait_q && (!start_wait_q || (
      32'(start_entry_q) < REC_DEPTH && dut.start_ptr_q == start_entry_q &&
      busy_q[start_entry_q] && !posted_q[start_entry_q] &&
      !dut.done_q[start_entry_q] && dut.start_slot_q == 16'(seq_q[start_entry_q]) &&
      32'(place_of(start_entry_q)) + 1 == 32'(dut.count_q)))));
  ap_link_counted :
  assert property (@(posedge clk_i)
      !rst_ni || (state == RecSend ? (!(dut.aw_sent_q || aw_waiting_q) || dut.counted_q) :
                  !aw_waiting_q));
  ap_link_head :
  assert property (@(posedge clk_i)
      !rst_ni || state == RecIdle || (busy_q[head] && dut.done_q[head] && seq_q[head] == expect_q));

  for (genvar entry = 0; entry < REC_DEPTH; entry++) begin : g_entry
    logic [PtrW-1:0] place;
    logic [ResultW-1:0] result;
    logic [AcceptW-1:0] accept;
    logic [NumPost-1:0] holders;
    logic [31:0] holder_count;

    assign place = PtrW'((entry + REC_DEPTH - 32'(head)) % REC_DEPTH);
    assign result = dut.u_result.words[entry];
    assign accept = dut.u_accept.words[entry];
    assign holder_count = $countones(holders);

    for (genvar source = 0; source < NumPost; source++) begin : g_holder
      fe_done_t held_post;

      assign held_post = dut.pending_data_q[source];
      assign holders[source] = dut.pending_q[source] && 32'(held_post.index) == entry;
    end

    ap_entry_busy :
    assert property (@(posedge clk_i) !rst_ni || busy_q[entry] == (32'(place) < 32'(dut.count_q)));
    ap_entry_seq :
    assert property (@(posedge clk_i)
        !rst_ni || !busy_q[entry] || seq_q[entry] == expect_q + SeqW'(place));
    ap_entry_slot :
    assert property (@(posedge clk_i)
        !rst_ni || !busy_q[entry] || (start_wait_q && 32'(start_entry_q) == entry) ||
        accept[AcceptW-1-:16] == 16'(seq_q[entry]));
    ap_entry_done :
    assert property (@(posedge clk_i)
        !rst_ni || !dut.done_q[entry] || (
        busy_q[entry] && posted_q[entry] && holders == '0 &&
        result[ResultW-1-:16] == 16'(seq_q[entry])));
    ap_entry_pending :
    assert property (@(posedge clk_i)
        !rst_ni || !busy_q[entry] || !posted_q[entry] || dut.done_q[entry] || holder_count == 1);
    ap_entry_unposted :
    assert property (@(posedge clk_i) !rst_ni || (busy_q[entry] && posted_q[entry]) || holders == '0);
  end

  for (genvar source = 0; source < NumPost; source++) begin : g_source
    fe_done_t held_post;

    assign held_post = dut.pending_data_q[source];

    ap_source_post :
    assert property (@(posedge clk_i)
        !rst_ni || !dut.pending_q[source] || (
        32'(held_post.index) < REC_DEPTH && held_post.job_id == 16'(seq_q[held_post.index])));
  end

  cp_full_wrap :
  cover property (@(posedge clk_i) rst_ni && b_fire && 32'(held) == REC_DEPTH &&
      expect_q == seq_t'(REC_DEPTH));

endmodule
