// Pipelined divider unit test

module div_pipe_check #(
    parameter int unsigned N_W = 32,
    parameter int unsigned D_W = 16,
    parameter int unsigned Q_W = 16,
    parameter int unsigned OPS = 3000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned Latency = mvr_pkg::div_pipe_latency(Q_W);

  typedef struct {
    longint due;
    logic [127:0] dividend;
    logic [127:0] divisor;
    logic [Q_W-1:0] quotient;
  } result_t;

  logic valid;
  logic [N_W-1:0] dividend;
  logic [D_W-1:0] divisor;
  logic valid_out;
  logic [Q_W-1:0] quotient;
  result_t expected[$];
  longint cycle;
  int checked;

  mvr_div_pipe #(
      .N_W(N_W),
      .D_W(D_W),
      .Q_W(Q_W)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid),
      .dividend_i(dividend),
      .divisor_i (divisor),
      .valid_o   (valid_out),
      .quotient_o(quotient)
  );

  function automatic logic [127:0] wide_random(input int unsigned width);
    logic [127:0] value;
    value = {$urandom(), $urandom(), $urandom(), $urandom()};
    return value & ((128'(1) << width) - 1);
  endfunction

  // Reference quotient, saturated when it does not fit
  function automatic logic [Q_W-1:0] reference(input logic [127:0] n, input logic [127:0] d);
    if (d == 0 || (n / d) >= (128'(1) << Q_W)) return '1;
    return Q_W'(n / d);
  endfunction

  initial begin
    result_t entry;
    logic [127:0] n;
    logic [127:0] d;
    done_o   = 1'b0;
    errors_o = 0;
    checked  = 0;
    cycle    = 0;
    valid    = 1'b0;
    wait (rst_ni);
    for (int op = 0; op < OPS + int'(Latency) + 2; op++) begin
      @(negedge clk_i);
      cycle++;

      // Check the quotient due now
      if (expected.size() > 0 && expected[0].due == cycle) begin
        entry = expected.pop_front();
        if (!valid_out || quotient !== entry.quotient) begin
          $error("%m: %0d / %0d gave %0d valid %b, expected %0d", entry.dividend, entry.divisor,
                 quotient, valid_out, entry.quotient);
          errors_o++;
        end
        checked++;
      end else if (valid_out !== 1'b0) begin
        $error("%m: valid_o without an operation at cycle %0d", cycle);
        errors_o++;
      end

      // Account for the operands sampled at the last edge
      if (valid) begin
        entry.due      = cycle + longint'(Latency) - 1;
        entry.dividend = 128'(dividend);
        entry.divisor  = 128'(divisor);
        entry.quotient = reference(128'(dividend), 128'(divisor));
        expected.push_back(entry);
      end

      // Drive the next operands
      valid = op < OPS && $urandom_range(3) != 0;
      n     = wide_random(N_W);
      d     = wide_random(D_W);
      case ($urandom_range(
          7
      ))
        0: d = 0;
        1: d = 1;
        2: d = d >> $urandom_range(D_W - 1);
        3: n = n >> $urandom_range(N_W - 1);
        default: ;
      endcase
      dividend = N_W'(n);
      divisor  = D_W'(d);
    end
    if (expected.size() != 0) begin
      $error("%m: %0d quotients never came", expected.size());
      errors_o++;
    end
    $display("div_pipe %0d/%0d -> %0d bits, latency %0d: %0d quotients checked", N_W, D_W, Q_W,
             Latency, checked);
    done_o = 1'b1;
  end

endmodule

module tb_div_pipe;

  localparam int Configs = 5;
  localparam int NList[Configs] = '{22, 16, 62, 8, 40};
  localparam int DList[Configs] = '{12, 8, 40, 8, 20};
  localparam int QList[Configs] = '{11, 20, 25, 8, 40};

  logic clk;
  logic rst_n;
  logic [Configs-1:0] done;
  int errors[Configs];
  longint cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  for (genvar index = 0; index < Configs; index++) begin : g_config
    div_pipe_check #(
        .N_W(NList[index]),
        .D_W(DList[index]),
        .Q_W(QList[index])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .done_o  (done[index]),
        .errors_o(errors[index])
    );
  end

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total != 0) $fatal(1, "%0d failures", total);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > 10000) $fatal(1, "watchdog: test did not finish in %0d cycles", cycles);
    end
  end

endmodule
