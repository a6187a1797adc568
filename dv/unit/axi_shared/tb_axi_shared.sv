// Shared manager unit test

module tb_axi_shared;

  import mvr_pkg::*;
  import shared_tb_pkg::*;

  localparam int unsigned ClockPeriod = 10;
  localparam longint WatchdogCycles = 400000;
  localparam int unsigned NumClients = 8;
  localparam int unsigned Favoured = 2;
  localparam int unsigned FavourLimit = 3;
  localparam int unsigned MaxOutstanding = 8;

  // Longest wait in grants to other clients: the favoured client may win FavourLimit times
  // before each turn of another client, and round robin serves every other client once
  localparam int unsigned AwWaitBound = (NumClients - 1) * (FavourLimit + 1);
  localparam int unsigned ArWaitBound = NumClients - 1;

  logic clk;
  logic rst_n;
  longint cycle;
  int errors;

  axi_req_t client_req[NumClients];
  axi_rsp_t client_rsp[NumClients];
  axi_req_t mgr_req;
  axi_rsp_t mgr_rsp;
  axi_rsp_t dut_rsp;
  logic [31:0] rsp_timeout;
  logic timeout;
  logic [NumClients-1:0] ar_accepted;
  logic [NumClients-1:0] aw_presented;
  bit probe_on;
  bit probe_active;
  axi_rsp_t probe_rsp;

  mvr_axi_shared #(
      .axi_req_t   (axi_req_t),
      .axi_rsp_t   (axi_rsp_t),
      .NCLIENT     (NumClients),
      .FAVOURED    (Favoured),
      .FAVOUR_LIMIT(FavourLimit)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .client_req_i  (client_req),
      .client_rsp_o  (client_rsp),
      .mgr_req_o     (mgr_req),
      .mgr_rsp_i     (dut_rsp),
      .rsp_timeout_i (rsp_timeout),
      .timeout_o     (timeout),
      .ar_accepted_o (ar_accepted),
      .aw_presented_o(aw_presented)
  );

  // The manager sees the memory's response, or a random one while the probe is active
  assign dut_rsp = probe_active ? probe_rsp : mgr_rsp;

  for (genvar index = 0; index < NumClients; index++) begin : g_client
    shared_client #(
        .INDEX(index)
    ) u_client (
        .clk_i (clk),
        .rst_ni(rst_n),
        .req_o (client_req[index]),
        .rsp_i (client_rsp[index])
    );
  end

  shared_memory #(
      .IDS(NumClients)
  ) u_memory (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (mgr_req),
      .rsp_o (mgr_rsp)
  );

  int failures_of[string];

  task automatic fail(string text, string kind);
    errors++;
    if (!failures_of.exists(kind)) failures_of[kind] = 0;
    failures_of[kind]++;
    if (failures_of[kind] <= 3) $error("cycle %0d: %s", cycle, text);
  endtask

  // ---------------------------------------------------------------------
  // Bus monitor
  // ---------------------------------------------------------------------

  axi_req_t last_req;
  axi_rsp_t last_rsp;
  axi_req_t last_client_req[NumClients];
  axi_rsp_t last_client_rsp[NumClients];
  longint last_handshake;
  longint timeout_rise;
  longint idle_run;
  logic expected_timeout;
  int aw_waited[NumClients];
  int ar_waited[NumClients];
  int aw_longest[NumClients];
  int ar_longest[NumClients];
  int r_beats_to[NumClients];
  int b_to[NumClients];
  int r_waiting;
  int b_waiting;
  bit monitor_valid;

  task automatic reset_monitor();
    monitor_valid    = 1'b0;
    last_handshake   = cycle;
    timeout_rise     = -1;
    idle_run         = 0;
    expected_timeout = 1'b0;
    r_waiting        = 0;
    b_waiting        = 0;
    foreach (aw_waited[client]) begin
      aw_waited[client] = 0;
      ar_waited[client] = 0;
    end
  endtask

  always @(negedge clk) begin
    int aw_grants;
    int ar_grants;
    if ($time != 0 && !rst_n) begin

      // Quiet ports in reset
      if (mgr_req.ar_valid || mgr_req.aw_valid || mgr_req.w_valid || mgr_req.r_ready ||
          mgr_req.b_ready) begin
        fail("manager valid or ready in reset", "manager in reset");
      end
      foreach (client_rsp[client]) begin
        if (client_rsp[client].ar_ready || client_rsp[client].aw_ready ||
            client_rsp[client].w_ready || client_rsp[client].r_valid ||
            client_rsp[client].b_valid) begin
          fail($sformatf("client %0d port ready or valid in reset", client), "client in reset");
        end
      end
      if (timeout) fail("timeout_o in reset", "timeout in reset");
    end else if ($time != 0) begin

      // Manager payload held while valid and not ready
      if (monitor_valid) begin
        if (last_req.ar_valid && !last_rsp.ar_ready && (!mgr_req.ar_valid ||
                                                         mgr_req.ar != last_req.ar)) begin
          fail("AR dropped or changed before ready", "AR stability");
        end
        if (last_req.aw_valid && !last_rsp.aw_ready && (!mgr_req.aw_valid ||
                                                         mgr_req.aw != last_req.aw)) begin
          fail("AW dropped or changed before ready", "AW stability");
        end
        if (last_req.w_valid && !last_rsp.w_ready && (!mgr_req.w_valid ||
                                                       mgr_req.w != last_req.w)) begin
          fail("W dropped or changed before ready", "W stability");
        end
        foreach (client_rsp[client]) begin
          if (last_client_rsp[client].r_valid && !last_client_req[client].r_ready &&
              (!client_rsp[client].r_valid || client_rsp[client].r != last_client_rsp[client].r))
          begin
            fail($sformatf("R to client %0d dropped or changed before ready", client),
                 "client R stability");
          end
          if (last_client_rsp[client].b_valid && !last_client_req[client].b_ready &&
              (!client_rsp[client].b_valid || client_rsp[client].b != last_client_rsp[client].b))
          begin
            fail($sformatf("B to client %0d dropped or changed before ready", client),
                 "client B stability");
          end
        end
      end

      // Responses with none waiting reach their client in the port's cycle
      if (mgr_req.r_ready && mgr_rsp.r_valid && r_waiting == 0) begin
        int client;
        client = int'(mgr_rsp.r.id);
        if (!client_rsp[client].r_valid || client_rsp[client].r != mgr_rsp.r) begin
          fail($sformatf("R beat taken at the port not offered to client %0d in that cycle",
                         client), "R pass-through");
        end
      end
      if (mgr_req.b_ready && mgr_rsp.b_valid && b_waiting == 0) begin
        int client;
        client = int'(mgr_rsp.b.id);
        if (!client_rsp[client].b_valid || client_rsp[client].b != mgr_rsp.b) begin
          fail($sformatf("B taken at the port not offered to client %0d in that cycle",
                         client), "B pass-through");
        end
      end

      // Count responses taken at the port and not yet by a client
      r_waiting += int'(mgr_req.r_ready && mgr_rsp.r_valid);
      b_waiting += int'(mgr_req.b_ready && mgr_rsp.b_valid);
      foreach (client_req[client]) begin
        r_waiting -= int'(client_req[client].r_ready && client_rsp[client].r_valid);
        b_waiting -= int'(client_req[client].b_ready && client_rsp[client].b_valid);
      end

      // Address events of each client at the port
      foreach (client_req[client]) begin
        bit ar_expected;
        bit aw_expected;
        ar_expected = mgr_req.ar_valid && mgr_rsp.ar_ready && int'(mgr_req.ar.id) == client;
        aw_expected = mgr_req.aw_valid && int'(mgr_req.aw.id) == client &&
            !(monitor_valid && last_req.aw_valid && !last_rsp.aw_ready);
        if (ar_accepted[client] !== ar_expected) begin
          fail($sformatf("ar_accepted_o[%0d] %b, expected %b", client, ar_accepted[client],
                         ar_expected), "read address event");
        end
        if (aw_presented[client] !== aw_expected) begin
          fail($sformatf("aw_presented_o[%0d] %b, expected %b", client, aw_presented[client],
                         aw_expected), "write address event");
        end
      end

      // Timeout model: idle cycles with work pending, restarted by any handshake
      if (timeout !== expected_timeout) begin
        fail($sformatf(
             "timeout_o %b, expected %b (limit %0d, last handshake in cycle %0d)",
             timeout,
             expected_timeout,
             rsp_timeout,
             last_handshake
             ), "timeout cycle");
      end
      if (timeout && timeout_rise < 0) timeout_rise = cycle;
      if ((mgr_req.ar_valid && mgr_rsp.ar_ready) || (mgr_req.aw_valid && mgr_rsp.aw_ready) ||
          (mgr_req.w_valid && mgr_rsp.w_ready) || (mgr_req.r_ready && mgr_rsp.r_valid) ||
          (mgr_req.b_ready && mgr_rsp.b_valid)) begin
        last_handshake = cycle;
        idle_run       = 0;
      end else if (u_memory.outstanding > 0 || mgr_req.ar_valid || mgr_req.aw_valid ||
                   mgr_req.w_valid) begin
        idle_run++;
      end else begin
        idle_run = 0;
      end
      if (rsp_timeout != 0 && idle_run >= rsp_timeout) expected_timeout = 1'b1;

      // Grants to other clients while one waits
      aw_grants = 0;
      ar_grants = 0;
      foreach (client_req[client]) begin
        if (client_req[client].aw_valid && client_rsp[client].aw_ready) aw_grants++;
        if (client_req[client].ar_valid && client_rsp[client].ar_ready) ar_grants++;
        if (client_req[client].r_ready && client_rsp[client].r_valid) r_beats_to[client]++;
        if (client_req[client].b_ready && client_rsp[client].b_valid) b_to[client]++;
      end
      foreach (client_req[client]) begin
        if (client_req[client].aw_valid) begin
          if (client_rsp[client].aw_ready) begin
            aw_waited[client] = 0;
          end else begin
            aw_waited[client] += aw_grants;
            if (aw_waited[client] > aw_longest[client]) aw_longest[client] = aw_waited[client];
          end
        end
        if (client_req[client].ar_valid) begin
          if (client_rsp[client].ar_ready) begin
            ar_waited[client] = 0;
          end else begin
            ar_waited[client] += ar_grants;
            if (ar_waited[client] > ar_longest[client]) ar_longest[client] = ar_waited[client];
          end
        end
      end
      monitor_valid = 1'b1;
    end
    last_req        = mgr_req;
    last_rsp        = mgr_rsp;
    last_client_req = client_req;
    last_client_rsp = client_rsp;
    if (errors > 2000) $fatal(1, "too many failures");
  end

  // ---------------------------------------------------------------------
  // Input probe
  // ---------------------------------------------------------------------

  // Change every manager port input within the cycle and require the port outputs to hold
  // Every input settles by the third time unit after the edge, and the probe ends before the
  // clients and the memory sample at the falling edge.
  always @(posedge clk) begin
    axi_req_t settled;
    #3;
    if (probe_on && rst_n) begin
      settled = mgr_req;
      for (int bit_index = 0; bit_index < $bits(axi_rsp_t); bit_index++) begin
        probe_rsp[bit_index] = 1'($urandom);
      end
      probe_active = 1'b1;
      #1;
      if (mgr_req !== settled) begin
        fail($sformatf("manager port outputs changed with its inputs in the same cycle:%s",
                       changed_fields(settled, mgr_req)), "same-cycle path");
      end
      probe_active = 1'b0;
    end
  end

  // Name the channels that differ
  function automatic string changed_fields(axi_req_t settled, axi_req_t probed);
    string names;
    names = "";
    if (settled.ar_valid !== probed.ar_valid || settled.ar !== probed.ar) names = {names, " AR"};
    if (settled.aw_valid !== probed.aw_valid || settled.aw !== probed.aw) names = {names, " AW"};
    if (settled.w_valid !== probed.w_valid || settled.w !== probed.w) names = {names, " W"};
    if (settled.r_ready !== probed.r_ready) names = {names, " r_ready"};
    if (settled.b_ready !== probed.b_ready) names = {names, " b_ready"};
    return names;
  endfunction

  // ---------------------------------------------------------------------
  // Test steps
  // ---------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (cycle > WatchdogCycles) $fatal(1, "watchdog: test did not finish in %0d cycles", cycle);
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_clients(int reads, int writes, int valid_percent, int ready_percent,
                             int max_len);
    `define SET_CLIENT(INDEX) \
      g_client[INDEX].u_client.reads_left    = reads; \
      g_client[INDEX].u_client.writes_left   = writes; \
      g_client[INDEX].u_client.valid_percent = valid_percent; \
      g_client[INDEX].u_client.ready_percent = ready_percent; \
      g_client[INDEX].u_client.max_len       = max_len;
    `SET_CLIENT(0)
    `SET_CLIENT(1)
    `SET_CLIENT(2)
    `SET_CLIENT(3)
    `SET_CLIENT(4)
    `SET_CLIENT(5)
    `SET_CLIENT(6)
    `SET_CLIENT(7)
    `undef SET_CLIENT
  endtask

  function automatic bit clients_idle();
    return g_client[0].u_client.idle() && g_client[1].u_client.idle() &&
        g_client[2].u_client.idle() && g_client[3].u_client.idle() &&
        g_client[4].u_client.idle() && g_client[5].u_client.idle() &&
        g_client[6].u_client.idle() && g_client[7].u_client.idle();
  endfunction

  function automatic bit clients_done();
    int left;
    left = g_client[0].u_client.reads_left + g_client[0].u_client.writes_left +
        g_client[1].u_client.reads_left + g_client[1].u_client.writes_left +
        g_client[2].u_client.reads_left + g_client[2].u_client.writes_left +
        g_client[3].u_client.reads_left + g_client[3].u_client.writes_left +
        g_client[4].u_client.reads_left + g_client[4].u_client.writes_left +
        g_client[5].u_client.reads_left + g_client[5].u_client.writes_left +
        g_client[6].u_client.reads_left + g_client[6].u_client.writes_left +
        g_client[7].u_client.reads_left + g_client[7].u_client.writes_left;
    return left == 0 && clients_idle();
  endfunction

  // Wait for every client to finish, with a bound
  task automatic drain(string phase, int limit);
    int waited;
    waited = 0;
    while (!clients_done() && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    if (!clients_done())
      fail($sformatf("%s: clients not finished after %0d cycles", phase, limit), "hang");
  endtask

  // Every beat a client expects must be in memory
  task automatic compare_memory(string phase);
    int beats;
    beats = 0;
    `define COMPARE_CLIENT(INDEX) \
      foreach (g_client[INDEX].u_client.expected[addr]) begin \
        beats++; \
        if (u_memory.read_beat(addr) !== g_client[INDEX].u_client.expected[addr]) begin \
          fail($sformatf("%s: memory at 0x%010h holds 0x%032h, client %0d wrote 0x%032h", \
                         phase, addr, u_memory.read_beat(addr), INDEX, \
                         g_client[INDEX].u_client.expected[addr]), "write landed"); \
        end \
      end
    `COMPARE_CLIENT(0)
    `COMPARE_CLIENT(1)
    `COMPARE_CLIENT(2)
    `COMPARE_CLIENT(3)
    `COMPARE_CLIENT(4)
    `COMPARE_CLIENT(5)
    `COMPARE_CLIENT(6)
    `COMPARE_CLIENT(7)
    `undef COMPARE_CLIENT
    $display("axi_shared: %s: %0d written beats found in memory", phase, beats);
  endtask

  // Responses reached the client whose ID they carry
  task automatic compare_routing(string phase);
    for (int client = 0; client < int'(NumClients); client++) begin
      if (r_beats_to[client] != u_memory.read_beats_sent[client] ||
          b_to[client] != u_memory.write_responses_sent[client]) begin
        fail($sformatf(
             "%s: client %0d took %0d read beats and %0d write responses, memory sent \
%0d and %0d with its ID",
             phase,
             client,
             r_beats_to[client],
             b_to[client],
             u_memory.read_beats_sent[client],
             u_memory.write_responses_sent[client]
             ), "routing");
      end
    end
  endtask

  // Reset everything, taking the memory contents of cut writes as the new expectation
  task automatic apply_reset(int cycles);
    // Assert reset away from the monitor's sampling edge
    @(posedge clk);
    #2 rst_n = 1'b0;
    `define RESYNC_CLIENT(INDEX) \
      foreach (g_client[INDEX].u_client.writes[entry]) begin \
        for (int beat = 0; beat <= g_client[INDEX].u_client.writes[entry].len; beat++) begin \
          axi_addr_t addr; \
          addr = g_client[INDEX].u_client.writes[entry].addr + axi_addr_t'(beat * BeatBytes); \
          g_client[INDEX].u_client.expected[addr] = u_memory.read_beat(addr); \
        end \
      end \
      g_client[INDEX].u_client.clear_state();
    `RESYNC_CLIENT(0)
    `RESYNC_CLIENT(1)
    `RESYNC_CLIENT(2)
    `RESYNC_CLIENT(3)
    `RESYNC_CLIENT(4)
    `RESYNC_CLIENT(5)
    `RESYNC_CLIENT(6)
    `RESYNC_CLIENT(7)
    `undef RESYNC_CLIENT
    set_clients(0, 0, 60, 70, 15);
    u_memory.clear_state();
    u_memory.stopped = 1'b0;
    wait_cycles(cycles);
    #1 rst_n = 1'b1;
    reset_monitor();
    foreach (r_beats_to[client]) begin
      r_beats_to[client]                    = 0;
      b_to[client]                          = 0;
      u_memory.read_beats_sent[client]      = 0;
      u_memory.write_responses_sent[client] = 0;
    end
  endtask

  task automatic memory_timing(int ready_percent, int latency_max, int switch_percent);
    u_memory.ar_ready_percent = ready_percent;
    u_memory.aw_ready_percent = ready_percent;
    u_memory.w_ready_percent  = ready_percent;
    u_memory.latency_min      = 1;
    u_memory.latency_max      = latency_max;
    u_memory.switch_percent   = switch_percent;
  endtask

  // Random traffic from every client
  task automatic test_random(int pass);
    string phase;
    phase = $sformatf("random pass %0d", pass);
    $display("axi_shared: %s", phase);
    rsp_timeout = pass == 2 ? 32'($urandom_range(2, 12)) : pass[0] ? 32'd0 : 32'd5000;
    memory_timing($urandom_range(30, 100), $urandom_range(1, 60), $urandom_range(0, 60));
    set_clients(40, 40, $urandom_range(20, 100), $urandom_range(20, 100), 15);
    drain(phase, 100000);
    compare_memory(phase);
    compare_routing(phase);
    if (timeout_rise >= 0) begin
      $display("axi_shared: timeout_o rose in cycle %0d with limit %0d", timeout_rise, rsp_timeout);
      apply_reset(2);
    end
  endtask

  // Client 2 writes back to back while the others read and write
  task automatic test_starvation();
    string phase;
    phase = "favoured client hammering writes";
    $display("axi_shared: %s", phase);
    rsp_timeout = '0;
    memory_timing(100, 10, 30);
    foreach (aw_longest[client]) begin
      aw_longest[client] = 0;
      ar_longest[client] = 0;
    end
    set_clients(30, 30, 50, 100, 3);
    g_client[Favoured].u_client.writes_left   = 600;
    g_client[Favoured].u_client.reads_left    = 0;
    g_client[Favoured].u_client.valid_percent = 100;
    g_client[Favoured].u_client.max_writes    = 8;
    drain(phase, 100000);
    g_client[Favoured].u_client.max_writes = 3;
    compare_memory(phase);
    compare_routing(phase);
    for (int client = 0; client < int'(NumClients); client++) begin
      $display("axi_shared: client %0d waited at most %0d write and %0d read grants", client,
               aw_longest[client], ar_longest[client]);
      if (aw_longest[client] > AwWaitBound) begin
        fail(
            $sformatf(
            "client %0d waited %0d write grants, bound %0d", client, aw_longest[client], AwWaitBound
            ), "write starvation");
      end
      if (ar_longest[client] > ArWaitBound) begin
        fail($sformatf(
             "client %0d waited %0d read grants, bound %0d", client, ar_longest[client], ArWaitBound
             ), "read starvation");
      end
    end
  endtask

  // Memory stops answering with bursts outstanding
  task automatic test_timeout(int limit);
    longint stop_cycle;
    string  phase;
    phase = $sformatf("response timeout %0d", limit);
    $display("axi_shared: %s", phase);
    rsp_timeout = limit;
    memory_timing(80, 30, 30);
    set_clients(1000, 1000, 60, 80, 15);
    wait_cycles($urandom_range(50, 300));
    while (u_memory.outstanding == 0) wait_cycles(1);
    u_memory.stopped = 1'b1;
    stop_cycle = cycle;
    set_clients(0, 0, 60, 80, 15);
    while (timeout_rise < 0 && cycle < stop_cycle + 4 * limit + 2000) wait_cycles(1);
    if (limit != 0 && timeout_rise < 0)
      fail($sformatf("%s: timeout_o never rose", phase), "timeout missing");
    if (timeout_rise >= 0) begin
      $display("axi_shared: last handshake in cycle %0d, timeout_o from cycle %0d", last_handshake,
               timeout_rise);
    end

    // The timeout stays set while the memory answers again
    u_memory.stopped = 1'b0;
    wait_cycles(200);
    if (limit != 0 && !timeout) fail("timeout_o not sticky", "timeout sticky");
    apply_reset($urandom_range(1, 4));
  endtask

  // Nothing outstanding, so no timeout however long the wait
  task automatic test_idle_no_timeout();
    $display("axi_shared: idle port with a short timeout");
    rsp_timeout = 32'd8;
    wait_cycles(300);
    if (timeout) fail("timeout_o rose with nothing outstanding", "idle timeout");
  endtask

  // Reset in the middle of traffic, then requests in the first cycle after it
  task automatic test_reset_in_traffic(int pass);
    string phase;
    phase = $sformatf("reset in traffic %0d", pass);
    $display("axi_shared: %s", phase);
    rsp_timeout = 32'd5000;
    memory_timing(70, 30, 30);
    set_clients(1000, 1000, 70, 70, 15);
    wait_cycles($urandom_range(20, 400));
    #($urandom_range(2, ClockPeriod / 2 - 1));
    apply_reset($urandom_range(1, 5));
    set_clients(20, 20, 100, 70, 15);
    drain(phase, 100000);
    compare_memory(phase);
    compare_routing(phase);
  endtask

  initial begin
    errors       = 0;
    rsp_timeout  = '0;
    probe_on     = 1'b1;
    probe_active = 1'b0;
    probe_rsp    = '0;
    foreach (aw_longest[client]) begin
      aw_longest[client] = 0;
      ar_longest[client] = 0;
      r_beats_to[client] = 0;
      b_to[client]       = 0;
    end
    rst_n = 1'b0;
    reset_monitor();
    wait_cycles(3);
    #1 rst_n = 1'b1;

    for (int pass = 0; pass < 4; pass++) test_random(pass);
    test_starvation();
    test_idle_no_timeout();
    for (int pass = 0; pass < 3; pass++) test_reset_in_traffic(pass);
    test_timeout($urandom_range(20, 200));
    test_timeout(1);
    test_timeout(0);
    test_timeout($urandom_range(2, 40));
    test_random(9);

    errors += u_memory.errors + g_client[0].u_client.errors + g_client[1].u_client.errors +
        g_client[2].u_client.errors + g_client[3].u_client.errors + g_client[4].u_client.errors +
        g_client[5].u_client.errors + g_client[6].u_client.errors + g_client[7].u_client.errors;
    $display("axi_shared: at most %0d bursts outstanding on the manager port",
             u_memory.most_outstanding);
    if (u_memory.most_outstanding > MaxOutstanding) begin
      fail($sformatf(
           "%0d bursts outstanding, at most %0d allowed", u_memory.most_outstanding, MaxOutstanding
           ), "outstanding");
    end
    foreach (failures_of[kind]) $display("axi_shared: %0d failures: %s", failures_of[kind], kind);
    if (errors != 0) $fatal(1, "%0d failures", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
