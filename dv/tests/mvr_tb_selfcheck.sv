// Bus model self-checks

module mvr_tb_selfcheck (
    output bit done_o,
    output int failures_o
);
  import mvr_pkg::*;
  import mvr_tb_pkg::*;

  logic clk = 0;
  logic rst_n = 0;
  always #5 clk = ~clk;

  mvr_tb_axi_if axi (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  mvr_tb_apb_if apb (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  // Register file with wait states behind the APB host
  logic [31:0] regs[16];
  int wait_left = 0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb.rsp   <= '0;
      wait_left <= 0;
      foreach (regs[i]) regs[i] <= 32'h1000 + i;
    end else begin
      apb_rsp_t rsp;
      rsp = '0;
      if (apb.req.psel && apb.req.penable && !apb.rsp.pready) begin
        if (wait_left == 0) begin
          rsp.pready  = 1;
          rsp.pslverr = apb.req.paddr >= 12'h040;
          if (!rsp.pslverr && apb.req.pwrite) regs[apb.req.paddr[5:2]] <= apb.req.pwdata;
          rsp.prdata = rsp.pslverr ? 32'h0 : regs[apb.req.paddr[5:2]];
          wait_left <= $urandom_range(3, 0);
        end else begin
          wait_left <= wait_left - 1;
        end
      end
      apb.rsp <= rsp;
    end
  end

  int failures = 0;

  // Drive the request a step after the edge. Two nonblocking writes of the request in one
  // time step were merged field by field in one simulator, which lost a valid.
  task automatic drive(axi_req_t req);
    #1 axi.req = req;
  endtask

  function void fail(string text);
    failures++;
    $error("self-check: %s", text);
  endfunction

  // Issue reads with several IDs and gather their beats
  task automatic axi_reads(mvr_tb_mem mem, int count, output int reordered);
    longint unsigned addr_of[16][$];
    int order_ids[$];
    int seen_ids[$];
    axi_req_t req = '0;
    int issued = 0;
    int beats_left = 0;
    bit [AXI_ID_W-1:0] expect_id;
    reordered = 0;
    fork
      begin
        for (int i = 0; i < count; i++) begin
          longint unsigned addr = 64'h0040_0000 + 128 * $urandom_range(63, 0);
          req.ar = '0;
          req.ar.id = i % 16;
          req.ar.addr = addr;
          req.ar.len = 7;
          req.ar.size = 3'd4;
          req.ar.burst = AXI_BURST_INCR;
          req.ar_valid = 1;
          req.r_ready = 1;
          drive(req);
          addr_of[i%16].push_back(addr);
          order_ids.push_back(i % 16);
          do @(posedge clk); while (!axi.rsp.ar_ready);
          req.ar_valid = 0;
          drive(req);
        end
      end
      begin
        int beat = 0;
        int got = 0;
        while (got < count) begin
          @(posedge clk);
          if (axi.rsp.r_valid && axi.req.r_ready) begin
            bit [127:0] expected = mem.rd_beat(addr_of[axi.rsp.r.id][0] + 16 * beat);
            if (axi.rsp.r.data != expected)
              fail($sformatf(
                   "read id %0d beat %0d: data %h, expected %h",
                   axi.rsp.r.id,
                   beat,
                   axi.rsp.r.data,
                   expected
                   ));
            if (axi.rsp.r.last != (beat == 7)) fail($sformatf("rlast wrong on beat %0d", beat));
            beat++;
            if (beat == 8) begin
              if (axi.rsp.r.id != order_ids[got]) reordered++;
              seen_ids.push_back(axi.rsp.r.id);
              void'(addr_of[axi.rsp.r.id].pop_front());
              beat = 0;
              got++;
            end
          end
        end
      end
    join
  endtask

  task automatic axi_write(longint unsigned addr, bit [127:0] data[4], output bit [1:0] resp);
    axi_req_t req = '0;
    req.aw.id = 4'd3;
    req.aw.addr = addr;
    req.aw.len = 3;
    req.aw.size = 3'd4;
    req.aw.burst = AXI_BURST_INCR;
    req.aw_valid = 1;
    req.b_ready = 1;
    req.r_ready = 1;
    drive(req);
    do @(posedge clk); while (!axi.rsp.aw_ready);
    req.aw_valid = 0;
    for (int i = 0; i < 4; i++) begin
      req.w.data  = data[i];
      req.w.strb  = '1;
      req.w.last  = (i == 3);
      req.w_valid = 1;
      drive(req);
      do @(posedge clk); while (!axi.rsp.w_ready);
    end
    req.w_valid = 0;
    drive(req);
    do @(posedge clk); while (!axi.rsp.b_valid);
    resp = axi.rsp.b.resp;
  endtask

  task automatic axi_read_one(longint unsigned addr, output bit [127:0] data[4],
                              output bit [1:0] resp);
    axi_req_t req = '0;
    req.ar.id = 4'd9;
    req.ar.addr = addr;
    req.ar.len = 3;
    req.ar.size = 3'd4;
    req.ar.burst = AXI_BURST_INCR;
    req.ar_valid = 1;
    req.r_ready = 1;
    req.b_ready = 1;
    drive(req);
    do @(posedge clk); while (!axi.rsp.ar_ready);
    req.ar_valid = 0;
    drive(req);
    for (int i = 0; i < 4; i++) begin
      do @(posedge clk); while (!axi.rsp.r_valid);
      data[i] = axi.rsp.r.data;
      if (i == 0) resp = axi.rsp.r.resp;
    end
  endtask

  // Feed the fetch scoreboard every brick once per strip that reaches it (per subvolume
  // strip in a tiled job), which it must accept, and then the same with one brick read
  // twice in a strip, which it must refuse
  function automatic int fetch_reads(mvr_tb_mem mem, mvr_ref_desc desc, mvr_ref_view view,
                                     bit twice, int max_dim = 0);
    mvr_tb_fetch_job tracker = new(desc, view, 32, mem, max_dim);
    bit doubled = 0;
    for (int s = 0; s < tracker.passes; s++)
    for (int bz = 0; bz < tracker.brick_count[2]; bz++)
    for (int by = 0; by < tracker.brick_count[1]; by++)
    for (int bx = 0; bx < tracker.brick_count[0]; bx++) begin
      int brick[3] = '{bx, by, bz};
      if (tracker.pass_reaches(s, brick)) begin
        void'(tracker.take((bx + by + bz) & 1, desc.brick_addr(bx, by, bz)));
        if (twice && !doubled && s == 0) begin
          void'(tracker.take((bx + by + bz) & 1, desc.brick_addr(bx, by, bz)));
          doubled = 1;
        end
      end
    end
    $display("self-check: fetch scoreboard, %s, %0d strips in %0d passes: %s, %0d violations",
             twice ? "one brick twice" : "legal order", tracker.strips, tracker.passes,
             tracker.summary(),
             tracker.violations);
    return tracker.violations;
  endfunction

  function automatic void fetch_scoreboard(mvr_tb_mem mem);
    mvr_ref_desc desc = new();
    mvr_ref_view view = new();
    desc.format = FMT_U12;
    desc.n = '{90, 40, 30};
    desc.vol_base = 64'h0050_0000;
    desc.map_base = 64'h004F_0000;
    mvr_tb_views::oblique(20.0, -25.0, desc.m);
    view.compute(desc);
    if (fetch_reads(mem, desc, view, 0) != 0) fail("fetch scoreboard refused a legal order");
    if (fetch_reads(mem, desc, view, 1) == 0) fail("fetch scoreboard took a brick read twice");

    // Tiled at MAX_DIM 32, so the strips are walked once per subvolume
    desc.supervolume = 1;
    if (fetch_reads(mem, desc, view, 0, 32) != 0)
      fail("fetch scoreboard refused a legal order of subvolume strips");
    if (fetch_reads(mem, desc, view, 1, 32) == 0)
      fail("fetch scoreboard took a brick read twice in a subvolume strip");
  endfunction

  // Compare the paged memory image with a byte-wise copy, across beat and page edges
  function automatic void memory_image();
    mvr_tb_mem image = new();
    byte unsigned shadow[longint unsigned];
    longint unsigned base = 64'h0123_4FF0;
    int unsigned state;
    int mismatches = 0;

    // Check unwritten bytes and the junk pattern
    if (image.rd(base, 8) != 0 || image.rd_beat(base) != 0) fail("unwritten memory is not zero");
    image.fill_junk(base + 5, 100, 3);
    state = 3 | 1;
    for (int i = 0; i < 100; i++) begin
      state = state * 1103515245 + 12345;
      shadow[base+5+i] = byte'(state >> 16);
    end

    // Write at random widths, offsets and strobes
    for (int n = 0; n < 4000; n++) begin
      longint unsigned addr = base + $urandom_range(8200, 0);
      int bytes = $urandom_range(8, 1);
      longint unsigned value = {$urandom, $urandom};
      int kind = $urandom_range(2, 0);
      case (kind)
        0: begin
          image.wr(addr, value, bytes);
          for (int i = 0; i < bytes; i++) shadow[addr+i] = byte'(value >> (8 * i));
        end
        1: begin
          bit [127:0] beat = {$urandom, $urandom, $urandom, $urandom};
          bit [ 15:0] strb = 16'($urandom);
          image.wr_beat(addr, beat, strb);
          for (int i = 0; i < 16; i++) if (strb[i]) shadow[(addr&~64'hF)+i] = beat[8*i+:8];
        end
        default: begin
          image.wr8(addr, byte'(value));
          shadow[addr] = byte'(value);
        end
      endcase
    end

    // Read back every way
    for (longint unsigned addr = base - 16; addr < base + 8240; addr++) begin
      longint unsigned expected = 0;
      int bytes = int'(addr % 8) + 1;
      for (int i = bytes - 1; i >= 0; i--)
      expected = (expected << 8) | (shadow.exists(addr + i) ? shadow[addr+i] : 8'h00);
      if (image.rd(addr, bytes) != expected) mismatches++;
      if (image.rd8(addr) != (shadow.exists(addr) ? shadow[addr] : 8'h00)) mismatches++;
      if (addr % 16 == 0) begin
        bit [127:0] beat = image.rd_beat(addr + 7);
        for (int i = 0; i < 16; i++)
        if (beat[8*i+:8] != (shadow.exists(addr + i) ? shadow[addr+i] : 8'h00)) mismatches++;
      end
    end
    if (mismatches != 0)
      fail($sformatf("memory image differs from its byte copy %0d times", mismatches));
    else
      $display("self-check: memory image matches its byte copy over %0d pages", image.pages.num());
  endfunction

  initial begin
    mvr_tb_mem mem;
    mvr_tb_axi_sub sub;
    mvr_tb_apb_host host;
    bit [31:0] value;
    bit slverr;
    int reordered;
    bit [127:0] data[4], back[4];
    bit [1:0] resp;
    byte unsigned check_bytes[$];

    mem = new();
    done_o = 0;
    axi.req = '0;
    apb.req = '0;

    // CRC of the standard check string
    for (int i = 1; i <= 9; i++) check_bytes.push_back(8'h30 + i);
    if (mvr_ref_crc::update(0, check_bytes) != 32'hCBF4_3926)
      fail($sformatf("CRC-32 check value %08h", mvr_ref_crc::update(0, check_bytes)));

    mem.fill_junk(64'h0040_0000, 8192, 7);
    sub  = new("selfcheck", axi, mem, 11);
    host = new(apb);
    fork
      sub.run();
    join_none

    // Access APB in the first cycle after reset
    repeat (3) @(posedge clk);
    rst_n <= 1;
    host.transfer(0, 12'h008, 0, 0, value, slverr, 1);
    if (value != 32'h1002 || slverr)
      fail($sformatf("first APB read %08h slverr %0b", value, slverr));
    $display("self-check: APB access in the first cycle after reset passed");

    // Register writes, reads and an error
    for (int i = 0; i < 16; i++) host.write_ok(12'(4 * i), 32'hA500 + i);
    for (int i = 0; i < 16; i++) begin
      host.read_ok(12'(4 * i), value);
      if (value != 32'hA500 + i) fail($sformatf("APB register %0d reads %08h", i, value));
    end
    host.read(12'h100, value, slverr);
    if (!slverr) fail("APB read of an unmapped address gave no PSLVERR");
    $display("self-check: APB host passed");

    // Reads, random timing, several IDs
    axi_reads(mem, 64, reordered);
    if (reordered == 0) fail("no read returned out of order across IDs");
    $display("self-check: 64 AXI reads checked, %0d returned out of order, %0d bank conflicts",
             reordered, sub.bank_conflicts);

    // Write and read back, then error responses
    foreach (data[i]) data[i] = {$urandom, $urandom, $urandom, $urandom};
    axi_write(64'h0040_4000, data, resp);
    if (resp != AXI_RESP_OKAY) fail($sformatf("write answered %0d", resp));
    axi_read_one(64'h0040_4000, back, resp);
    if (back != data) fail("write then read back differs");
    mem.add_error(64'h0040_5000, 64, AXI_RESP_SLVERR);
    mem.add_error(64'h0040_6000, 64, AXI_RESP_DECERR);
    axi_read_one(64'h0040_5000, back, resp);
    if (resp != AXI_RESP_SLVERR) fail($sformatf("read in the SLVERR window answered %0d", resp));
    axi_write(64'h0040_6000, data, resp);
    if (resp != AXI_RESP_DECERR) fail($sformatf("write in the DECERR window answered %0d", resp));
    $display("self-check: AXI write, read-back and error responses passed");

    // Stop answering
    sub.stop = 1;
    repeat (2) @(posedge clk);
    begin
      axi_req_t req;
      bit answered;
      req = '0;
      answered = 0;
      req.ar.addr = 64'h0040_0000;
      req.ar.size = 3'd4;
      req.ar.burst = AXI_BURST_INCR;
      req.ar_valid = 1;
      drive(req);
      repeat (200) begin
        @(posedge clk);
        if (axi.rsp.ar_ready || axi.rsp.r_valid) answered = 1;
      end
      if (answered) fail("stopped memory still answered");
      drive('0);
    end
    $display("self-check: stopped memory stays silent");
    fetch_scoreboard(mem);
    memory_image();
    if (sub.errors != 0 || host.errors != 0)
      fail($sformatf("%0d AXI and %0d APB model errors", sub.errors, host.errors));
    failures_o = failures;
    done_o = 1;
  end
endmodule
