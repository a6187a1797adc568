// Gradient unit test

module tb_gradient;

  import mvr_pkg::*;

  localparam int unsigned Checks = 6;
  localparam int unsigned WatchdogCycles = 2000000;

  logic clk;
  logic [Checks-1:0] done;
  int errors[Checks];

  initial clk = 1'b0;
  always #5 clk = !clk;

  gr_lane_check u_lane (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  gr_path_check #(
      .CFG(CFG_DEFAULT),
      .ID (1)
  ) u_default (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  gr_path_check #(
      .CFG(CFG_P4_W16),
      .ID (2)
  ) u_p4_w16 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  gr_path_check #(
      .CFG(CFG_P16_W64),
      .ID (3)
  ) u_p16_w64 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  gr_path_check #(
      .CFG(CFG_P8_W64),
      .ID (4)
  ) u_p8_w64 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  gr_report_check #(
      .CFG(CFG_DEFAULT),
      .ID (5)
  ) u_report (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  // Wait for every check
  initial begin
    wait (&done);
    for (int index = 0; index < Checks; index++) begin
      if (errors[index] != 0) $fatal(1, "check %0d: %0d errors", index, errors[index]);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(WatchdogCycles * 10);
    $fatal(1, "watchdog: not finished after %0d cycles", WatchdogCycles);
  end

endmodule
