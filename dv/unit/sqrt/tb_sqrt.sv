// Square root unit test

module sqrt_check #(
    parameter int unsigned IN_W = 40,
    parameter int unsigned OPS = 3000,
    parameter bit EXHAUSTIVE = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned ROOT_W = (IN_W + 1) / 2;
  localparam int unsigned Latency = mvr_pkg::sqrt_latency(IN_W);
  localparam longint Count = EXHAUSTIVE ? (longint'(1) << IN_W) : longint'(OPS);

  typedef struct {
    longint due;
    logic [IN_W-1:0] radicand;
    logic [ROOT_W-1:0] root;
  } result_t;

  logic valid;
  logic [IN_W-1:0] radicand;
  logic valid_out;
  logic [ROOT_W-1:0] root;
  result_t expected[$];
  longint cycle;
  longint checked;

  mvr_sqrt #(
      .IN_W(IN_W)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid),
      .radicand_i(radicand),
      .valid_o   (valid_out),
      .root_o    (root)
  );

  // Reference root by bisection on the square, exact for any width
  function automatic logic [ROOT_W-1:0] reference(input logic [IN_W-1:0] x);
    logic [127:0] low;
    logic [127:0] high;
    logic [127:0] middle;
    low  = 0;
    high = 128'(1) << ROOT_W;
    while (high - low > 1) begin
      middle = (low + high) >> 1;
      if (middle * middle <= 128'(x)) low = middle;
      else high = middle;
    end
    return ROOT_W'(low);
  endfunction

  function automatic logic [IN_W-1:0] random_radicand();
    logic [127:0] value;
    logic [127:0] base;
    value = {$urandom(), $urandom(), $urandom(), $urandom()};
    value &= (128'(1) << IN_W) - 1;
    base = 128'(reference(IN_W'(value)));
    case ($urandom_range(
        5
    ))
      0: value = base * base;
      1: value = base * base - 1;
      2: value = (128'(1) << IN_W) - 1;
      3: value = value >> $urandom_range(IN_W - 1);
      default: ;
    endcase
    return IN_W'(value);
  endfunction

  initial begin
    result_t entry;
    done_o   = 1'b0;
    errors_o = 0;
    checked  = 0;
    cycle    = 0;
    valid    = 1'b0;
    wait (rst_ni);
    for (longint op = 0; op < Count + longint'(Latency) + 2; op++) begin
      @(negedge clk_i);
      cycle++;

      // Check the root due now
      if (expected.size() > 0 && expected[0].due == cycle) begin
        entry = expected.pop_front();
        if (!valid_out || root !== entry.root) begin
          $error("%m: sqrt(%0d) gave %0d valid %b, expected %0d", entry.radicand, root, valid_out,
                 entry.root);
          errors_o++;
        end
        checked++;
      end else if (valid_out !== 1'b0) begin
        $error("%m: valid_o without an operation at cycle %0d", cycle);
        errors_o++;
      end

      // Account for the radicand sampled at the last edge
      if (valid) begin
        entry.due      = cycle + longint'(Latency) - 1;
        entry.radicand = radicand;
        entry.root     = reference(radicand);
        expected.push_back(entry);
      end

      // Drive the next radicand
      if (EXHAUSTIVE) begin
        valid    = op < Count;
        radicand = IN_W'(op);
      end else begin
        valid    = op < Count && $urandom_range(3) != 0;
        radicand = random_radicand();
      end
    end
    if (expected.size() != 0) begin
      $error("%m: %0d roots never came", expected.size());
      errors_o++;
    end
    $display("sqrt of %0d bits, latency %0d: %0d roots checked%s", IN_W, Latency, checked,
             EXHAUSTIVE ? " (every radicand)" : "");
    done_o = 1'b1;
  end

endmodule

module tb_sqrt;

  localparam int Configs = 6;
  localparam int WidthList[Configs] = '{8, 13, 16, 41, 42, 64};
  localparam bit ExhaustiveList[Configs] = '{1, 1, 1, 0, 0, 0};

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
    sqrt_check #(
        .IN_W      (WidthList[index]),
        .EXHAUSTIVE(ExhaustiveList[index])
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
      if (cycles > 70000) $fatal(1, "watchdog: test did not finish in %0d cycles", cycles);
    end
  end

endmodule
