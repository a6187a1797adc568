// CRC-32 unit test

module tb_crc32;

  import "DPI-C" function int unsigned crc_ref_beat(
    input int unsigned crc,
    input int unsigned w0,
    input int unsigned w1,
    input int unsigned w2,
    input int unsigned w3,
    input int len
  );

  localparam int Streams = 400;

  logic clk;
  logic rst_n;
  logic init;
  logic valid;
  logic [127:0] data;
  logic [4:0] bytes;
  logic [31:0] crc;
  int errors;
  int beats;
  longint cycles;

  mvr_crc32 u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .init_i (init),
      .valid_i(valid),
      .data_i (data),
      .bytes_i(bytes),
      .crc_o  (crc)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  typedef struct {
    longint due;
    logic [31:0] value;
    string what;
  } expected_t;

  expected_t expected[$];
  longint cycle;

  // Advance one cycle, check what falls due and drive the next beat or init
  task automatic step(input logic start, input logic send, input logic [127:0] beat,
                      input int count);
    expected_t entry;
    @(negedge clk);
    cycle++;
    while (expected.size() > 0 && expected[0].due <= cycle) begin
      entry = expected.pop_front();
      if (entry.due == cycle && crc !== entry.value) begin
        $error("%s: crc %h, expected %h", entry.what, crc, entry.value);
        errors++;
      end
    end
    init  = start;
    valid = send;
    data  = send ? beat : 'x;
    bytes = send ? 5'(count) : 'x;
  endtask

  // Expect a value once a beat sent in this cycle has passed
  task automatic expect_after(input logic [31:0] value, input string what);
    expected_t entry;
    entry.due   = cycle + longint'(mvr_pkg::CRC32_LATENCY);
    entry.value = value;
    entry.what  = what;
    expected.push_back(entry);
  endtask

  initial begin
    logic [31:0] reference;
    logic [127:0] beat;
    int count;
    int length;
    errors = 0;
    beats  = 0;
    cycle  = 0;
    init   = 1'b0;
    valid  = 1'b0;
    rst_n  = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Check the standard value of "123456789" and the empty stream
    step(1'b0, 1'b0, '0, 0);
    if (crc !== 32'h0) begin
      $error("empty stream after reset: crc %h", crc);
      errors++;
    end
    step(1'b1, 1'b1, 128'h39_3837_3635_3433_3231, 9);
    expect_after(32'hCBF4_3926, "check value");
    if (crc_ref_beat(0, 32'h3433_3231, 32'h3837_3635, 32'h39, 0, 9) != 32'hCBF4_3926) begin
      $error("reference library gives a wrong check value");
      errors++;
    end
    step(1'b1, 1'b0, '0, 0);
    expect_after(32'h0, "empty stream after init");
    repeat (4) step(1'b0, 1'b0, '0, 0);

    // Random streams of random beats and byte counts, often back to back
    for (int stream = 0; stream < Streams; stream++) begin
      reference = 0;
      length    = $urandom_range(1, 24);
      for (int index = 0; index < length; index++) begin
        beat = {$urandom(), $urandom(), $urandom(), $urandom()};
        count = $urandom_range(3) == 0 ? $urandom_range(1, 16) : 16;
        reference =
            crc_ref_beat(reference, beat[31:0], beat[63:32], beat[95:64], beat[127:96], count);
        for (int byte_index = count; byte_index < 16; byte_index++) begin
          if ($urandom_range(1) == 0) beat[8*byte_index+:8] = 'x;
        end
        step(index == 0, 1'b1, beat, count);
        expect_after(reference, $sformatf("stream %0d beat %0d of %0d bytes", stream, index, count
                     ));
        beats++;
        if ($urandom_range(3) == 0) repeat ($urandom_range(1, 3)) step(1'b0, 1'b0, '0, 0);
      end
      if (stream % 100 == 99) $display("crc32: %0d streams, %0d beats checked", stream + 1, beats);
    end
    repeat (mvr_pkg::CRC32_LATENCY + 1) step(1'b0, 1'b0, '0, 0);
    if (expected.size() != 0) begin
      $error("%0d values never checked", expected.size());
      errors++;
    end

    if (errors != 0) $fatal(1, "%0d failures", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > 40000) $fatal(1, "watchdog: test did not finish in %0d cycles", cycles);
    end
  end

endmodule
