// RAM wrapper unit test

module ram_agent #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned DATA_W = 32,
    parameter bit DUAL = 1'b0,
    parameter int unsigned OPS = 2000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned AddrW = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned CheckW = mvr_pkg::secded_check_w(DATA_W);
  localparam int unsigned CodeW = DATA_W + CheckW;
  localparam bit Macro = DEPTH * CodeW > 4096;

  typedef logic [DATA_W-1:0] data_t;
  typedef logic [CodeW-1:0] mask_t;

  typedef struct {
    longint due;
    data_t data;
    int flips;
    int addr;
  } read_t;

  // Port signals, driven on the falling edge
  logic req;
  logic we;
  logic re;
  logic [AddrW-1:0] addr;
  logic [AddrW-1:0] raddr;
  data_t wdata;
  logic rvalid;
  data_t rdata;
  logic rpoison;
  logic ecc_corr;
  logic ecc_uncorr;
  logic [AddrW-1:0] ecc_addr;

  // Shadow of the array
  data_t shadow[DEPTH];
  mask_t flipped[DEPTH];
  bit written[DEPTH];
  read_t pending[$];
  longint cycle;
  int reads_checked;
  int corrected_seen;
  int uncorrected_seen;

  // Both branches are named g_dut so the backdoor path is the same
  if (DUAL) begin : g_dut
    mvr_ram_dp #(
        .DEPTH   (DEPTH),
        .DATA_W  (DATA_W),
        .ARRAY_ID(mvr_pkg::ARR_SLICE)
    ) u_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .we_i        (we),
        .waddr_i     (addr),
        .wdata_i     (wdata),
        .re_i        (re),
        .raddr_i     (raddr),
        .rvalid_o    (rvalid),
        .rdata_o     (rdata),
        .rpoison_o   (rpoison),
        .ecc_corr_o  (ecc_corr),
        .ecc_uncorr_o(ecc_uncorr),
        .ecc_addr_o  (ecc_addr)
    );
  end else begin : g_dut
    mvr_ram_sp #(
        .DEPTH   (DEPTH),
        .DATA_W  (DATA_W),
        .ARRAY_ID(mvr_pkg::ARR_ACCUM)
    ) u_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .req_i       (req),
        .we_i        (we),
        .addr_i      (addr),
        .wdata_i     (wdata),
        .rvalid_o    (rvalid),
        .rdata_o     (rdata),
        .rpoison_o   (rpoison),
        .ecc_corr_o  (ecc_corr),
        .ecc_uncorr_o(ecc_uncorr),
        .ecc_addr_o  (ecc_addr)
    );
  end

  function automatic data_t random_data();
    logic [DATA_W+31:0] value;
    for (int unsigned chunk = 0; chunk < DATA_W; chunk += 32) value[chunk+:32] = $urandom();
    return DATA_W'(value);
  endfunction

  function automatic int random_written();
    int candidate;
    do candidate = $urandom_range(DEPTH - 1); while (!written[candidate]);
    return candidate;
  endfunction

  // Flip one stored bit through the backdoor and in the shadow
  task automatic flip(input int row, input int bitpos);
    g_dut.u_ram.flip_bit(row, bitpos);
    flipped[row][bitpos] ^= 1'b1;
  endtask

  // Compare the outputs of this cycle with the reads that fall due
  task automatic check_outputs();
    read_t expected;
    bit due;
    due = pending.size() > 0 && pending[0].due == cycle;
    if (due) expected = pending.pop_front();
    if (rvalid !== due) begin
      $error("%m: rvalid %b, expected %b at cycle %0d", rvalid, due, cycle);
      errors_o++;
    end
    if (due) begin
      reads_checked++;
      if (expected.flips < 2 && rdata !== expected.data) begin
        $error("%m: row %0d read %h, expected %h (%0d flips)", expected.addr, rdata, expected.data,
               expected.flips);
        errors_o++;
      end
      if (rpoison !== (expected.flips >= 2) || ecc_corr !== (expected.flips == 1) ||
          ecc_uncorr !== (expected.flips >= 2)) begin
        $error("%m: row %0d poison %b corr %b uncorr %b with %0d flips", expected.addr, rpoison,
               ecc_corr, ecc_uncorr, expected.flips);
        errors_o++;
      end
      if (expected.flips > 0 && 32'(ecc_addr) != expected.addr) begin
        $error("%m: event address %0d, expected %0d", ecc_addr, expected.addr);
        errors_o++;
      end
      corrected_seen += int'(ecc_corr);
      uncorrected_seen += int'(ecc_uncorr);
    end else if (ecc_corr !== 1'b0 || ecc_uncorr !== 1'b0) begin
      $error("%m: ECC event without a read");
      errors_o++;
    end
  endtask

  // Account for the operations sampled at the last rising edge
  // They were requested in the cycle before this one, so their data is due one read latency
  // after that.
  task automatic account();
    int read_row;
    int write_row;
    bit reading;
    bit writing;
    read_t entry;
    reading   = DUAL ? re : req && !we;
    writing   = DUAL ? we : req && we;
    read_row  = int'(DUAL ? raddr : addr);
    write_row = int'(addr);
    if (reading) begin
      entry.due  = cycle + longint'(mvr_pkg::RAM_READ_LATENCY) - 1;
      entry.addr = read_row;
      if (writing && write_row == read_row) begin
        entry.data  = wdata;
        entry.flips = 0;
      end else begin
        entry.data  = shadow[read_row];
        entry.flips = $countones(flipped[read_row]);
      end
      pending.push_back(entry);
    end
    if (writing) begin
      shadow[write_row]  = wdata;
      flipped[write_row] = '0;
      written[write_row] = 1'b1;
    end
  endtask

  // Advance one cycle and drive the next operation
  task automatic step(input bit do_write, input int write_row, input bit do_read,
                      input int read_row);
    @(negedge clk_i);
    cycle++;
    check_outputs();
    account();
    req   = 1'b0;
    we    = 1'b0;
    re    = 1'b0;
    addr  = 'x;
    raddr = 'x;
    wdata = 'x;
    if (DUAL) begin
      if (do_write) begin
        we    = 1'b1;
        addr  = AddrW'(write_row);
        wdata = random_data();
      end
      if (do_read) begin
        re    = 1'b1;
        raddr = AddrW'(read_row);
      end
    end else if (do_write) begin
      req   = 1'b1;
      we    = 1'b1;
      addr  = AddrW'(write_row);
      wdata = random_data();
    end else if (do_read) begin
      req  = 1'b1;
      addr = AddrW'(read_row);
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) step(1'b0, 0, 1'b0, 0);
  endtask

  // Read one row with a given pair of flips, then restore it
  task automatic probe(input int row, input int first, input int second);
    flip(row, first);
    if (second >= 0) flip(row, second);
    step(1'b0, 0, 1'b1, row);
    idle(1);
    flip(row, first);
    if (second >= 0) flip(row, second);
  endtask

  initial begin
    int write_row;
    int read_row;
    bit do_write;
    bit do_read;
    done_o           = 1'b0;
    errors_o         = 0;
    cycle            = 0;
    reads_checked    = 0;
    corrected_seen   = 0;
    uncorrected_seen = 0;
    req              = 1'b0;
    we               = 1'b0;
    re               = 1'b0;
    foreach (written[row]) begin
      written[row] = 1'b0;
      flipped[row] = '0;
    end
    wait (rst_ni);
    idle(2);

    // Fill a few rows, including both ends
    step(1'b1, 0, 1'b0, 0);
    step(1'b1, DEPTH - 1, 1'b0, 0);
    for (int row = 0; row < 8; row++) step(1'b1, $urandom_range(DEPTH - 1), 1'b0, 0);
    idle(1);

    // Random traffic with flips of at most two bits per row
    for (int op = 0; op < OPS; op++) begin
      do_write  = $urandom_range(99) < 40;
      do_read   = $urandom_range(99) < 60;
      write_row = $urandom_range(DEPTH - 1);
      read_row  = random_written();
      if (!DUAL && do_write) do_read = 1'b0;
      if (DUAL && do_write && do_read && $urandom_range(9) == 0) write_row = read_row;
      if ($urandom_range(9) == 0) begin
        int row;
        row = random_written();
        if ($countones(flipped[row]) < 2) flip(row, $urandom_range(CodeW - 1));
      end
      step(do_write, write_row, do_read, read_row);
    end
    idle(3);
    foreach (flipped[row]) begin
      if (flipped[row] != '0) begin
        for (int bitpos = 0; bitpos < int'(CodeW); bitpos++) begin
          if (flipped[row][bitpos]) flip(row, bitpos);
        end
      end
    end

    // Every single flip of the first and last rows, then random pairs
    for (int bitpos = 0; bitpos < int'(CodeW); bitpos++) begin
      probe(0, bitpos, -1);
      probe(DEPTH - 1, bitpos, -1);
    end
    for (int pair = 0; pair < 64; pair++) begin
      int first;
      int second;
      first = $urandom_range(CodeW - 1);
      do second = $urandom_range(CodeW - 1); while (second == first);
      probe(random_written(), first, second);
    end
    idle(4);
    if (pending.size() != 0) begin
      $error("%m: %0d reads never returned", pending.size());
      errors_o++;
    end
    $display("%s %0dx%0d on %s: %0d reads checked, %0d corrected, %0d uncorrectable",
             DUAL ? "dp" : "sp", DEPTH, DATA_W, Macro ? "macros" : "flops", reads_checked,
             corrected_seen, uncorrected_seen);
    done_o = 1'b1;
  end

endmodule

module tb_ram;

  localparam int Configs = 44;

  // Depth, data width and port type of each array under test: every width in use on flops
  // and on macros, then deeper shapes that tile in depth
  // verilog_format: off
  localparam int DepthList[Configs] = '{
      16,  16,  16,   16,   16,   16,  16,   16,  8,  8,
      512, 300, 1536, 8192, 1024, 600, 4096, 512, 64, 512,
      16,  16,  16,   16,   16,   16,  16,   16,  8,  8,
      256, 300, 1024, 600,  512,  200, 1024, 128, 32, 64,
      8192, 256, 256, 1024
  };
  localparam int WidthList[Configs] = '{
      16, 22, 24, 30, 32, 36, 43, 64, 128, 256,
      16, 22, 24, 30, 32, 36, 43, 64, 128, 256,
      16, 22, 24, 30, 32, 36, 43, 64, 128, 256,
      16, 22, 24, 30, 32, 36, 43, 64, 128, 256,
      24, 24, 57, 24
  };
  localparam bit DualList[Configs] = '{
      0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
      0, 0, 0, 0, 0, 0, 0, 0, 0, 0,
      1, 1, 1, 1, 1, 1, 1, 1, 1, 1,
      1, 1, 1, 1, 1, 1, 1, 1, 1, 1,
      0, 0, 0, 0
  };
  // verilog_format: on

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
    ram_agent #(
        .DEPTH (DepthList[index]),
        .DATA_W(WidthList[index]),
        .DUAL  (DualList[index])
    ) u_agent (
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
      if (cycles > 20000) $fatal(1, "watchdog: test did not finish in %0d cycles", cycles);
    end
  end

endmodule
