// Opaque row flags

module mvr_co_opaque #(
    parameter  mvr_pkg::cfg_t CFG   = mvr_pkg::CFG_DEFAULT,
    localparam int unsigned   ROW_W = $clog2(2 * CFG.max_dim)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           flush_i,
    // Row written with every ray at the threshold
    input  logic                                           set_i,
    input  logic                [               ROW_W-1:0] set_row_i,
    input  logic                [mvr_pkg::STRIP_SEQ_W-1:0] set_seq_i,
    // Row drained
    input  logic                                           clear_i,
    input  logic                [               ROW_W-1:0] clear_row_i,
    // Query, answered RAM_READ_LATENCY cycles later
    input  logic                                           query_valid_i,
    input  logic                [               ROW_W-1:0] query_row_i,
    input  logic                [mvr_pkg::STRIP_SEQ_W-1:0] query_seq_i,
    output logic                                           rsp_valid_o,
    output logic                                           rsp_opaque_o,
    output mvr_pkg::ecc_event_t                            ecc_o
);

  import mvr_pkg::*;

  localparam int unsigned Rows = 2 * CFG.max_dim;
  localparam int unsigned Latency = RAM_READ_LATENCY;

  logic [Rows-1:0] flag_q;
  logic [STRIP_SEQ_W-1:0] seq;
  logic read;
  logic [Latency-1:0] query_q;
  logic [Latency-1:0] live_q;
  logic [Latency-1:0] touched_q;
  logic [ROW_W-1:0] row_q[Latency];
  logic [STRIP_SEQ_W-1:0] want_q[Latency];
  logic poison;
  logic corrected;
  logic uncorrected;
  logic [ROW_W-1:0] ecc_addr;
  logic unused_rvalid;

  // Read the sequence number only of a flagged row, which has been written
  assign read = query_valid_i && flag_q[query_row_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= '0;
    end else if (flush_i) begin
      flag_q <= '0;
    end else begin
      if (set_i) flag_q[set_row_i] <= 1'b1;
      if (clear_i) flag_q[clear_row_i] <= 1'b0;
    end
  end

  mvr_ram_dp #(
      .DEPTH   (Rows),
      .DATA_W  (STRIP_SEQ_W),
      .ARRAY_ID(ARR_ACCUM)
  ) u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .we_i        (set_i),
      .waddr_i     (set_row_i),
      .wdata_i     (set_seq_i),
      .re_i        (read),
      .raddr_i     (query_row_i),
      .rvalid_o    (unused_rvalid),
      .rdata_o     (seq),
      .rpoison_o   (poison),
      .ecc_corr_o  (corrected),
      .ecc_uncorr_o(uncorrected),
      .ecc_addr_o  (ecc_addr)
  );

  // A flag set or cleared while the query is in flight answers not opaque
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_q   <= '0;
      live_q    <= '0;
      touched_q <= '0;
    end else begin
      query_q <= {query_q[Latency-2:0], query_valid_i};
      live_q <= {live_q[Latency-2:0], read};
      touched_q[0] <= (set_i && set_row_i == query_row_i) ||
          (clear_i && clear_row_i == query_row_i);
      for (int unsigned stage = 1; stage < Latency; stage++) begin
        touched_q[stage] <= touched_q[stage-1] || (set_i && set_row_i == row_q[stage-1]) ||
            (clear_i && clear_row_i == row_q[stage-1]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    row_q[0]  <= query_row_i;
    want_q[0] <= query_seq_i;
    for (int unsigned stage = 1; stage < Latency; stage++) begin
      row_q[stage]  <= row_q[stage-1];
      want_q[stage] <= want_q[stage-1];
    end
  end

  assign rsp_valid_o = query_q[Latency-1];
  assign rsp_opaque_o = live_q[Latency-1] && !touched_q[Latency-1] && !poison &&
      seq == want_q[Latency-1];

  assign ecc_o = '{
          corrected: corrected,
          uncorrected: uncorrected,
          array_id: ARR_ACCUM,
          index: 32'(ecc_addr)
      };

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) live_q[Latency-1] |-> !$isunknown(seq))
  else $error("opaque flag read an unwritten sequence number");
`endif

endmodule
