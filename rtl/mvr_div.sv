// Iterative restoring divider

module mvr_div #(
    parameter int unsigned N_W = 32,
    parameter int unsigned D_W = 16,
    parameter int unsigned Q_W = 16
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  logic           start_i,
    input  logic [N_W-1:0] dividend_i,
    input  logic [D_W-1:0] divisor_i,
    output logic           busy_o,
    output logic           done_o,
    output logic [Q_W-1:0] quotient_o,
    output logic [D_W-1:0] remainder_o
);

  // Dividend bits above the quotient seed the partial remainder
  localparam int unsigned HighW = N_W > Q_W ? N_W - Q_W : 1;
  localparam int unsigned CompareW = HighW > D_W ? HighW : D_W;
  localparam int unsigned WideW = N_W > Q_W ? N_W : Q_W;
  localparam int unsigned CountW = $clog2(Q_W + 1);

  typedef enum logic [1:0] {
    StIdle,
    StLoad,
    StRun
  } state_e;

  state_e state;
  logic [CountW-1:0] steps_left;
  logic [WideW-1:0] dividend_q;
  logic [D_W-1:0] divisor_q;
  logic [D_W-1:0] remainder;
  logic [Q_W-1:0] work;
  logic overflow;
  logic done;
  logic [HighW-1:0] high_part;
  logic [D_W:0] shifted;
  logic [D_W:0] trial;

  if (N_W > Q_W) begin : g_high
    assign high_part = dividend_q[WideW-1:Q_W];
  end else begin : g_no_high
    assign high_part = '0;
  end

  assign shifted = {remainder, work[Q_W-1]};
  assign trial   = shifted - {1'b0, divisor_q};

  // Sequence load, steps and done
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state      <= StIdle;
      steps_left <= '0;
      done       <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        StIdle:  if (start_i) state <= StLoad;
        StLoad: begin
          state      <= StRun;
          steps_left <= CountW'(Q_W);
        end
        StRun: begin
          steps_left <= steps_left - 1'b1;
          if (steps_left == CountW'(1)) begin
            state <= StIdle;
            done  <= 1'b1;
          end
        end
        default: state <= StIdle;
      endcase
    end
  end

  // Shift one quotient bit a cycle
  always_ff @(posedge clk_i) begin
    case (state)
      StIdle: begin
        if (start_i) begin
          dividend_q <= WideW'(dividend_i);
          divisor_q  <= divisor_i;
        end
      end
      StLoad: begin
        overflow  <= CompareW'(high_part) >= CompareW'(divisor_q);
        remainder <= D_W'(high_part);
        work      <= dividend_q[Q_W-1:0];
      end
      StRun: begin
        if (!trial[D_W]) begin
          remainder <= trial[D_W-1:0];
          work      <= {work[Q_W-2:0], 1'b1};
        end else begin
          remainder <= shifted[D_W-1:0];
          work      <= {work[Q_W-2:0], 1'b0};
        end
      end
      default: ;
    endcase
  end

  assign busy_o      = state != StIdle;
  assign done_o      = done;
  assign quotient_o  = overflow ? '1 : work;
  assign remainder_o = remainder;

`ifndef SYNTHESIS
  // The checks use the reset only to disable themselves
  // verilator lint_off SYNCASYNCNET
  initial begin
    assert (Q_W >= 2 && D_W >= 1 && N_W >= 1)
    else $fatal(1, "unsupported widths");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o)
  else $error("start while busy");

  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |=> busy_o)
  else $error("start not taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> !busy_o)
  else $error("done while busy");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
