// Flop FIFO

module mvr_fifo #(
    parameter type T = logic [7:0],
    parameter int unsigned DEPTH = 4,
    localparam int unsigned PtrW = DEPTH > 1 ? $clog2(DEPTH) : 1,
    localparam int unsigned CountW = $clog2(DEPTH + 1)
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              push_valid_i,
    output logic              push_ready_o,
    input  T                  push_data_i,
    output logic              pop_valid_o,
    input  logic              pop_ready_i,
    output T                  pop_data_o,
    output logic [CountW-1:0] count_o
);

  localparam logic [PtrW-1:0] LastEntry = PtrW'(DEPTH - 1);

  T                  entries   [DEPTH];
  logic [  PtrW-1:0] write_ptr;
  logic [  PtrW-1:0] read_ptr;
  logic [CountW-1:0] count;
  logic              push;
  logic              pop;
  logic              running;

  assign push_ready_o = running && count != CountW'(DEPTH);
  assign pop_valid_o  = count != '0;
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;
  assign pop_data_o   = entries[read_ptr];
  assign count_o      = count;

  // Refuse pushes until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running <= 1'b0;
    else running <= 1'b1;
  end

  // Advance pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      count     <= '0;
    end else begin
      if (push) write_ptr <= write_ptr == LastEntry ? '0 : write_ptr + 1'b1;
      if (pop) read_ptr <= read_ptr == LastEntry ? '0 : read_ptr + 1'b1;
      if (push && !pop) count <= count + 1'b1;
      else if (pop && !push) count <= count - 1'b1;
    end
  end

  // Store pushed entry
  always_ff @(posedge clk_i) begin
    if (push) entries[write_ptr] <= push_data_i;
  end

`ifndef SYNTHESIS
  // The checks use the reset only to disable themselves
  // verilator lint_off SYNCASYNCNET
  initial begin
    assert (DEPTH >= 1)
    else $fatal(1, "DEPTH must be at least 1");
  end

  // The width of the count already bounds it when DEPTH is one less than a power of two.
  // verilator lint_off CMPCONST
  assert property (@(posedge clk_i) disable iff (!rst_ni) count <= CountW'(DEPTH))
  else $error("count above DEPTH");
  // verilator lint_on CMPCONST

  assert property (@(posedge clk_i) disable iff (!rst_ni) running && push_valid_i && !push_ready_o |-> count == CountW'(DEPTH))
  else $error("push refused while not full");

  assert property (@(posedge clk_i) disable iff (!rst_ni) count == CountW'(DEPTH) && !pop |=> count == CountW'(DEPTH))
  else $error("push accepted while full");

  assert property (@(posedge clk_i) disable iff (!rst_ni) count == '0 && !push |=> count == '0)
  else $error("pop taken while empty");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_valid_o && !pop_ready_i |=> pop_valid_o && $stable(
      pop_data_o
  ))
  else $error("head entry changed before it was popped");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
