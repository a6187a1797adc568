// Record queue against its M34 mutant

module mvr_fe_recq_m34_miter #(
    parameter int unsigned REC_DEPTH = 2,
    localparam int unsigned NumPost = 2
) (
    input logic                             clk_i,
    input logic                             rst_ni,
    input mvr_pkg::axi_addr_t               rec_base_i,
    input logic               [       15:0] ring_size_i,
    input logic                             ring_reset_i,
    input logic                             alloc_valid_i,
    input logic                             desc_accepted_i,
    input logic                             rec_presented_i,
    input logic               [       15:0] alloc_slot_i,
    input logic               [NumPost-1:0] post_valid_i,
    input mvr_pkg::fe_done_t  [NumPost-1:0] post_i,
    input mvr_pkg::axi_rsp_t                axi_rsp_i
);

  import mvr_pkg::*;

  localparam cfg_t Cfg = '{
      npipe: CFG_DEFAULT.npipe,
      strip_w: CFG_DEFAULT.strip_w,
      max_dim: CFG_DEFAULT.max_dim,
      vox_outstanding: CFG_DEFAULT.vox_outstanding,
      rob_depth: CFG_DEFAULT.rob_depth,
      rec_depth: REC_DEPTH,
      shr_outstanding: CFG_DEFAULT.shr_outstanding
  };

  typedef struct packed {
    logic                alloc_ready;
    rec_idx_t            alloc_index;
    axi_req_t            axi_req;
    logic [15:0]         tail;
    logic [3:0]          count;
    logic                written;
    logic [IRQ_W-1:0]    irq_set;
    ecc_event_t          ecc_evt;
    job_id_t             ecc_job;
  } outputs_t;

  logic started_q = 1'b0;
  logic post_valid[NumPost];
  fe_done_t post[NumPost];
  outputs_t original;
  outputs_t mutant;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  always_comb begin
    for (int source = 0; source < NumPost; source++) begin
      post_valid[source] = post_valid_i[source];
      post[source]       = post_i[source];
    end
  end

  mvr_fe_recq #(
      .CFG     (Cfg),
      .NUM_POST(NumPost)
  ) u_original (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rec_base_i      (rec_base_i),
      .ring_size_i     (ring_size_i),
      .ring_reset_i    (ring_reset_i),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_ready_o   (original.alloc_ready),
      .alloc_slot_i    (alloc_slot_i),
      .alloc_index_o   (original.alloc_index),
      .desc_accepted_i (desc_accepted_i),
      .rec_presented_i (rec_presented_i),
      .post_valid_i    (post_valid),
      .post_i          (post),
      .axi_req_o       (original.axi_req),
      .axi_rsp_i       (axi_rsp_i),
      .tail_o          (original.tail),
      .count_o         (original.count),
      .record_written_o(original.written),
      .irq_set_o       (original.irq_set),
      .ecc_evt_o       (original.ecc_evt),
      .ecc_job_o       (original.ecc_job)
  );

  mvr_fe_recq_mutant #(
      .CFG     (Cfg),
      .NUM_POST(NumPost)
  ) u_mutant (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .rec_base_i      (rec_base_i),
      .ring_size_i     (ring_size_i),
      .ring_reset_i    (ring_reset_i),
      .alloc_valid_i   (alloc_valid_i),
      .alloc_ready_o   (mutant.alloc_ready),
      .alloc_slot_i    (alloc_slot_i),
      .alloc_index_o   (mutant.alloc_index),
      .desc_accepted_i (desc_accepted_i),
      .rec_presented_i (rec_presented_i),
      .post_valid_i    (post_valid),
      .post_i          (post),
      .axi_req_o       (mutant.axi_req),
      .axi_rsp_i       (axi_rsp_i),
      .tail_o          (mutant.tail),
      .count_o         (mutant.count),
      .record_written_o(mutant.written),
      .irq_set_o       (mutant.irq_set),
      .ecc_evt_o       (mutant.ecc_evt),
      .ecc_job_o       (mutant.ecc_job)
  );

  // Check every output out of reset, and the request payloads while they are valid
  always_comb begin
    if (started_q && rst_ni) begin
      assert (original.alloc_ready == mutant.alloc_ready);
      assert (original.alloc_index == mutant.alloc_index);
      assert (original.axi_req.aw_valid == mutant.axi_req.aw_valid);
      assert (original.axi_req.w_valid == mutant.axi_req.w_valid);
      assert (original.axi_req.b_ready == mutant.axi_req.b_ready);
      assert (original.axi_req.ar_valid == mutant.axi_req.ar_valid);
      assert (original.axi_req.r_ready == mutant.axi_req.r_ready);
      if (original.axi_req.aw_valid) assert (original.axi_req.aw == mutant.axi_req.aw);
      if (original.axi_req.w_valid) assert (original.axi_req.w == mutant.axi_req.w);
      assert (original.tail == mutant.tail);
      assert (original.count == mutant.count);
      assert (original.written == mutant.written);
      assert (original.irq_set == mutant.irq_set);
      assert (original.ecc_evt == mutant.ecc_evt);
      assert (original.ecc_job == mutant.ecc_job);
    end
  end

  // Start both copies from the same contents of the registers and RAM rows that reset
  // leaves alone
  always_comb begin
    if (!started_q) begin
      assume (u_original.record_q == u_mutant.record_q);
      assume (u_original.slot_q == u_mutant.slot_q);
      assume (u_original.start_ptr_q == u_mutant.start_ptr_q);
      assume (u_original.start_slot_q == u_mutant.start_slot_q);
      for (int source = 0; source < NumPost; source++)
        assume (u_original.pending_data_q[source] == u_mutant.pending_data_q[source]);
      for (int row = 0; row < REC_DEPTH; row++) begin
        assume (u_original.u_accept.words[row] == u_mutant.u_accept.words[row]);
        assume (u_original.u_result.words[row] == u_mutant.u_result.words[row]);
      end
      for (int stage = 0; stage < RAM_READ_LATENCY; stage++) begin
        assume (u_original.u_accept.read_q[stage] == u_mutant.u_accept.read_q[stage]);
        assume (u_original.u_result.read_q[stage] == u_mutant.u_result.read_q[stage]);
      end
    end
  end

  // Keep the copies in step, but for w_sent_q outside the send and response states
  // These relations make the miter provable by induction of depth 1.
  always_comb begin
    if (started_q) begin
      assert (u_original.record_q == u_mutant.record_q);
      assert (u_original.slot_q == u_mutant.slot_q);
      assert (u_original.start_ptr_q == u_mutant.start_ptr_q);
      assert (u_original.start_slot_q == u_mutant.start_slot_q);
      assert (u_original.start_wait_q == u_mutant.start_wait_q);
      assert (u_original.counted_q == u_mutant.counted_q);
      for (int source = 0; source < NumPost; source++)
        assert (u_original.pending_data_q[source] == u_mutant.pending_data_q[source]);
      for (int row = 0; row < REC_DEPTH; row++) begin
        assert (u_original.u_accept.words[row] == u_mutant.u_accept.words[row]);
        assert (u_original.u_result.words[row] == u_mutant.u_result.words[row]);
      end
      for (int stage = 0; stage < RAM_READ_LATENCY; stage++) begin
        assert (u_original.u_accept.read_q[stage] == u_mutant.u_accept.read_q[stage]);
        assert (u_original.u_result.read_q[stage] == u_mutant.u_result.read_q[stage]);
      end
      assert (u_original.u_accept.valid_q == u_mutant.u_accept.valid_q);
      assert (u_original.u_result.valid_q == u_mutant.u_result.valid_q);
      assert (u_original.cycle_q == u_mutant.cycle_q);
      assert (u_original.alloc_ptr_q == u_mutant.alloc_ptr_q);
      assert (u_original.head_ptr_q == u_mutant.head_ptr_q);
      assert (u_original.count_q == u_mutant.count_q);
      assert (u_original.done_q == u_mutant.done_q);
      assert (u_original.pending_q == u_mutant.pending_q);
      assert (u_original.state_q == u_mutant.state_q);
      assert (u_original.aw_sent_q == u_mutant.aw_sent_q);
      assert (u_original.w_beat_q == u_mutant.w_beat_q);
      assert (u_original.tail_q == u_mutant.tail_q);
      assert (u_original.written_q == u_mutant.written_q);
      assert (u_original.irq_q == u_mutant.irq_q);
      assert (u_original.evt_q == u_mutant.evt_q);
      assert (u_original.evt_job_q == u_mutant.evt_job_q);
      // States REC_SEND and REC_RESP
      if (u_original.state_q inside {2'd2, 2'd3}) assert (u_original.w_sent_q == u_mutant.w_sent_q);
    end
  end

endmodule
