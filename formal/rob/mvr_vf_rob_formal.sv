// Reorder buffer proof harness

module mvr_vf_rob_formal (
    input logic       clk_i,
    input logic       alloc_valid_i,
    input logic       alloc_len_i,
    input logic       ar_ready_i,
    input logic       r_valid_i,
    input logic [0:0] r_id_i,
    input logic       r_err_i,
    input logic       out_ready_i
);

  localparam int unsigned Depth = 4;
  localparam int unsigned IdW = 1;
  localparam int unsigned Ids = 2;
  localparam int unsigned MaxOutstanding = 2;
  localparam int unsigned Beats = 2;
  localparam int unsigned TagW = 2;
  localparam int unsigned DataW = TagW + 1;
  localparam int unsigned SeqW = TagW + 2;  // sequence numbers outlive entry tags
  localparam int unsigned Seqs = 4 * Depth;

  logic             rst_nq = 1'b0;
  logic             alloc_ready;
  logic [  Ids-1:0] id_busy;
  logic [  IdW-1:0] next_id;
  logic             ar_valid;
  logic [      3:0] ar_addr;
  logic [  IdW-1:0] ar_id;
  logic             ar_len;
  logic [DataW-1:0] r_data;
  logic             r_last;
  logic             out_valid;
  logic [DataW-1:0] out_data;
  logic             out_last;
  logic             out_poison;
  logic [ TagW-1:0] out_tag;
  logic [      1:0] outstanding;
  logic [   TagW:0] count;

  // Leave reset after the first cycle
  always_ff @(posedge clk_i) rst_nq <= 1'b1;

  mvr_vf_rob #(
      .DEPTH          (Depth),
      .MAX_OUTSTANDING(MaxOutstanding),
      .ID_W           (IdW),
      .DATA_W         (DataW),
      .ADDR_W         (4),
      .BEATS          (Beats)
  ) dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_nq),
      .flush_i      (1'b0),
      .alloc_valid_i(alloc_valid_i),
      .alloc_ready_o(alloc_ready),
      .alloc_addr_i (4'd0),
      .alloc_len_i  (alloc_len_i),
      .id_reserved_i('0),
      .id_busy_o    (id_busy),
      .next_id_o    (next_id),
      .ar_valid_o   (ar_valid),
      .ar_ready_i   (ar_ready_i),
      .ar_addr_o    (ar_addr),
      .ar_id_o      (ar_id),
      .ar_len_o     (ar_len),
      .r_valid_i    (r_valid_i),
      .r_id_i       (r_id_i),
      .r_data_i     (r_data),
      .r_err_i      (r_err_i),
      .r_last_i     (r_last),
      .out_valid_o  (out_valid),
      .out_ready_i  (out_ready_i),
      .out_data_o   (out_data),
      .out_last_o   (out_last),
      .out_poison_o (out_poison),
      .out_tag_o    (out_tag),
      .rsp_timeout_i(32'd0),
      .timeout_o    (),
      .axi_err_o    (),
      .axi_err_tag_o(),
      .ecc_event_o  (),
      .outstanding_o(outstanding),
      .count_o      (count),
      .idle_o       ()
  );

  // Memory side: bursts the subordinate has accepted
  logic [ Ids-1:0] flight_q;
  logic [SeqW-1:0] seq_of_q      [Ids];
  logic            len_of_q      [Ids];
  logic            beat_of_q     [Ids];
  logic [SeqW-1:0] ar_seq_q;

  // Length and error of every brick by sequence number
  logic [Seqs-1:0] err_of_q;
  logic [Seqs-1:0] len_seq_q;

  // Delivery side
  logic [SeqW-1:0] expect_seq_q;
  logic            expect_beat_q;
  logic [TagW+1:0] live_q;

  logic            alloc_fire;
  logic            ar_fire;
  logic            r_fire;
  logic            out_fire;

  assign alloc_fire = alloc_valid_i && alloc_ready;
  assign ar_fire = ar_valid && ar_ready_i;
  assign r_fire = r_valid_i;
  assign out_fire = out_valid && out_ready_i;

  // Answer with the entry tag and beat as data
  assign r_data = {seq_of_q[r_id_i][TagW-1:0], beat_of_q[r_id_i]};
  assign r_last = beat_of_q[r_id_i] == len_of_q[r_id_i];

  always_comb begin
    assume (!r_valid_i || (rst_nq && flight_q[r_id_i]));
  end

  always_ff @(posedge clk_i) begin
    if (!rst_nq) begin
      flight_q <= '0;
      ar_seq_q <= '0;
      err_of_q <= '0;
      len_seq_q <= '0;
      expect_seq_q <= '0;
      expect_beat_q <= 1'b0;
      live_q <= '0;
      for (int id = 0; id < Ids; id++) begin
        seq_of_q[id]  <= '0;
        len_of_q[id]  <= 1'b0;
        beat_of_q[id] <= 1'b0;
      end
    end else begin
      if (ar_fire) begin
        flight_q[ar_id] <= 1'b1;
        seq_of_q[ar_id] <= ar_seq_q;
        len_of_q[ar_id] <= ar_len;
        beat_of_q[ar_id] <= 1'b0;
        len_seq_q[ar_seq_q] <= ar_len;
        err_of_q[ar_seq_q] <= 1'b0;
        ar_seq_q <= ar_seq_q + 1'b1;
      end
      if (r_fire) begin
        beat_of_q[r_id_i] <= beat_of_q[r_id_i] + 1'b1;
        if (r_err_i) err_of_q[seq_of_q[r_id_i]] <= 1'b1;
        if (r_last) flight_q[r_id_i] <= 1'b0;
      end
      if (out_fire) begin
        expect_beat_q <= out_last ? 1'b0 : expect_beat_q + 1'b1;
        if (out_last) expect_seq_q <= expect_seq_q + 1'b1;
      end
      live_q <= live_q + (TagW + 2)'(alloc_fire) - (TagW + 2)'(out_fire && out_last);
    end
  end

  // Every brick once and in order, with its own data and length
  ap_order :
  assert property (@(posedge clk_i) !rst_nq || !out_fire || out_tag == expect_seq_q[TagW-1:0]);
  ap_data :
  assert property (@(posedge clk_i) !rst_nq || !out_fire || out_data == {expect_seq_q[TagW-1:0], expect_beat_q});
  ap_last :
  assert property (@(posedge clk_i)
      !rst_nq || !out_fire || out_last == (expect_beat_q == len_seq_q[expect_seq_q]));
  ap_poison :
  assert property (@(posedge clk_i) !rst_nq || !out_fire || out_poison == err_of_q[expect_seq_q]);
  ap_allocated :
  assert property (@(posedge clk_i) !rst_nq || !out_fire || live_q != '0);
  // An entry is freed once read, while up to four of its beats still wait to leave
  ap_live :
  assert property (@(posedge clk_i) !rst_nq || live_q <= (TagW + 2)'(Depth + 4));
  ap_count :
  assert property (@(posedge clk_i) !rst_nq || count <= (TagW + 1)'(Depth));

  // Outstanding bursts stay within bound, with distinct IDs
  ap_outstanding :
  assert property (@(posedge clk_i) !rst_nq || outstanding <= 2'(MaxOutstanding));
  ap_distinct :
  assert property (@(posedge clk_i) !rst_nq || !ar_fire || !flight_q[ar_id]);
  ap_busy :
  assert property (@(posedge clk_i) !rst_nq || (flight_q & ~id_busy) == '0);

  // Reach a full buffer and a wrap of the tags
  cp_full :
  cover property (@(posedge clk_i) rst_nq && count == (TagW + 1)'(Depth));
  cp_wrap :
  cover property (@(posedge clk_i) rst_nq && out_fire && out_last && out_tag == TagW'(Depth - 1));

endmodule
