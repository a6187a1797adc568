// Completion record queue

module mvr_fe_recq #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t,
    parameter int unsigned NUM_POST = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input mvr_pkg::axi_addr_t        rec_base_i,
    input logic               [15:0] ring_size_i,
    input logic                      ring_reset_i,

    input  logic                     alloc_valid_i,
    output logic                     alloc_ready_o,
    input  logic              [15:0] alloc_slot_i,
    output mvr_pkg::rec_idx_t        alloc_index_o,

    input logic desc_accepted_i,
    input logic rec_presented_i,

    input logic              post_valid_i[NUM_POST],
    input mvr_pkg::fe_done_t post_i      [NUM_POST],

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output logic                [              15:0] tail_o,
    output logic                [               3:0] count_o,
    output logic                                     record_written_o,
    output logic                [mvr_pkg::IRQ_W-1:0] irq_set_o,
    output mvr_pkg::ecc_event_t                      ecc_evt_o,
    output mvr_pkg::job_id_t                         ecc_job_o
);

  import mvr_pkg::*;

  localparam int unsigned Depth = CFG.rec_depth;
  localparam int unsigned PtrW = Depth > 1 ? $clog2(Depth) : 1;
  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned PostIdxW = NUM_POST > 1 ? $clog2(NUM_POST) : 1;

  typedef logic [PtrW-1:0] ptr_t;

  typedef struct packed {
    logic [15:0] slot;
    logic [63:0] accepted;
  } accept_t;

  typedef struct packed {
    job_id_t     job_id;
    status_e     status;
    logic [7:0]  flags;
    logic [31:0] corrected;
    logic [31:0] uncorrected;
    logic [31:0] crc;
    logic [15:0] bp_width;
    logic [15:0] bp_height;
  } result_t;

  localparam int unsigned AcceptW = $bits(accept_t);
  localparam int unsigned ResultW = $bits(result_t);

  typedef enum logic [1:0] {
    REC_IDLE,
    REC_READ,
    REC_SEND,
    REC_RESP
  } rec_state_e;

  function automatic ptr_t ptr_next(input ptr_t ptr);
    return 32'(ptr) == Depth - 1 ? '0 : ptr + 1'b1;
  endfunction

  logic [63:0] cycle_q;
  logic [31:0] cycle_low_q;
  logic [31:0] cycle_high_q;
  logic        cycle_carry_q;
  ptr_t alloc_ptr_q;
  ptr_t head_ptr_q;
  logic [CountW-1:0] count_q;
  logic [Depth-1:0] done_q;
  logic [NUM_POST-1:0] pending_q;
  fe_done_t pending_data_q[NUM_POST];
  rec_state_e state_q;
  record_t record_q;
  logic [15:0] slot_q;
  logic aw_sent_q;
  logic w_beat_q;
  logic w_sent_q;
  logic counted_q;
  logic start_wait_q;
  ptr_t start_ptr_q;
  logic [15:0] start_slot_q;
  logic [15:0] tail_q;
  logic written_q;
  logic [IRQ_W-1:0] irq_q;
  ecc_event_t evt_q;
  job_id_t evt_job_q;

  logic alloc;
  logic post_pick;
  logic [PostIdxW-1:0] post_index;
  fe_done_t post_data;
  result_t post_result;
  logic read_start;
  logic accept_rvalid;
  accept_t accept_rdata;
  logic accept_corr;
  logic accept_uncorr;
  logic result_rvalid;
  result_t result_rdata;
  logic result_corr;
  logic result_uncorr;
  logic [31:0] entry_corr;
  logic [31:0] entry_uncorr;
  logic [PtrW-1:0] accept_ecc_addr;
  logic [PtrW-1:0] result_ecc_addr;
  logic accept_poison;
  logic result_poison;
  logic aw_fire;
  logic w_fire;
  logic b_fire;
  status_e entry_status_q[Depth];
  status_e head_status;

  assign alloc = alloc_valid_i && alloc_ready_o;
  assign alloc_ready_o = 32'(count_q) < Depth && !start_wait_q;
  assign alloc_index_o = rec_idx_t'(alloc_ptr_q);

  // Pick one posted result a cycle, lowest source first
  always_comb begin
    post_pick  = 1'b0;
    post_index = '0;
    for (int source = NUM_POST - 1; source >= 0; source--) begin
      if (pending_q[source]) begin
        post_pick  = 1'b1;
        post_index = PostIdxW'(source);
      end
    end
    post_data               = pending_data_q[post_index];
    post_result.job_id      = post_data.job_id;
    post_result.status      = post_data.status;
    post_result.flags       = post_data.flags;
    post_result.corrected   = post_data.corrected;
    post_result.uncorrected = post_data.uncorrected;
    post_result.crc         = post_data.crc;
    post_result.bp_width    = post_data.bp_width;
    post_result.bp_height   = post_data.bp_height;
  end

  // Hold the newest entry until its descriptor read address is accepted at the port
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_wait_q <= 1'b0;
    end else if (alloc) begin
      start_wait_q <= 1'b1;
    end else if (desc_accepted_i) begin
      start_wait_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc) begin
      start_ptr_q  <= alloc_ptr_q;
      start_slot_q <= alloc_slot_i;
    end
  end

  // Acceptance time and slot per entry
  mvr_ram_dp #(
      .DEPTH   (Depth),
      .DATA_W  (AcceptW),
      .ARRAY_ID(ARR_RECQ)
  ) u_accept (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .we_i        (desc_accepted_i),
      .waddr_i     (start_ptr_q),
      .wdata_i     ({start_slot_q, cycle_q}),
      .re_i        (read_start),
      .raddr_i     (head_ptr_q),
      .rvalid_o    (accept_rvalid),
      .rdata_o     (accept_rdata),
      .rpoison_o   (accept_poison),
      .ecc_corr_o  (accept_corr),
      .ecc_uncorr_o(accept_uncorr),
      .ecc_addr_o  (accept_ecc_addr)
  );

  // Final values per entry
  mvr_ram_dp #(
      .DEPTH   (Depth),
      .DATA_W  (ResultW),
      .ARRAY_ID(ARR_RECQ)
  ) u_result (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .we_i        (post_pick),
      .waddr_i     (PtrW'(post_data.index)),
      .wdata_i     (post_result),
      .re_i        (read_start),
      .raddr_i     (head_ptr_q),
      .rvalid_o    (result_rvalid),
      .rdata_o     (result_rdata),
      .rpoison_o   (result_poison),
      .ecc_corr_o  (result_corr),
      .ecc_uncorr_o(result_uncorr),
      .ecc_addr_o  (result_ecc_addr)
  );

  assign read_start = state_q == REC_IDLE && count_q != '0 && done_q[head_ptr_q];

  // Keep each entry's status in flops as well
  // A double-bit error in the result entry can change the status stored there, so the copy
  // decides the status of an entry that reads back uncorrectable.
  always_ff @(posedge clk_i) begin
    if (post_pick) entry_status_q[PtrW'(post_data.index)] <= post_data.status;
  end

  // Report an uncorrectable entry as an error unless the job was aborted or rejected
  always_comb begin
    head_status = result_rdata.status;
    if (accept_uncorr || result_uncorr) begin
      head_status = entry_status_q[head_ptr_q];
      if (head_status == ST_OK || head_status == ST_INTEGRITY) head_status = ST_ERROR;
    end
  end

  assign aw_fire = axi_req_o.aw_valid && axi_rsp_i.aw_ready;
  assign w_fire = axi_req_o.w_valid && axi_rsp_i.w_ready;
  assign b_fire = axi_req_o.b_ready && axi_rsp_i.b_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_ptr_q <= '0;
      head_ptr_q  <= '0;
      count_q     <= '0;
      done_q      <= '0;
      pending_q   <= '0;
      state_q     <= REC_IDLE;
      aw_sent_q   <= 1'b0;
      w_beat_q    <= 1'b0;
      w_sent_q    <= 1'b0;
      counted_q   <= 1'b0;
      tail_q      <= '0;
      written_q   <= 1'b0;
      irq_q       <= '0;
      evt_q       <= '0;
      evt_job_q   <= '0;
    end else begin
      written_q <= 1'b0;
      irq_q     <= '0;
      evt_q     <= '0;

      // Allocate in ring order
      if (alloc) begin
        alloc_ptr_q         <= ptr_next(alloc_ptr_q);
        done_q[alloc_ptr_q] <= 1'b0;
      end

      // Hold posted results until written
      if (post_pick) begin
        pending_q[post_index]          <= 1'b0;
        done_q[PtrW'(post_data.index)] <= 1'b1;
      end
      for (int source = 0; source < NUM_POST; source++) begin
        if (post_valid_i[source]) pending_q[source] <= 1'b1;
      end

      // Restart at slot 0 when the ring is resized; the registers allow it only when idle
      if (ring_reset_i) tail_q <= '0;

      unique case (state_q)
        REC_IDLE: begin
          if (read_start) state_q <= REC_READ;
        end
        REC_READ: begin
          if (result_rvalid) begin
            state_q   <= REC_SEND;
            aw_sent_q <= 1'b0;
            w_beat_q  <= 1'b0;
            w_sent_q  <= 1'b0;
            counted_q <= 1'b0;
            if (accept_corr || result_corr || accept_uncorr || result_uncorr) begin
              evt_q.corrected <= ecc_count_t'(accept_corr) + ecc_count_t'(result_corr);
              evt_q.uncorrected <= ecc_count_t'(accept_uncorr) + ecc_count_t'(result_uncorr);
              evt_q.array_id <= ARR_RECQ;
              evt_q.index <= 32'(head_ptr_q);
              evt_job_q <= result_rdata.job_id;
            end
          end
        end
        REC_SEND: begin
          if (aw_fire) aw_sent_q <= 1'b1;
          if (rec_presented_i) counted_q <= 1'b1;
          if (w_fire) w_beat_q <= 1'b1;
          if (w_fire && w_beat_q) w_sent_q <= 1'b1;
          if ((aw_sent_q || aw_fire) && (w_sent_q || (w_fire && w_beat_q))) state_q <= REC_RESP;
        end
        REC_RESP: begin
          if (b_fire) begin
            state_q <= REC_IDLE;
            head_ptr_q <= ptr_next(head_ptr_q);
            done_q[head_ptr_q] <= 1'b0;
            tail_q <= (slot_q + 16'd1 >= ring_size_i) ? 16'd0 : slot_q + 16'd1;
            written_q <= 1'b1;
            irq_q[IRQ_JOB_DONE] <= 1'b1;
            irq_q[IRQ_JOB_ERROR] <= record_q.status == ST_ERROR || record_q.status == ST_INTEGRITY;
            irq_q[IRQ_JOB_ABORT] <= record_q.status == ST_ABORTED || record_q.status == ST_WATCHDOG;
            irq_q[IRQ_JOB_REJECT] <= record_q.status >= ST_REJ_DIMS;
            if (axi_rsp_i.b.resp[1]) begin
              evt_q.uncorrected <= ecc_count_t'(1);
              evt_q.array_id <= ARR_AXI_SHARED;
              evt_q.index <= 32'(axi_req_o.aw.addr >> 4);
              evt_job_q <= record_q.job_id;
            end
          end
        end
        default: state_q <= REC_IDLE;
      endcase

      count_q <= count_q + CountW'(alloc) - CountW'(state_q == REC_RESP && b_fire);
    end
  end

  // Count cycles in two halves
  // The high half takes a carry registered one cycle ahead, when the low half is one short of
  // wrapping, so no 64-bit carry chain is needed.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_low_q   <= '0;
      cycle_high_q  <= '0;
      cycle_carry_q <= 1'b0;
    end else begin
      cycle_low_q   <= cycle_low_q + 32'd1;
      cycle_high_q  <= cycle_high_q + 32'(cycle_carry_q);
      cycle_carry_q <= cycle_low_q == 32'hFFFF_FFFE;
    end
  end

  assign cycle_q = {cycle_high_q, cycle_low_q};

  // Add the queue's own reads of the entry, which are events of the job it records
  assign entry_corr = add_saturating(result_rdata.corrected, 32'(accept_corr) + 32'(result_corr));
  assign entry_uncorr = add_saturating(
      result_rdata.uncorrected, 32'(accept_uncorr) + 32'(result_uncorr)
  );

  // Build the record as the write starts
  always_ff @(posedge clk_i) begin
    for (int source = 0; source < NUM_POST; source++) begin
      if (post_valid_i[source]) pending_data_q[source] <= post_i[source];
    end
    if (state_q == REC_READ && result_rvalid) begin
      slot_q               <= accept_rdata.slot;
      record_q.job_id      <= result_rdata.job_id;
      record_q.status      <= head_status;
      record_q.flags       <= result_rdata.flags;
      record_q.corrected   <= entry_corr;
      record_q.uncorrected <= entry_uncorr;
      record_q.crc         <= result_rdata.crc;
      record_q.cycles      <= accept_rdata.accepted;
      record_q.bp_width    <= result_rdata.bp_width;
      record_q.bp_height   <= result_rdata.bp_height;
      record_q.reserved    <= '0;
    end

    // Turn the start held in the cycles field into the count at the port's first address cycle
    if (state_q == REC_SEND && rec_presented_i) begin
      record_q.cycles <= cycle_q - record_q.cycles;
    end
  end

  // Two-beat record write
  always_comb begin
    axi_req_o          = '0;
    axi_req_o.aw.id    = AXI_ID_W'(7);
    axi_req_o.aw.addr  = rec_base_i + {19'h0, slot_q, 5'h00};
    axi_req_o.aw.len   = AXI_LEN_W'(1);
    axi_req_o.aw.size  = 3'd4;
    axi_req_o.aw.burst = AXI_BURST_INCR;
    axi_req_o.aw_valid = state_q == REC_SEND && !aw_sent_q;
    axi_req_o.w.data   = w_beat_q ? record_q[255:128] : record_q[127:0];
    axi_req_o.w.strb   = '1;
    axi_req_o.w.last   = w_beat_q;
    axi_req_o.w_valid  = state_q == REC_SEND && !w_sent_q && (!w_beat_q || counted_q);
    axi_req_o.b_ready  = 1'b1;
    axi_req_o.r_ready  = 1'b1;
  end

  // Read channels are not used on this port
  logic unused;
  assign unused = ^{axi_rsp_i.ar_ready, axi_rsp_i.r, axi_rsp_i.r_valid, axi_rsp_i.b.id,
                    axi_rsp_i.b.resp[0], accept_poison, result_poison, accept_rvalid,
                    accept_ecc_addr, result_ecc_addr};

  assign tail_o = tail_q;
  assign count_o = 4'(count_q);
  assign record_written_o = written_q;
  assign irq_set_o = irq_q;
  assign ecc_evt_o = evt_q;
  assign ecc_job_o = evt_job_q;

`ifndef SYNTHESIS
  // The high half's carry is set exactly when the low half is about to wrap
  assert property (@(posedge clk_i) disable iff (!rst_ni) cycle_carry_q == (cycle_low_q == '1))
  else $error("cycle counter carry out of step with its low half");

  // Request held until accepted, payload stable
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=> axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ))
  else $error("record write address dropped or changed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.w_valid && !axi_rsp_i.w_ready |=> axi_req_o.w_valid && $stable(
      axi_req_o.w
  ))
  else $error("record write data dropped or changed");

  // A posted result is written before its source posts again
  for (genvar source = 0; source < NUM_POST; source++) begin : g_post_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        post_valid_i[source] |-> !pending_q[source] || (post_pick && post_index == source))
    else $error("posted result overrun");

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        post_valid_i[source] |-> 32'(post_i[source].index) < Depth && count_q != '0)
    else $error("result posted to a free entry");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= Depth)
  else $error("record queue overflow");

  // Records leave in ring order
  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q == REC_SEND |-> slot_q == tail_q)
  else $error("record out of ring order");

  // Ring bookkeeping, also the record-queue proof's invariants
  int unsigned ring_end;

  assign ring_end = 32'(head_ptr_q) + 32'(count_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(head_ptr_q) < Depth &&
                   32'(alloc_ptr_q) == (ring_end >= Depth ? ring_end - Depth : ring_end))
  else $error("ring pointers out of step with the count");

  assert property (@(posedge clk_i) disable iff (!rst_ni) state_q != REC_IDLE |->
                   count_q != '0 && done_q[head_ptr_q])
  else $error("record written for an entry without its result");

  assert property (@(posedge clk_i) disable iff (!rst_ni) w_sent_q |-> w_beat_q)
  else $error("record write ended before its first beat");

  // Port events come one per job and in order
  assert property (@(posedge clk_i) disable iff (!rst_ni) desc_accepted_i |-> start_wait_q)
  else $error("descriptor read accepted without an entry waiting for it");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rec_presented_i |-> state_q == REC_SEND && !counted_q)
  else $error("record address event outside the record's write");

  for (genvar source = 0; source < NUM_POST; source++) begin : g_start_check
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        post_valid_i[source] && start_wait_q |-> PtrW'(post_i[source].index) != start_ptr_q)
    else $error("result posted before its descriptor read was accepted");
  end

  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry_check
    int unsigned place;

    assign place = entry >= 32'(head_ptr_q) ? entry - 32'(head_ptr_q) :
        entry + Depth - 32'(head_ptr_q);

    assert property (@(posedge clk_i) disable iff (!rst_ni) done_q[entry] |-> place < 32'(count_q))
    else $error("result held for a free entry");
  end
`endif

endmodule
