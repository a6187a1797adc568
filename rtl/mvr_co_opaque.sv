// Opaque row flags

module mvr_co_opaque #(
    parameter  mvr_pkg::cfg_t CFG   = mvr_pkg::CFG_DEFAULT,
    localparam int unsigned   ROW_W = $clog2(2 * CFG.max_dim),
    localparam int unsigned   RAYS  = CFG.strip_w
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           flush_i,
    // Last row of a strip without a descriptor
    input  mvr_pkg::bp_coord_t                             bp_last_i,
    // Strip descriptors taken, and strip ends leaving the lanes
    input  logic                                           strip_valid_i,
    input  mvr_pkg::strip_desc_t                           strip_i,
    input  logic                                           strip_end_i,
    input  logic                [mvr_pkg::STRIP_SEQ_W-1:0] strip_end_seq_i,
    // Row written, with its rays all finished or not
    input  logic                                           judge_i,
    input  logic                [mvr_pkg::STRIP_SEQ_W-1:0] judge_seq_i,
    input  mvr_pkg::bp_coord_t                             judge_v_i,
    input  logic                                           judge_settled_i,
    input  logic signed         [  mvr_pkg::EDGE_W-1:0]    judge_floor_i,
    input  logic                                           judge_gone_i,
    input  logic                                           trail_high_i,
    // Row written with some ray at the threshold
    input  logic                                           set_i,
    input  logic                [               ROW_W-1:0] set_row_i,
    input  logic                [mvr_pkg::STRIP_SEQ_W-1:0] set_seq_i,
    input  logic                [                RAYS-1:0] set_rays_i,
    // Row drained
    input  logic                                           clear_i,
    input  logic                [               ROW_W-1:0] clear_row_i,
    // Query, answered RAM_READ_LATENCY cycles later
    input  logic                                           query_valid_i,
    input  logic                                           query_known_i,
    input  logic                [               ROW_W-1:0] query_row_i,
    input  logic                [mvr_pkg::STRIP_SEQ_W-1:0] query_seq_i,
    output logic                                           rsp_valid_o,
    output logic                [                RAYS-1:0] rsp_rays_o,
    // Strip whose rows are all opaque
    output logic                                           strip_done_o,
    output logic                [mvr_pkg::STRIP_SEQ_W-1:0] strip_done_seq_o,
    output mvr_pkg::ecc_event_t                            ecc_o
);

  import mvr_pkg::*;

  localparam int unsigned Rows = 2 * CFG.max_dim;
  localparam int unsigned Latency = RAM_READ_LATENCY;

  typedef struct packed {
    logic [STRIP_SEQ_W-1:0] seq;
    logic [RAYS-1:0]        rays;
  } entry_t;

  logic [Rows-1:0] written_q;
  entry_t stored;
  entry_t newest;
  entry_t set_entry;
  logic read;
  logic [Latency-1:0] query_q;
  logic [Latency-1:0] known_q;
  logic [Latency-1:0] live_q;
  logic [Latency-1:0] cleared_q;
  logic [Latency-1:0] forward_q;
  entry_t forward_entry_q[Latency];
  logic [ROW_W-1:0] row_q[Latency];
  logic [STRIP_SEQ_W-1:0] want_q[Latency];
  logic answer;
  logic poison;
  logic corrected;
  logic uncorrected;
  logic [ROW_W-1:0] ecc_addr;
  logic unused_rvalid;

  assign set_entry = '{seq: set_seq_i, rays: set_rays_i};

  // Read only a row written in its strip, since the RAM is not cleared
  assign read = query_valid_i && query_known_i && written_q[query_row_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
    end else if (flush_i) begin
      written_q <= '0;
    end else begin
      if (set_i) written_q[set_row_i] <= 1'b1;
      if (clear_i) written_q[clear_row_i] <= 1'b0;
    end
  end

  mvr_ram_dp #(
      .DEPTH   (Rows),
      .DATA_W  ($bits(entry_t)),
      .ARRAY_ID(ARR_ACCUM)
  ) u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .we_i        (set_i),
      .waddr_i     (set_row_i),
      .wdata_i     (set_entry),
      .re_i        (read),
      .raddr_i     (query_row_i),
      .rvalid_o    (unused_rvalid),
      .rdata_o     (stored),
      .rpoison_o   (poison),
      .ecc_corr_o  (corrected),
      .ecc_uncorr_o(uncorrected),
      .ecc_addr_o  (ecc_addr)
  );

  // Follow the queried row while the read is in flight
  // A newer write of the row replaces the word read, because opaque rays only grow
  // within a strip. A drain or an abort in flight answers no ray opaque.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q   <= '0;
      known_q   <= '0;
      live_q    <= '0;
      cleared_q <= '0;
      forward_q <= '0;
    end else begin
      query_q <= {query_q[Latency-2:0], query_valid_i};
      known_q <= {known_q[Latency-2:0], query_valid_i && query_known_i};
      live_q <= {live_q[Latency-2:0], read};
      cleared_q[0] <= flush_i || (clear_i && clear_row_i == query_row_i);
      forward_q[0] <= set_i && set_row_i == query_row_i;
      for (int unsigned stage = 1; stage < Latency; stage++) begin
        cleared_q[stage] <= cleared_q[stage-1] || flush_i ||
            (clear_i && clear_row_i == row_q[stage-1]);
        forward_q[stage] <= forward_q[stage-1] || (set_i && set_row_i == row_q[stage-1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    row_q[0] <= query_row_i;
    want_q[0] <= query_seq_i;
    forward_entry_q[0] <= set_entry;
    for (int unsigned stage = 1; stage < Latency; stage++) begin
      row_q[stage]  <= row_q[stage-1];
      want_q[stage] <= want_q[stage-1];
      if (set_i && set_row_i == row_q[stage-1]) forward_entry_q[stage] <= set_entry;
      else forward_entry_q[stage] <= forward_entry_q[stage-1];
    end
  end

  assign newest = forward_q[Latency-1] ? forward_entry_q[Latency-1] : stored;
  assign answer = known_q[Latency-1] && !cleared_q[Latency-1] &&
      (forward_q[Latency-1] || (live_q[Latency-1] && !poison)) && newest.seq == want_q[Latency-1];

  assign rsp_valid_o = query_q[Latency-1];
  assign rsp_rays_o = answer ? newest.rays : '0;

  assign ecc_o = '{
          corrected: ecc_count_t'(corrected),
          uncorrected: ecc_count_t'(uncorrected),
          array_id: ARR_ACCUM,
          index: 32'(ecc_addr)
      };

  // Queue the strip descriptors, which give a partial strip's rows
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned QueueW = $clog2(QueueDepth);

  typedef struct packed {
    logic [STRIP_SEQ_W-1:0] seq;
    bp_coord_t              first;
    bp_coord_t              last;
  } span_t;

  typedef logic signed [EDGE_W-1:0] edge_t;

  span_t queue_q[QueueDepth];
  logic [QueueW-1:0] queue_read_q;
  logic [QueueW-1:0] queue_write_q;
  logic [QueueW:0] queue_count_q;
  span_t queue_head;
  logic queue_pop;

  assign queue_head = queue_q[queue_read_q];
  assign queue_pop = strip_end_i && queue_count_q != '0 && queue_head.seq == strip_end_seq_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else if (flush_i) begin
      queue_read_q  <= '0;
      queue_write_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (strip_valid_i) queue_write_q <= queue_write_q + 1'b1;
      if (queue_pop) queue_read_q <= queue_read_q + 1'b1;
      queue_count_q <= queue_count_q + (QueueW + 1)'(strip_valid_i) - (QueueW + 1)'(queue_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (strip_valid_i) begin
      queue_q[queue_write_q] <= '{seq: strip_i.strip_seq, first: strip_i.v_first, last: strip_i.v_last};
    end
  end

  // Settle the rows of the strip being written
  // A row settles when a write finds all its rays finished, or when the trailing edge of
  // the plane floor has passed it. The sweep walks from the strip's trailing row toward
  // that edge one row a cycle, so rows that no group writes settle as well. Settled bits
  // are kept by row within the strip, not by ring row, because the sweep can reach rows
  // whose ring rows still wait to drain for the strip before.
  logic current_q;
  logic [STRIP_SEQ_W-1:0] current_seq_q;
  bp_coord_t first_q;
  bp_coord_t last_q;
  logic trail_q;
  edge_t sweep_q;
  edge_t bound_q;
  logic [ROW_W:0] count_q;
  logic [Rows-1:0] settled_q;
  logic done_q;
  logic [STRIP_SEQ_W-1:0] done_seq_q;

  logic fresh_strip;
  logic head_match;
  bp_coord_t first;
  bp_coord_t last;
  logic [Rows-1:0] settled;
  logic trail;
  edge_t bound;
  edge_t bound_next;
  edge_t sweep;
  logic [ROW_W-1:0] judge_index;
  logic [ROW_W-1:0] sweep_index;
  logic sweep_hit;
  logic judge_fresh;
  logic sweep_fresh;
  logic [ROW_W:0] count_next;
  logic [ROW_W:0] strip_rows;
  logic finished;

  assign fresh_strip = judge_i && (!current_q || judge_seq_i != current_seq_q);
  assign head_match = queue_count_q != '0 && queue_head.seq == judge_seq_i;

  always_comb begin
    first   = first_q;
    last    = last_q;
    settled = settled_q;
    bound   = bound_q;
    sweep   = sweep_q;
    trail   = trail_q;
    if (fresh_strip) begin
      trail   = trail_high_i;
      first   = head_match ? queue_head.first : '0;
      last    = head_match ? queue_head.last : bp_last_i;
      settled = '0;
      bound   = trail ? edge_t'(last) + edge_t'(1) : edge_t'(first);
      sweep   = trail ? edge_t'(last) : edge_t'(first);
    end
  end

  assign strip_rows  = (ROW_W + 1)'(last - first) + 1'b1;
  assign judge_index = ROW_W'(judge_v_i - first);
  assign sweep_index = ROW_W'(sweep_q - edge_t'(first_q));

  assign sweep_hit = current_q && !fresh_strip && sweep_q >= edge_t'(first_q) &&
      sweep_q <= edge_t'(last_q) && (trail_q ? sweep_q >= bound_q : sweep_q < bound_q);
  assign judge_fresh = judge_i && judge_settled_i && !settled[judge_index];
  assign sweep_fresh = sweep_hit && !settled_q[sweep_index] &&
      !(judge_fresh && judge_index == sweep_index);
  assign count_next = (fresh_strip ? '0 : count_q) + (ROW_W + 1)'(judge_fresh) +
      (ROW_W + 1)'(sweep_fresh);
  assign finished = (current_q || fresh_strip) &&
      (count_next == strip_rows || (judge_i && judge_gone_i));

  // Move the floor's edge only toward the strip's leading rows
  always_comb begin
    bound_next = bound;
    if (judge_i) begin
      if (trail && judge_floor_i < bound) bound_next = judge_floor_i;
      if (!trail && judge_floor_i > bound) bound_next = judge_floor_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_q     <= 1'b0;
      current_seq_q <= '0;
      first_q       <= '0;
      last_q        <= '0;
      trail_q       <= 1'b0;
      sweep_q       <= '0;
      bound_q       <= '0;
      count_q       <= '0;
      settled_q     <= '0;
      done_q        <= 1'b0;
      done_seq_q    <= '0;
    end else if (flush_i) begin
      current_q <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      if (fresh_strip) begin
        current_q     <= 1'b1;
        current_seq_q <= judge_seq_i;
        first_q       <= first;
        last_q        <= last;
        trail_q       <= trail_high_i;
      end
      sweep_q <= sweep_hit ? (trail_q ? sweep - edge_t'(1) : sweep + edge_t'(1)) : sweep;
      bound_q <= bound_next;
      count_q <= count_next;
      settled_q <= settled | (Rows'(judge_fresh) << judge_index) |
          (Rows'(sweep_fresh) << sweep_index);
      if (finished) begin
        done_q     <= 1'b1;
        done_seq_q <= fresh_strip ? judge_seq_i : current_seq_q;
      end
    end
  end

  assign strip_done_o = done_q;
  assign strip_done_seq_o = done_seq_q;

  logic unused_fields;
  assign unused_fields = ^{strip_i.strip, strip_i.u_first, strip_i.u_last, strip_i.acc_row_first,
                           strip_i.partial, strip_i.live, strip_i.subvol};

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q[Latency-1] |-> !$isunknown(stored))
  else $error("opaque flags read an unwritten word");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
                   judge_i |-> edge_t'(judge_v_i) >= edge_t'(first) && judge_v_i <= last)
  else $error("row written outside its strip's rows");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
                   count_next <= strip_rows)
  else $error("more settled rows than the strip has");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
                   strip_valid_i |-> queue_count_q < (QueueW + 1)'(QueueDepth) || queue_pop)
  else $error("strip descriptor queue overflow");
`endif

endmodule
