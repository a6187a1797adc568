// Warp CRC stage unit test

module tb_warp;

  import mvr_pkg::*;

  localparam longint TimeoutCycles = 400_000;

  import "DPI-C" function int unsigned warp_ref_crc(
    input int unsigned crc,
    input int unsigned w0,
    input int unsigned w1,
    input int unsigned w2,
    input int unsigned w3,
    input int len
  );

  import "DPI-C" function int unsigned warp_ref_signature(
    input longint unsigned line,
    input int unsigned w0,
    input int unsigned w1,
    input int unsigned w2,
    input int unsigned w3
  );

  logic clk;
  logic rst_n;

  logic job_valid;
  logic job_ready;
  job_cfg_t job;
  logic bp_writes_done;
  logic [31:0] bp_signature;
  logic abort;
  logic [1:0] abort_policy;
  axi_req_t req[1];
  axi_rsp_t rsp[1];
  logic crc_valid;
  logic crc_ready;
  logic [31:0] crc;
  status_e crc_status;
  ecc_event_t evt;
  logic busy;

  longint cycle;
  int unsigned errors;
  int unsigned error_events;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  fe_axi_mem #(
      .PORTS  (1),
      .LATENCY(40)
  ) u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (req),
      .rsp_o (rsp)
  );

  mvr_warp dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .job_valid_i     (job_valid),
      .job_ready_o     (job_ready),
      .job_i           (job),
      .bp_writes_done_i(bp_writes_done),
      .bp_signature_i  (bp_signature),
      .abort_i         (abort),
      .abort_policy_i  (abort_policy),
      .crc_req_o       (req[0]),
      .crc_rsp_i       (rsp[0]),
      .crc_valid_o     (crc_valid),
      .crc_ready_i     (crc_ready),
      .crc_o           (crc),
      .crc_status_o    (crc_status),
      .evt_o           (evt),
      .busy_o          (busy)
  );

  always @(posedge clk) begin
    if (rst_n && evt.uncorrected) error_events++;
  end

  // Every read must stay inside a row of the current base plane
  axi_addr_t plane_base;
  int unsigned plane_width;
  int unsigned plane_height;
  int unsigned plane_pitch;
  logic reads_allowed;

  always @(posedge clk) begin
    if (rst_n && req[0].ar_valid && rsp[0].ar_ready) begin
      axi_addr_t first;
      axi_addr_t last;
      longint offset;
      longint row;
      first = req[0].ar.addr;
      last = first + 16 * req[0].ar.len + 15;
      offset = longint'(first) - longint'(plane_base);
      row = offset / plane_pitch;
      if (!reads_allowed) begin
        $error("CRC read at %h before the base plane is complete", first);
        errors++;
      end
      if (first[11:4] + req[0].ar.len > 255 || req[0].ar.len > 15) begin
        $error("CRC burst at %h, length %0d crosses 4 KiB or exceeds 16 beats", first,
               req[0].ar.len + 1);
        errors++;
      end
      if (offset < 0 || row >= plane_height ||
          last >= plane_base + row * plane_pitch + 16 * ((plane_width + 1) / 2)) begin
        $error("CRC burst at %h leaves the rows of the base plane", first);
        errors++;
      end
    end
  end

  // Reference CRC and write signature of a base plane in memory
  task automatic reference(input axi_addr_t base, input int unsigned width,
                           input int unsigned height, input int unsigned pitch,
                           output logic [31:0] frame_crc, output logic [31:0] signature);
    frame_crc = 0;
    signature = 0;
    for (int unsigned v = 0; v < height; v++) begin
      for (int unsigned beat = 0; beat < (width + 1) / 2; beat++) begin
        axi_addr_t addr;
        axi_data_t data;
        int len;
        addr = base + v * pitch + 16 * beat;
        data = u_mem.read_beat(addr);
        len  = (2 * beat + 1 == width) ? 8 : 16;
        if (len == 8) data[127:64] = '0;
        frame_crc =
            warp_ref_crc(frame_crc, data[31:0], data[63:32], data[95:64], data[127:96], len);
        signature += warp_ref_signature(
            64'(addr[39:4]), data[31:0], data[63:32], data[95:64], data[127:96]
        );
      end
    end
  endtask

  task automatic fill_plane(axi_addr_t base, int unsigned width, int unsigned height,
                            int unsigned pitch);
    for (int unsigned v = 0; v < height; v++) begin
      for (int unsigned i = 0; i < pitch; i += 4)
      u_mem.write_word(base + v * pitch + i, $urandom());
    end
  endtask

  // Run one base plane through the stage and check the result
  task automatic run_plane(string label, axi_addr_t base, int unsigned width, int unsigned height,
                           int unsigned pitch, logic bad_signature = 1'b0,
                           status_e expect_status = ST_OK, int unsigned done_delay = 0,
                           int unsigned abort_after = 0);
    logic [31:0] frame_crc;
    logic [31:0] signature;
    longint start;
    int unsigned reads_before;
    $display("[%0d] %s: %0d x %0d pixels at %h, pitch %0d", cycle, label, width, height, base,
             pitch);
    fill_plane(base, width, height, pitch);
    reference(base, width, height, pitch, frame_crc, signature);
    plane_base = base;
    plane_width = width;
    plane_height = height;
    plane_pitch = pitch;
    reads_before = u_mem.ar_log[0].size();

    job = '0;
    job.desc.job_id = 16'(cycle);
    job.desc.bp_base = base;
    job.desc.bp_pitch = pitch;
    job.setup.bp_width = bp_coord_t'(width);
    job.setup.bp_height = bp_coord_t'(height);
    job_valid <= 1'b1;
    bp_writes_done <= done_delay == 0;
    bp_signature <= bad_signature ? signature ^ 32'h0000_0100 : signature;
    reads_allowed = done_delay == 0;
    @(posedge clk);
    while (!job_ready) @(posedge clk);
    job_valid <= 1'b0;

    // Hold the write-done flag low for a while
    if (done_delay != 0) begin
      repeat (done_delay) @(posedge clk);
      if (abort_after == 0) begin
        reads_allowed = 1'b1;
        bp_writes_done <= 1'b1;
      end
    end
    if (abort_after != 0) begin
      repeat (abort_after) @(posedge clk);
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
    end

    start = cycle;
    crc_ready <= 1'b0;
    while (!crc_valid) begin
      @(posedge clk);
      if (cycle - start > TimeoutCycles) $fatal(1, "%s: no CRC result", label);
    end
    repeat ($urandom_range(3)) @(posedge clk);
    crc_ready <= 1'b1;
    @(posedge clk);
    crc_ready <= 1'b0;

    if (crc_status != expect_status) begin
      $error("%s: status %h, expected %h", label, crc_status, expect_status);
      errors++;
    end
    if (expect_status != ST_ABORTED && crc !== frame_crc) begin
      $error("%s: CRC %h, zlib gives %h", label, crc, frame_crc);
      errors++;
    end
    if (expect_status == ST_ABORTED && done_delay != 0 && u_mem.ar_log[0].size() != reads_before)
    begin
      $error("%s: aborted job read the base plane", label);
      errors++;
    end
    if (expect_status == ST_OK) begin
      int unsigned beats;
      beats = 0;
      for (int i = reads_before; i < u_mem.ar_log[0].size(); i++)
      beats += u_mem.ar_log[0][i].len + 1;
      if (beats != height * ((width + 1) / 2)) begin
        $error("%s: %0d beats read, expected %0d", label, beats, height * ((width + 1) / 2));
        errors++;
      end
    end
    bp_writes_done <= 1'b0;
    reads_allowed = 1'b0;
    $display("[%0d] %s: CRC %h status %h", cycle, label, crc, crc_status);
  endtask

  initial begin
    #(64'd10 * TimeoutCycles * 40);
    $fatal(1, "watchdog: test did not finish");
  end

  initial begin
    cycle = 0;
    errors = 0;
    error_events = 0;
    rst_n = 1'b0;
    job_valid = 1'b0;
    job = '0;
    bp_writes_done = 1'b0;
    bp_signature = '0;
    abort = 1'b0;
    abort_policy = 2'b00;
    crc_ready = 1'b0;
    reads_allowed = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    run_plane("even width across 4 KiB", 40'h00_3000_0F40, 40, 24, 512);
    run_plane("odd width", 40'h00_3100_0000, 41, 7, 336);
    run_plane("one pixel", 40'h00_3200_0FF0, 1, 1, 16);
    run_plane("wide rows", 40'h00_3300_0010, 301, 5, 4096);
    u_mem.stall_percent = 40;
    run_plane("random ready", 40'h00_3400_0C00, 77, 19, 1024);
    u_mem.stall_percent = 0;
    run_plane("writes still pending", 40'h00_3500_0000, 20, 4, 160, 1'b0, ST_OK, 300);
    run_plane("signature mismatch", 40'h00_3600_0000, 40, 24, 512, 1'b1, ST_INTEGRITY);
    run_plane("abort while waiting", 40'h00_3700_0000, 40, 24, 512, 1'b0, ST_ABORTED, 50, 20);

    // Read error without and with the abort policy, under random ready
    u_mem.stall_percent = 40;
    u_mem.add_error(40'h00_3800_0400, 40'h00_3800_0410);
    run_plane("read error", 40'h00_3800_0000, 40, 24, 512, 1'b0, ST_ERROR);
    if (error_events != 1) begin
      $error("read error: %0d error events, expected 1", error_events);
      errors++;
    end
    abort_policy = 2'b10;
    run_plane("read error, abort policy", 40'h00_3800_0000, 40, 24, 512, 1'b0, ST_ABORTED);
    abort_policy = 2'b00;
    u_mem.clear_errors();
    u_mem.stall_percent = 0;

    // The stage must be clean after the abort
    run_plane("after abort", 40'h00_3900_0000, 64, 9, 512);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
