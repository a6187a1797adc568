// Opaque row flags

module mvr_co_opaque #(
    parameter  mvr_pkg::cfg_t CFG   = mvr_pkg::CFG_DEFAULT,
    localparam int unsigned   ROW_W = $clog2(2 * CFG.max_dim),
    localparam int unsigned   RAYS  = CFG.strip_w
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           flush_i,
    // Rows of a strip, for the strip's count
    input  mvr_pkg::bp_coord_t                             rows_i,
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
  logic [Rows-1:0] full_q;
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
      full_q    <= '0;
    end else if (flush_i) begin
      written_q <= '0;
      full_q    <= '0;
    end else begin
      if (set_i) begin
        written_q[set_row_i] <= 1'b1;
        if (set_rays_i == '1) full_q[set_row_i] <= 1'b1;
      end
      if (clear_i) begin
        written_q[clear_row_i] <= 1'b0;
        full_q[clear_row_i]    <= 1'b0;
      end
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

  // Count the rows of the strip being written that turned wholly opaque
  // A strip's rows take distinct ring rows and keep their flags until they drain, so the
  // count reaches the strip's height exactly when every row is opaque.
  logic [STRIP_SEQ_W-1:0] count_seq_q;
  bp_coord_t count_q;
  logic done_q;
  logic [STRIP_SEQ_W-1:0] done_seq_q;
  logic fresh_flag;
  bp_coord_t count_next;

  assign fresh_flag = set_i && set_rays_i == '1 && !full_q[set_row_i];
  assign count_next = (set_seq_i == count_seq_q ? count_q : '0) + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_seq_q <= '0;
      count_q     <= '0;
      done_q      <= 1'b0;
      done_seq_q  <= '0;
    end else if (flush_i) begin
      count_q <= '0;
      done_q  <= 1'b0;
    end else if (fresh_flag) begin
      count_seq_q <= set_seq_i;
      count_q     <= count_next;
      if (count_next == rows_i) begin
        done_q     <= 1'b1;
        done_seq_q <= set_seq_i;
      end
    end
  end

  assign strip_done_o = done_q;
  assign strip_done_seq_o = done_seq_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q[Latency-1] |-> !$isunknown(stored))
  else $error("opaque flags read an unwritten word");

  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
                   fresh_flag && set_seq_i == count_seq_q |-> count_q < rows_i)
  else $error("more opaque rows than the strip has");
`endif

endmodule
