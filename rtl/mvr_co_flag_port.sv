// Compositor flag port

module mvr_co_flag_port #(
    parameter  mvr_pkg::cfg_t CFG   = mvr_pkg::CFG_DEFAULT,
    localparam int unsigned   ROW_W = $clog2(2 * CFG.max_dim)
) (
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           flush_i,
    // Samples entering the compositor
    input  logic                                           in_valid_i,
    input  mvr_pkg::lane_meta_t                            in_meta_i,
    // Fetch's questions
    input  logic                                           fetch_valid_i,
    output logic                                           fetch_ready_o,
    input  mvr_pkg::bp_coord_t                             fetch_v_i,
    input  logic                [mvr_pkg::STRIP_SEQ_W-1:0] fetch_seq_i,
    output logic                                           fetch_rsp_valid_o,
    // Issue stage's questions
    input  logic                                           drop_valid_i,
    input  logic                                           drop_refresh_i,
    input  mvr_pkg::bp_coord_t                             drop_v_i,
    input  logic                [mvr_pkg::STRIP_SEQ_W-1:0] drop_seq_i,
    output logic                                           drop_ready_o,
    output logic                                           drop_rsp_valid_o,
    // Query to the flags, answered RAM_READ_LATENCY cycles later
    output logic                                           query_valid_o,
    output logic                                           query_known_o,
    output logic                [               ROW_W-1:0] query_row_o,
    output logic                [mvr_pkg::STRIP_SEQ_W-1:0] query_seq_o,
    input  logic                                           rsp_valid_i
);

  import mvr_pkg::*;

  typedef logic [ROW_W-1:0] row_t;

  logic query_drop;
  logic query_fetch;
  logic query_both;
  logic drop_turn_q;
  logic [RAM_READ_LATENCY:0] query_fetch_q;
  logic [RAM_READ_LATENCY:0] query_drop_q;
  bp_coord_t query_v;
  logic [STRIP_SEQ_W-1:0] query_seq;
  logic in_known_q;
  logic [STRIP_SEQ_W-1:0] in_seq_q;
  row_t in_base_q;
  row_t in_base;

  // Note the ring row of beam 0 of the strip entering
  // The fetch names a row by its strip and beam, and only the strip now arriving can be
  // translated. A query for any other strip answers not opaque.
  assign in_base = row_t'(in_meta_i.acc_row) - row_t'(in_meta_i.v);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_known_q <= 1'b0;
      in_seq_q   <= '0;
      in_base_q  <= '0;
    end else if (flush_i) begin
      in_known_q <= 1'b0;
    end else if (in_valid_i && in_meta_i.kind == TOK_GROUP) begin
      in_known_q <= 1'b1;
      in_seq_q   <= in_meta_i.strip_seq;
      in_base_q  <= in_base;
    end
  end

  // Take the fetch's and the issue stage's questions in turn when both ask
  // A refresh of a beam the issue stage already holds waits for a cycle without a fetch
  // question.
  assign query_both = fetch_valid_i && drop_valid_i && !drop_refresh_i;
  assign fetch_ready_o = !(query_both && drop_turn_q);
  assign drop_ready_o = !fetch_valid_i || (query_both && drop_turn_q);
  assign query_fetch = fetch_valid_i && fetch_ready_o;
  assign query_drop = drop_valid_i && drop_ready_o;
  assign query_v = query_fetch ? fetch_v_i : drop_v_i;
  assign query_seq = query_fetch ? fetch_seq_i : drop_seq_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) drop_turn_q <= 1'b0;
    else if (query_both) drop_turn_q <= !drop_turn_q;
  end

  // Register the query with its asker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_valid_o <= 1'b0;
      query_known_o <= 1'b0;
      query_fetch_q <= '0;
      query_drop_q  <= '0;
    end else begin
      query_valid_o <= query_fetch || query_drop;
      query_known_o <= in_known_q && !flush_i && query_seq == in_seq_q;
      query_fetch_q <= {query_fetch_q[RAM_READ_LATENCY-1:0], query_fetch};
      query_drop_q  <= {query_drop_q[RAM_READ_LATENCY-1:0], query_drop};
    end
  end

  // Register the query's ring row
  // The ring holds a power of two rows, so the sum wraps by itself.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_row_o <= '0;
      query_seq_o <= '0;
    end else begin
      query_row_o <= in_base_q + row_t'(query_v);
      query_seq_o <= query_seq;
    end
  end

  // Send each answer to the side that asked
  // The askers' own delay lines drive the valids, which match the flags' answer exactly.
  assign fetch_rsp_valid_o  = query_fetch_q[RAM_READ_LATENCY];
  assign drop_rsp_valid_o = query_drop_q[RAM_READ_LATENCY];

  logic unused_inputs;
  assign unused_inputs = ^{in_meta_i, query_v, rsp_valid_i};

  // ---------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------

`ifndef SYNTHESIS
  // Check that each answer comes back with its asker
  logic [RAM_READ_LATENCY:0] query_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) query_sent_q <= '0;
    else query_sent_q <= {query_sent_q[RAM_READ_LATENCY-1:0], query_fetch || query_drop};
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_i == query_sent_q[RAM_READ_LATENCY])
  else $error("flag answer without its question");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !(query_fetch && query_drop))
  else $error("flag port took both questions in one cycle");
`endif

endmodule
