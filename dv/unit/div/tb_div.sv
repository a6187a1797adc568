// Iterative divider unit test

module div_check #(
    parameter int unsigned N_W = 32,
    parameter int unsigned D_W = 16,
    parameter int unsigned Q_W = 16,
    parameter int unsigned OPS = 400
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  logic start;
  logic [N_W-1:0] dividend;
  logic [D_W-1:0] divisor;
  logic busy;
  logic done;
  logic [Q_W-1:0] quotient;
  logic [D_W-1:0] remainder;
  int saturated;

  mvr_div #(
      .N_W(N_W),
      .D_W(D_W),
      .Q_W(Q_W)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start),
      .dividend_i (dividend),
      .divisor_i  (divisor),
      .busy_o     (busy),
      .done_o     (done),
      .quotient_o (quotient),
      .remainder_o(remainder)
  );

  function automatic logic [127:0] wide_random(input int unsigned width);
    logic [127:0] value;
    value = {$urandom(), $urandom(), $urandom(), $urandom()};
    return value & ((128'(1) << width) - 1);
  endfunction

  initial begin
    logic [127:0] n;
    logic [127:0] d;
    logic [127:0] q;
    logic [127:0] r;
    bit fits;
    int cycles;
    done_o    = 1'b0;
    errors_o  = 0;
    saturated = 0;
    start     = 1'b0;
    wait (rst_ni);
    for (int op = 0; op < OPS; op++) begin
      n = wide_random(N_W);
      d = wide_random(D_W);
      case ($urandom_range(
          7
      ))
        0: d = 0;
        1: d = 1;
        2: d = d >> $urandom_range(D_W - 1);
        3: n = n >> $urandom_range(N_W - 1);
        default: ;
      endcase

      // Reference quotient, saturated when it does not fit
      fits = d != 0 && (n / d) < (128'(1) << Q_W);
      q    = fits ? n / d : (128'(1) << Q_W) - 1;
      r    = fits ? n % d : 0;

      @(negedge clk_i);
      start    = 1'b1;
      dividend = N_W'(n);
      divisor  = D_W'(d);
      @(negedge clk_i);
      start    = 1'b0;
      dividend = 'x;
      divisor  = 'x;
      cycles   = 1;
      while (!done) begin
        @(negedge clk_i);
        cycles++;
      end
      if (cycles != int'(Q_W) + 2) begin
        $error("%m: %0d cycles from start to done, expected %0d", cycles, Q_W + 2);
        errors_o++;
      end
      if (busy) begin
        $error("%m: busy with done");
        errors_o++;
      end
      if (128'(quotient) != q || (fits && 128'(remainder) != r)) begin
        $error("%m: %0d / %0d gave %0d rem %0d, expected %0d rem %0d", n, d, quotient, remainder,
               q, r);
        errors_o++;
      end
      if (!fits) saturated++;
      repeat ($urandom_range(2)) @(negedge clk_i);
    end
    $display("div %0d/%0d -> %0d bits: %0d divisions checked, %0d saturated", N_W, D_W, Q_W, OPS,
             saturated);
    done_o = 1'b1;
  end

endmodule

module tb_div;

  localparam int Configs = 5;
  localparam int NList[Configs] = '{32, 16, 62, 8, 40};
  localparam int DList[Configs] = '{16, 8, 40, 8, 20};
  localparam int QList[Configs] = '{16, 20, 25, 8, 40};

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
    div_check #(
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
      if (cycles > 40000) $fatal(1, "watchdog: test did not finish in %0d cycles", cycles);
    end
  end

endmodule
