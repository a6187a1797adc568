// Reorder buffer unit test

module tb_rob;

  import mvr_pkg::*;

  localparam int unsigned Depth = CFG_DEFAULT.rob_depth;
  localparam int unsigned TagW = $clog2(Depth);
  localparam int unsigned BeatW = 3;
  localparam int unsigned Ids = 2 ** AXI_ID_W;
  localparam int unsigned Watchdog = 200_000;

  typedef struct {
    axi_data_t       data;
    logic            last;
    logic            poison;
    logic [TagW-1:0] tag;
  } beat_t;

  typedef struct {
    axi_addr_t       addr;
    axi_id_t         id;
    int              len;
    logic [TagW-1:0] tag;
  } burst_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic alloc_valid;
  logic alloc_ready;
  axi_addr_t alloc_addr;
  logic [BeatW-1:0] alloc_len;
  logic [Ids-1:0] id_busy;
  axi_id_t next_id;
  logic ar_valid;
  logic ar_ready;
  axi_addr_t ar_addr;
  axi_id_t ar_id;
  logic [BeatW-1:0] ar_len;
  logic r_ready;
  logic r_valid;
  axi_id_t r_id;
  axi_data_t r_data;
  logic r_err;
  logic r_last;
  logic out_valid;
  logic out_ready;
  axi_data_t out_data;
  logic out_last;
  logic out_poison;
  logic [TagW-1:0] out_tag;
  logic axi_err;
  logic [31:0] axi_err_index;
  logic axi_stray;
  ecc_event_t ecc_event;
  logic [$clog2(CFG_DEFAULT.vox_outstanding+1)-1:0] outstanding;
  logic [TagW:0] count;
  logic idle;

  mvr_vf_rob dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .flush_i        (1'b0),
      .alloc_valid_i  (alloc_valid),
      .alloc_ready_o  (alloc_ready),
      .alloc_addr_i   (alloc_addr),
      .alloc_len_i    (alloc_len),
      .id_reserved_i  ('0),
      .id_busy_o      (id_busy),
      .next_id_o      (next_id),
      .ar_valid_o     (ar_valid),
      .ar_ready_i     (ar_ready),
      .ar_drop_i      (1'b0),
      .ar_addr_o      (ar_addr),
      .ar_id_o        (ar_id),
      .ar_len_o       (ar_len),
      .r_ready_o      (r_ready),
      .r_valid_i      (r_valid),
      .r_id_i         (r_id),
      .r_data_i       (r_data),
      .r_err_i        (r_err),
      .r_last_i       (r_last),
      .out_valid_o    (out_valid),
      .out_ready_i    (out_ready),
      .out_data_o     (out_data),
      .out_last_o     (out_last),
      .out_poison_o   (out_poison),
      .out_tag_o      (out_tag),
      .axi_err_o      (axi_err),
      .axi_err_index_o(axi_err_index),
      .axi_stray_o    (axi_stray),
      .ecc_event_o    (ecc_event),
      .outstanding_o  (outstanding),
      .count_o        (count),
      .idle_o         (idle)
  );

  beat_t expect_beats[$];
  logic [31:0] expect_events[$];
  logic [31:0] seen_events[$];
  burst_t issued[$];
  int unsigned failures;
  int unsigned next_tag;
  int unsigned held_cycles;
  int unsigned stray_events;
  longint cycle;

  always @(posedge clk) cycle++;

  initial begin
    repeat (Watchdog) @(posedge clk);
    $fatal(1, "watchdog: test ran past %0d cycles", Watchdog);
  end

  // Take output beats at random and compare them in order
  always @(negedge clk) out_ready <= $urandom_range(3, 0) != 0;

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      if (expect_beats.size() == 0) begin
        $error("beat with tag %0d sent, none expected", out_tag);
        failures++;
      end else begin
        beat_t want;
        want = expect_beats.pop_front();
        if (out_data !== want.data || out_last !== want.last || out_poison !== want.poison ||
            out_tag !== want.tag) begin
          $error(
              "beat tag %0d last %0d poison %0d data %h, expected tag %0d last %0d poison %0d data %h",
              out_tag, out_last, out_poison, out_data, want.tag, want.last, want.poison, want.data);
          failures++;
        end
      end
    end
  end

  // Collect error events and count held cycles
  always @(posedge clk) begin
    if (rst_n && axi_err) seen_events.push_back(axi_err_index);
    if (rst_n && !r_ready) held_cycles++;
    if (rst_n && axi_stray) stray_events++;
    if (rst_n && (ecc_event.corrected || ecc_event.uncorrected)) begin
      $error("ECC event at RAM index %h", ecc_event.index);
      failures++;
    end
  end

  function automatic axi_data_t pattern(axi_addr_t addr, int beat);
    return {addr, 8'(beat), 16'hA5C3, 32'(addr) ^ 32'h5A5A_0000 ^ 32'(beat), 32'($urandom())};
  endfunction

  // Allocate a burst and wait for its read address
  task automatic request(axi_addr_t addr, int len, output burst_t burst);
    @(negedge clk);
    alloc_valid = 1'b1;
    alloc_addr  = addr;
    alloc_len   = BeatW'(len);
    do @(posedge clk); while (!alloc_ready);
    @(negedge clk);
    alloc_valid = 1'b0;
    while (!ar_valid) @(negedge clk);
    burst.addr = ar_addr;
    burst.id   = ar_id;
    burst.len  = int'(ar_len);
    burst.tag  = TagW'(next_tag);
    next_tag++;
    if (ar_addr !== addr || int'(ar_len) != len) begin
      $error("read address %h length %0d, expected %h length %0d", ar_addr, ar_len, addr, len);
      failures++;
    end
  endtask

  // Present one response beat, back to back with the one before, waiting while the buffer
  // holds the channel
  task automatic respond(axi_id_t id, axi_data_t data, logic err, logic last);
    if (!r_valid) @(negedge clk);
    while (!r_ready) begin
      r_valid = 1'b0;
      @(negedge clk);
    end
    r_valid = 1'b1;
    r_id    = id;
    r_data  = data;
    r_err   = err;
    r_last  = last;
    @(negedge clk);
  endtask

  // End a run of beats
  task automatic quiet();
    r_valid = 1'b0;
  endtask

  task automatic settle(string label);
    int unsigned wait_cycles;
    wait_cycles = 0;
    while ((expect_beats.size() != 0 || !idle) && wait_cycles < 2000) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (4) @(posedge clk);
    if (expect_beats.size() != 0 || !idle || outstanding != 0) begin
      $error("%s: %0d beats not sent, idle %0d, %0d bursts outstanding", label,
             expect_beats.size(), idle, outstanding);
      failures++;
    end
    if (seen_events.size() != expect_events.size()) begin
      $error("%s: %0d error events, expected %0d", label, seen_events.size(), expect_events.size());
      failures++;
    end else begin
      foreach (seen_events[i]) begin
        if (seen_events[i] !== expect_events[i]) begin
          $error("%s: error event %0d has index %h, expected %h", label, i, seen_events[i],
                 expect_events[i]);
          failures++;
        end
      end
    end
    $display("[%0d] %s: %0d error events checked", cycle, label, expect_events.size());
    expect_beats.delete();
    expect_events.delete();
    seen_events.delete();
  endtask

  // The data pattern draws a random word, so each beat is generated once and kept
  axi_data_t sent[axi_addr_t][int];

  function automatic axi_data_t beat_data(axi_addr_t addr, int beat);
    if (!sent.exists(addr) || !sent[addr].exists(beat)) sent[addr][beat] = pattern(addr, beat);
    return sent[addr][beat];
  endfunction

  task automatic send(burst_t burst, int beats, int err_beat = -1);
    for (int beat = 0; beat < beats; beat++) begin
      respond(burst.id, beat_data(burst.addr, beat), beat == err_beat, beat == beats - 1);
    end
    quiet();
  endtask

  function automatic void expect_sent(burst_t burst, int beats, int err_beat = -1);
    logic wrong;
    wrong = beats != burst.len + 1;
    for (int beat = 0; beat <= burst.len; beat++) begin
      beat_t want;
      want.data   = wrong ? '0 : beat_data(burst.addr, beat);
      want.last   = beat == burst.len;
      want.poison = wrong || (err_beat >= 0 && err_beat <= burst.len);
      want.tag    = burst.tag;
      expect_beats.push_back(want);
    end
    if (err_beat >= 0 && err_beat < beats && err_beat <= burst.len)
      expect_events.push_back(32'(burst.addr >> 4) + 32'(err_beat));
    if (wrong) expect_events.push_back(32'(burst.addr >> 4));
  endfunction

  // Clean bursts answered in reverse order
  task automatic clean_bursts(string label, axi_addr_t base, int bursts, int len);
    burst_t group[$];
    $display("[%0d] test: %s", cycle, label);
    for (int i = 0; i < bursts; i++) begin
      burst_t burst;
      request(base + axi_addr_t'(256 * i), len, burst);
      group.push_back(burst);
      expect_sent(burst, len + 1);
    end
    for (int i = bursts - 1; i >= 0; i--) send(group[i], len + 1);
    settle(label);
  endtask

  // One burst of the given beat count between two clean ones, answered out of order
  task automatic odd_burst(string label, axi_addr_t base, int len, int beats, int err_beat = -1);
    burst_t first_clean;
    burst_t odd;
    burst_t last_clean;
    $display("[%0d] test: %s", cycle, label);
    request(base, 7, first_clean);
    request(base + 40'h100, len, odd);
    request(base + 40'h200, 7, last_clean);
    expect_sent(first_clean, 8);
    expect_sent(odd, beats, err_beat);
    expect_sent(last_clean, 8);
    send(last_clean, 8);
    send(odd, beats, err_beat);
    send(first_clean, 8);
    settle(label);
    clean_bursts({label, ", then clean bursts"}, base + 40'h1000, 6, len);
  endtask

  // Beats of IDs not in flight, between and inside clean bursts
  task automatic stray_beats();
    burst_t  first;
    burst_t  second;
    axi_id_t stray;
    $display("[%0d] test: beats of an ID not in flight", cycle);
    request(40'h00_0400_0000, 7, first);
    request(40'h00_0400_0100, 3, second);
    stray = first.id + 8;
    if (id_busy[stray]) $fatal(1, "chosen stray ID %0d is in flight", stray);
    expect_sent(first, 8);
    expect_sent(second, 4);
    respond(stray, pattern(40'h0, 0), 1'b0, 1'b1);
    quiet();
    expect_events.push_back(32'h0);
    for (int beat = 0; beat < 2; beat++) begin
      respond(second.id, beat_data(second.addr, beat), 1'b0, 1'b0);
    end
    for (int beat = 0; beat < 3; beat++) begin
      respond(stray, pattern(40'h0, beat), beat == 1, beat == 2);
      expect_events.push_back(32'h0);
    end
    for (int beat = 2; beat < 4; beat++) begin
      respond(second.id, beat_data(second.addr, beat), 1'b0, beat == 3);
    end
    send(first, 8);
    settle("stray ID");
    clean_bursts("clean bursts after stray beats", 40'h00_0500_0000, 8, 7);
  endtask

  // A beat with two events followed at once by a stray beat, which must wait for the channel
  task automatic held_then_stray();
    burst_t  burst;
    axi_id_t stray;
    $display("[%0d] test: stray beat right after a beat with two events", cycle);
    request(40'h00_0600_0000, 7, burst);
    stray = burst.id + 8;
    expect_sent(burst, 5, 4);
    expect_events.push_back(32'h0);
    for (int beat = 0; beat < 5; beat++) begin
      respond(burst.id, beat_data(burst.addr, beat), beat == 4, beat == 4);
    end
    respond(stray, pattern(40'h0, 0), 1'b0, 1'b1);
    quiet();
    settle("stray beat after two events");
    clean_bursts("clean bursts after the held beat", 40'h00_0700_0000, 4, 7);
  endtask

  // Beats on the ID of an address that is shown but not yet accepted, while it waits and in
  // the cycle of its acceptance, each dropped as a stray beat
  task automatic early_beats();
    burst_t      burst;
    int unsigned strays_before;
    $display("[%0d] test: beats on the ID of an address not yet accepted", cycle);
    strays_before = stray_events;
    ar_ready = 1'b0;
    request(40'h00_0800_0000, 7, burst);
    expect_sent(burst, 8);
    respond(burst.id, pattern(40'h0, 0), 1'b0, 1'b0);
    respond(burst.id, pattern(40'h0, 1), 1'b1, 1'b1);
    quiet();
    expect_events.push_back(32'h0);
    expect_events.push_back(32'h0);
    repeat (3) @(negedge clk);
    if (!ar_valid || outstanding != 1) begin
      $error("waiting address lost after early beats: valid %0d, %0d outstanding", ar_valid,
             outstanding);
      failures++;
    end
    ar_ready = 1'b1;
    r_valid  = 1'b1;
    r_id     = burst.id;
    r_data   = pattern(40'h0, 2);
    r_err    = 1'b0;
    r_last   = 1'b1;
    @(negedge clk);
    quiet();
    expect_events.push_back(32'h0);
    send(burst, 8);
    settle("beats before the address was accepted");
    if (stray_events - strays_before != 3) begin
      $error("%0d stray beats reported, expected 3", stray_events - strays_before);
      failures++;
    end
    clean_bursts("clean bursts after early beats", 40'h00_0900_0000, 6, 7);
  endtask

  initial begin
    failures = 0;
    stray_events = 0;
    ar_ready = 1'b1;
    next_tag = 0;
    held_cycles = 0;
    cycle = 0;
    alloc_valid = 1'b0;
    alloc_addr = '0;
    alloc_len = '0;
    r_valid = 1'b0;
    r_id = '0;
    r_data = '0;
    r_err = 1'b0;
    r_last = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    clean_bursts("clean bursts", 40'h00_0100_0000, 12, 7);
    odd_burst("early RLAST", 40'h00_0200_0000, 7, 3);
    odd_burst("RLAST on the first beat", 40'h00_0210_0000, 3, 1);
    odd_burst("late RLAST", 40'h00_0220_0000, 3, 6);
    odd_burst("late RLAST past the beat counter", 40'h00_0230_0000, 7, 13);
    odd_burst("erroring beat in a clean burst", 40'h00_0240_0000, 7, 8, 5);
    odd_burst("early RLAST on an erroring beat", 40'h00_0250_0000, 7, 5, 4);
    odd_burst("late RLAST after an erroring last beat", 40'h00_0260_0000, 3, 6, 3);
    stray_beats();
    held_then_stray();
    early_beats();

    if (held_cycles != 3) begin
      $error("read data held for %0d cycles, expected 3", held_cycles);
      failures++;
    end
    if (failures != 0) $fatal(1, "%0d failures", failures);
    $display("TEST PASSED");
    $finish;
  end

endmodule
