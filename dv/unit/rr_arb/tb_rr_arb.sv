// Round-robin arbiter unit test

module rr_arb_check #(
    parameter int unsigned N   = 5,
    parameter int unsigned OPS = 4000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned IdxW = N > 1 ? $clog2(N) : 1;

  logic [N-1:0] req;
  logic [N-1:0] grant;
  logic [IdxW-1:0] grant_idx;
  logic advance;
  int pointer;
  int waited[N];
  int longest_wait;
  int grants;

  mvr_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req),
      .grant_o    (grant),
      .grant_idx_o(grant_idx),
      .advance_i  (advance)
  );

  // Reference winner: the first requester at or after the pointer, wrapping
  function automatic int winner(input logic [N-1:0] requests, input int first);
    for (int offset = 0; offset < int'(N); offset++) begin
      if (requests[(first+offset)%N]) return (first + offset) % N;
    end
    return -1;
  endfunction

  initial begin
    int expected;
    done_o       = 1'b0;
    errors_o     = 0;
    pointer      = 0;
    longest_wait = 0;
    grants       = 0;
    req          = '0;
    advance      = 1'b0;
    foreach (waited[index]) waited[index] = 0;
    wait (rst_ni);
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk_i);

      // Keep a request up until it is granted, and add new ones at random
      if (advance) req[expected] = 1'b0;
      for (int index = 0; index < int'(N); index++) begin
        if (!req[index] || $urandom_range(9) == 0) req[index] = $urandom_range(99) < 50;
      end
      if (op % 1000 > 900) req = '1;
      #1;

      // Compare with the reference
      expected = winner(req, pointer);
      if (expected < 0 ? grant != '0 : (grant != N'(1) << expected || int'(grant_idx) != expected))
      begin
        $error("%m: requests %b pointer %0d granted %b (%0d), expected %0d", req, pointer, grant,
               grant_idx, expected);
        errors_o++;
      end

      // Advance on most grants and track how long each requester waits
      advance = expected >= 0 && $urandom_range(9) != 0;
      if (advance) begin
        pointer = (expected + 1) % N;
        grants++;
        for (int index = 0; index < int'(N); index++) begin
          if (index == expected) begin
            waited[index] = 0;
          end else if (req[index]) begin
            waited[index]++;
            if (waited[index] > longest_wait) longest_wait = waited[index];
          end else begin
            waited[index] = 0;
          end
        end
      end
    end
    if (longest_wait > int'(N) - 1) begin
      $error("%m: a requester waited %0d grants, at most %0d allowed", longest_wait, N - 1);
      errors_o++;
    end
    $display("rr_arb %0d requesters: %0d grants, longest wait %0d grants", N, grants, longest_wait);
    done_o = 1'b1;
  end

endmodule

module tb_rr_arb;

  localparam int Configs = 4;
  localparam int NList[Configs] = '{1, 2, 5, 8};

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
    rr_arb_check #(
        .N(NList[index])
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
