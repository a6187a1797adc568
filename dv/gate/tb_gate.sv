// Gate-level top-level testbench

module tb_gate;
  import mvr_pkg::*;
  import mvr_tb_pkg::*;
  import mvr_top_tests_pkg::*;

`include "mvr_gate_cfg.svh"

  localparam cfg_t CFG = GATE_CFG;

  // Clock, counted in cycles
  logic clk = 0;
  logic rst_n;
  logic irq;
  always #5 clk = ~clk;

  mvr_tb_ctrl_if ctrl (.clk_i(clk));

  // Assert reset with an edge, so the asynchronous resets act before the first clock
  initial begin
    ctrl.rst_n = 1;
    #2 ctrl.rst_n = 0;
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

  // The netlist has the packed structs as plain vectors of the same width, and no parameter
`ifdef MVR_GATE_NETLIST
  mvr_top u_dut (
`else
  mvr_top #(
      .CFG(CFG)
  ) u_dut (
`endif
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

  // Cycle watchdog
  longint unsigned cycles = 0;
  longint unsigned release_cycle = 0;
  longint unsigned max_cycles = 400_000;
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

  // Control outputs of the top level
  localparam int unsigned CONTROLS = 18;
  localparam string CONTROL_NAMES[CONTROLS] = '{
      "apb pready",
      "apb pslverr",
      "irq",
      "vox0 ar_valid",
      "vox0 r_ready",
      "vox0 aw_valid",
      "vox0 w_valid",
      "vox0 b_ready",
      "vox1 ar_valid",
      "vox1 r_ready",
      "vox1 aw_valid",
      "vox1 w_valid",
      "vox1 b_ready",
      "shr ar_valid",
      "shr r_ready",
      "shr aw_valid",
      "shr w_valid",
      "shr b_ready"
  };
  logic [0:CONTROLS-1] controls;
  assign controls = {
    apb.rsp.pready,
    apb.rsp.pslverr,
    irq,
    vox0.req.ar_valid,
    vox0.req.r_ready,
    vox0.req.aw_valid,
    vox0.req.w_valid,
    vox0.req.b_ready,
    vox1.req.ar_valid,
    vox1.req.r_ready,
    vox1.req.aw_valid,
    vox1.req.w_valid,
    vox1.req.b_ready,
    shr.req.ar_valid,
    shr.req.r_ready,
    shr.req.aw_valid,
    shr.req.w_valid,
    shr.req.b_ready
  };

  // Count the control outputs that are unknown before reset
  // A run whose registers were given a start value shows none, and the test then fails.
  int unsigned unknown_before_reset = 0;
  initial begin
    #1;
    for (int signal = 0; signal < CONTROLS; signal++)
      if ($isunknown(controls[signal])) unknown_before_reset++;
  end

  // Sample the control outputs on both clock edges once reset is released
  bit released = 0;
  longint unsigned control_samples = 0;
  int unsigned unknown_samples = 0;
  always @(clk) begin
    if (released) begin
      control_samples++;
      for (int signal = 0; signal < CONTROLS; signal++) begin
        if (controls[signal] !== 1'b0 && controls[signal] !== 1'b1) begin
          unknown_samples++;
          if (unknown_samples <= 20)
            $error("%s is %b at cycle %0d after reset release", CONTROL_NAMES[signal],
                   controls[signal], cycles - release_cycle);
        end
      end
    end
  end

  // Report progress while the slow netlist runs
  always @(posedge clk) begin
    if (cycles != 0 && cycles % 5_000 == 0)
      $display("[%s] cycle %0d, %0d jobs checked, %0d control output samples", test_name, cycles,
               env == null ? 0 : env.jobs_checked, control_samples);
  end

  initial begin
    mvr_top_tests tests;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = $urandom;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($urandom(seed));
`ifdef MVR_GATE_NETLIST
    $display("[%s] netlist, seed %0d, NPIPE %0d, W %0d, MAX_DIM %0d", test_name, seed, CFG.npipe,
             CFG.strip_w, CFG.max_dim);
`else
    $display("[%s] RTL, seed %0d, NPIPE %0d, W %0d, MAX_DIM %0d", test_name, seed, CFG.npipe,
             CFG.strip_w, CFG.max_dim);
`endif
    apb.req = '0;
    env = new(test_name, seed, CFG, vox0, vox1, shr, apb, ctrl);
    env.start();
    tests = new(env);

    // Note the control outputs still unknown at the end of reset
    repeat (5) @(posedge clk);
    for (int signal = 0; signal < CONTROLS; signal++)
      if ($isunknown(controls[signal]))
        $display("[%s] %s still unknown in reset", test_name, CONTROL_NAMES[signal]);

    // Leave reset between edges and access APB in the very first cycle
    @(negedge clk) ctrl.rst_n <= 1;
    released = 1;
    release_cycle = cycles;
    $display("[%s] reset released at cycle %0d", test_name, cycles);
    begin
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
    $display("[%s] %0d jobs submitted, %0d checked, %0d cycles", test_name, env.jobs_submitted,
             env.jobs_checked, cycles);
    $display("[%s] control outputs: %0d of %0d unknown before reset", test_name,
             unknown_before_reset, CONTROLS);
    $display("[%s] control outputs: %0d samples since reset release, %0d unknown", test_name,
             control_samples, unknown_samples);
    if (unknown_before_reset == 0)
      $fatal(1, "%s seed %0d: every control output was known before reset, so the run did not start from x",
             test_name, seed);
    if (unknown_samples != 0 || control_samples == 0)
      $fatal(1, "%s seed %0d: %0d unknown control output samples", test_name, seed,
             unknown_samples);
    if (!env.passed() || env.jobs_checked != env.jobs_submitted || env.jobs_checked == 0)
      $fatal(1, "%s seed %0d: %0d errors", test_name, seed, env.errors);
    $display("TEST PASSED");
    $finish;
  end

  // Check the ports
  `include "mvr_tb_port_checks.svh"
endmodule
