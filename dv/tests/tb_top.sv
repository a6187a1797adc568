// Mildura-VR top-level testbench

module tb_top;
  import mvr_pkg::*;
  import mvr_tb_pkg::*;
  import mvr_top_tests_pkg::*;

`ifdef MVR_CFG_P4_W16
  localparam cfg_t CFG = CFG_P4_W16;
`elsif MVR_CFG_P16_W64
  localparam cfg_t CFG = CFG_P16_W64;
`elsif MVR_CFG_P8_W64
  localparam cfg_t CFG = CFG_P8_W64;
`elsif MVR_CFG_SMALL
  localparam cfg_t CFG = CFG_SMALL;
`else
  localparam cfg_t CFG = CFG_DEFAULT;
`endif

  // Clock, counted in cycles
  logic clk = 0;
  logic rst_n;
  logic irq;
  always #5 clk = ~clk;

  mvr_tb_ctrl_if ctrl (.clk_i(clk));

  // Assert reset with an edge, so the asynchronous resets act before the first clock
  initial begin
    ctrl.rst_n = 1;
    #1 ctrl.rst_n = 0;
  end
  assign rst_n = ctrl.rst_n;
  assign ctrl.irq = irq;

  mvr_tb_apb_if apb (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  mvr_tb_axi_if vox0 (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  mvr_tb_axi_if vox1 (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  mvr_tb_axi_if shr (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  mvr_top #(
      .CFG(CFG)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .apb_req_i (apb.req),
      .apb_rsp_o (apb.rsp),
      .vox0_req_o(vox0.req),
      .vox0_rsp_i(vox0.rsp),
      .vox1_req_o(vox1.req),
      .vox1_rsp_i(vox1.rsp),
      .shr_req_o (shr.req),
      .shr_rsp_i (shr.rsp),
      .irq_o     (irq)
  );

`ifdef MVR_TEST_RING_ROWS
  // Test build whose traversal checks the tiles against a smaller accumulator ring
  defparam u_dut.u_traverse.RING_ROWS = `MVR_TEST_RING_ROWS;
`endif

  mvr_tb_backdoor u_backdoor ();

  // Cycle watchdog
  longint unsigned cycles = 0;
  longint unsigned max_cycles = 2_000_000;
  string test_name;
  int unsigned seed;
  mvr_tb_env env;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles == max_cycles) begin
      if (env != null) env.report_progress();
      $fatal(1, "%s seed %0d: watchdog after %0d cycles", test_name, seed, max_cycles);
    end
  end

  initial begin
    mvr_top_tests tests;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
    $display("[%s] seed %0d, NPIPE %0d, W %0d, MAX_DIM %0d", test_name, seed, CFG.npipe,
             CFG.strip_w, CFG.max_dim);
    apb.req = '0;
    env = new(test_name, seed, CFG, vox0, vox1, shr, apb, ctrl);
    if ($test$plusargs("throughput")) env.set_throughput();
    if ($test$plusargs("loopback")) env.loopback = 1;
    void'($value$plusargs("bresp_delay=%d", env.shr.b_delay_max));

    // Interleaved read data and early write data on every port, for any test
    begin
      int percent, beats;
      if ($value$plusargs("axi_interleave=%d", percent)) begin
        foreach (env.vox[p]) env.vox[p].interleave_pct = percent;
        env.shr.interleave_pct = percent;
      end
      if ($value$plusargs("axi_early_w=%d", beats)) env.shr.early_w_beats = beats;
    end
    env.flipper = u_backdoor.handle();
    void'($value$plusargs("dump_dir=%s", env.dump_dir));
    env.start();
    tests = new(env);

    // Leave reset between edges and access APB in the very first cycle
    repeat (5) @(posedge clk);
    @(negedge clk) ctrl.rst_n <= 1;
    if (!env.loopback) begin
      bit [31:0] id;
      bit slverr;
      env.host.transfer(0, REG_ID, 0, 0, id, slverr, 1);
      if (id != MVR_ID_VALUE || slverr)
        env.fail("reset", $sformatf(
                 "ID read in the first cycle after reset: %08h, slverr %0b", id, slverr));
    end
    env.configure();
    tests.run(test_name);
    env.check_fetches();
    if (test_name inside {"throughput", "throughput_skip", "frame_256", "render_warp"})
      u_dut.u_slicebuf.u_issue.u_perf.report();
    env.report_coverage();
    $display("[%s] %0d jobs submitted, %0d checked, %0d cycles", test_name, env.jobs_submitted,
             env.jobs_checked, cycles);
    if (!env.passed() || env.jobs_checked != env.jobs_submitted)
      $fatal(1, "%s seed %0d: %0d errors", test_name, seed, env.errors);
    $display("TEST PASSED");
    $finish;
  end

  // Check the ports
  `include "mvr_tb_port_checks.svh"
endmodule
