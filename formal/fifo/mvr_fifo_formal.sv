// FIFO proof harness

module mvr_fifo_formal #(
    parameter int unsigned DEPTH = 3
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_valid_i,
    input logic pop_ready_i
);

  localparam int unsigned CountW = $clog2(DEPTH + 1);
  localparam int unsigned SeqW = $clog2(DEPTH) + 2;  // wraps well beyond the depth

  typedef logic [SeqW-1:0] seq_t;

  logic              started_q = 1'b0;
  logic              push_ready;
  logic              pop_valid;
  seq_t              pop_data;
  logic [CountW-1:0] count;
  seq_t              pushed_q;
  seq_t              popped_q;
  seq_t              held;
  logic              push;
  logic              pop;

  // Start in reset
  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // Push the running count of pushes as the payload
  mvr_fifo #(
      .T    (seq_t),
      .DEPTH(DEPTH)
  ) dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid_i),
      .push_ready_o(push_ready),
      .push_data_i (pushed_q),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready_i),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  assign push = push_valid_i && push_ready;
  assign pop  = pop_valid && pop_ready_i;
  assign held = pushed_q - popped_q;

  // Count handshakes on both sides
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pushed_q <= '0;
      popped_q <= '0;
    end else begin
      if (push) pushed_q <= pushed_q + 1'b1;
      if (pop) popped_q <= popped_q + 1'b1;
    end
  end

  // Every entry leaves once, in push order
  ap_order :
  assert property (@(posedge clk_i) !rst_ni || !pop_valid || pop_data == popped_q);

  // Nothing is held back or invented
  ap_held :
  assert property (@(posedge clk_i) !rst_ni || 32'(held) <= DEPTH);
  ap_count :
  assert property (@(posedge clk_i) !rst_ni || SeqW'(count) == held);
  ap_pop_valid :
  assert property (@(posedge clk_i) !rst_ni || pop_valid == (held != '0));

  // Take a push whenever there is room, from the second cycle after reset
  ap_room :
  assert property (@(posedge clk_i) !rst_ni || !$past(rst_ni) || push_ready == (32'(held) < DEPTH));

  cp_full :
  cover property (@(posedge clk_i) rst_ni && 32'(held) == DEPTH && pop);
  cp_wrap :
  cover property (@(posedge clk_i) rst_ni && pop && popped_q == seq_t'(DEPTH + 1));

endmodule
