// Multiplier unit test

module mul_check #(
    parameter int unsigned A_W = 12,
    parameter int unsigned B_W = 12,
    parameter bit SIGNED = 1'b0,
    parameter int unsigned OPS = 3000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned P_W = A_W + B_W;
  localparam int unsigned Latency = mvr_pkg::mul_latency(A_W, B_W, SIGNED);

  typedef struct {
    longint due;
    logic [P_W-1:0] product;
  } result_t;

  logic valid;
  logic [A_W-1:0] a;
  logic [B_W-1:0] b;
  logic valid_out;
  logic [P_W-1:0] product;
  result_t expected[$];
  longint cycle;
  int checked;

  mvr_mul #(
      .A_W   (A_W),
      .B_W   (B_W),
      .SIGNED(SIGNED)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid),
      .a_i    (a),
      .b_i    (b),
      .valid_o(valid_out),
      .p_o    (product)
  );

  // Pick operands, often at the ends of the range
  function automatic logic [63:0] operand(input int unsigned width);
    logic [63:0] value;
    value = {$urandom(), $urandom()};
    case ($urandom_range(
        7
    ))
      0: value = '0;
      1: value = '1;
      2: value = 64'(1) << (width - 1);
      3: value = (64'(1) << (width - 1)) - 1;
      default: ;
    endcase
    return value;
  endfunction

  // Reference product in plain arithmetic
  function automatic logic [P_W-1:0] reference(input logic [A_W-1:0] x, input logic [B_W-1:0] y);
    logic signed [P_W-1:0] signed_product;
    logic [P_W-1:0] unsigned_product;
    signed_product   = P_W'($signed(x)) * P_W'($signed(y));
    unsigned_product = P_W'(x) * P_W'(y);
    return SIGNED ? P_W'(signed_product) : unsigned_product;
  endfunction

  initial begin
    result_t entry;
    done_o   = 1'b0;
    errors_o = 0;
    checked  = 0;
    cycle    = 0;
    valid    = 1'b0;
    wait (rst_ni);
    for (int op = 0; op < OPS + int'(Latency) + 2; op++) begin
      @(negedge clk_i);
      cycle++;

      // Check the product due now
      if (expected.size() > 0 && expected[0].due == cycle) begin
        entry = expected.pop_front();
        if (!valid_out || product !== entry.product) begin
          $error("%m: product %h valid %b, expected %h", product, valid_out, entry.product);
          errors_o++;
        end
        checked++;
      end else if (valid_out !== 1'b0) begin
        $error("%m: valid_o without an operation at cycle %0d", cycle);
        errors_o++;
      end

      // Account for the operands sampled at the last edge
      if (valid) begin
        entry.due     = cycle + longint'(Latency) - 1;
        entry.product = reference(a, b);
        expected.push_back(entry);
      end

      // Drive the next operands
      valid = op < OPS && $urandom_range(3) != 0;
      a     = valid ? A_W'(operand(A_W)) : 'x;
      b     = valid ? B_W'(operand(B_W)) : 'x;
    end
    if (expected.size() != 0) begin
      $error("%m: %0d products never came", expected.size());
      errors_o++;
    end
    $display("mul %0dx%0d %s, latency %0d: %0d products checked", A_W, B_W,
             SIGNED ? "signed" : "unsigned", Latency, checked);
    done_o = 1'b1;
  end

endmodule

module tb_mul;

  localparam int Configs = 10;
  localparam int AList[Configs] = '{12, 12, 16, 24, 32, 20, 36, 13, 7, 48};
  localparam int BList[Configs] = '{12, 12, 16, 24, 16, 26, 36, 7, 30, 40};
  localparam bit SignedList[Configs] = '{0, 1, 1, 0, 1, 0, 1, 1, 0, 1};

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
    mul_check #(
        .A_W   (AList[index]),
        .B_W   (BList[index]),
        .SIGNED(SignedList[index])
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
