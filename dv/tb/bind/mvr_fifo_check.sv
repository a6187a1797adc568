// FIFO order and room checks

module mvr_fifo_check #(
    parameter  int unsigned WIDTH  = 8,
    parameter  int unsigned DEPTH  = 4,
    localparam int unsigned PtrW   = DEPTH > 1 ? $clog2(DEPTH) : 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              push_valid_i,
    input logic              push_ready_o,
    input logic [ WIDTH-1:0] push_data_i,
    input logic              pop_valid_o,
    input logic              pop_ready_i,
    input logic [ WIDTH-1:0] pop_data_o,
    input logic [CountW-1:0] count_o
);

  typedef logic [WIDTH-1:0] word_t;

  // Shadow copy of the entries, filled from the handshakes alone
  word_t              shadow_q    [DEPTH];
  logic  [  PtrW-1:0] shadow_wr_q;
  logic  [  PtrW-1:0] shadow_rd_q;
  logic  [CountW-1:0] held_q;
  logic               started_q;
  logic               push;
  logic               pop;

  assign push = push_valid_i && push_ready_o;
  assign pop  = pop_valid_o && pop_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_wr_q <= '0;
      shadow_rd_q <= '0;
      held_q      <= '0;
      started_q   <= 1'b0;
    end else begin
      started_q <= 1'b1;
      if (push) begin
        shadow_q[shadow_wr_q] <= push_data_i;
        shadow_wr_q <= 32'(shadow_wr_q) == DEPTH - 1 ? '0 : shadow_wr_q + 1'b1;
      end
      if (pop) shadow_rd_q <= 32'(shadow_rd_q) == DEPTH - 1 ? '0 : shadow_rd_q + 1'b1;
      held_q <= held_q + CountW'(push) - CountW'(pop);
    end
  end

  // Every entry leaves once, in push order
  a_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o |-> pop_data_o == shadow_q[shadow_rd_q])
  else $error("FIFO head is not the oldest entry pushed");

  // Hold nothing back and invent nothing
  // The count, valid and depth checks share one assertion, because every FIFO of the
  // top level carries them and each assertion costs simulation time.
  a_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_o == held_q && pop_valid_o == (held_q != '0) && 32'(held_q) <= DEPTH)
  else $error("FIFO count or valid differs from pushes less pops");

  // Take a push whenever there is room, from the second cycle after reset
  a_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_q |-> push_ready_o == (32'(held_q) < DEPTH))
  else $error("FIFO push ready differs from its room");

endmodule

bind mvr_fifo mvr_fifo_check #(
    .WIDTH($bits(T)),
    .DEPTH(DEPTH)
) u_fifo_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_valid_i(push_valid_i),
    .push_ready_o(push_ready_o),
    .push_data_i (push_data_i),
    .pop_valid_o (pop_valid_o),
    .pop_ready_i (pop_ready_i),
    .pop_data_o  (pop_data_o),
    .count_o     (count_o)
);
