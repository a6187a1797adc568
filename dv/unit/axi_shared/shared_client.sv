// Client model of the shared manager test

module shared_client #(
    parameter int unsigned INDEX = 0,
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    output axi_req_t req_o,
    input  axi_rsp_t rsp_i
);

  import mvr_pkg::*;
  import shared_tb_pkg::*;

  typedef struct {
    axi_addr_t addr;
    int        len;
    int        burst_number;
    bit        address_done;
    int        beats_sent;
  } burst_t;

  // Settings, written by the test
  int reads_left;
  int writes_left;
  int valid_percent;
  int ready_percent;
  int max_reads;
  int max_writes;
  int max_len;

  // Results
  int errors;
  int read_beats;
  int write_bursts;
  int read_bursts;

  burst_t reads[$];
  burst_t writes[$];
  axi_data_t write_data[int][$];
  axi_data_t expected[axi_addr_t];
  int burst_number;
  int read_beat;

  bit ar_fire;
  bit aw_fire;
  bit w_fire;
  bit r_fire;
  bit b_fire;
  axi_r_t r_sampled;
  axi_b_t b_sampled;

  task automatic fail(string text);
    errors++;
    if (errors <= 5) $error("client %0d: %s", INDEX, text);
  endtask

  function automatic axi_data_t expected_beat(axi_addr_t addr);
    return expected.exists(addr) ? expected[addr] : initial_beat(addr);
  endfunction

  function automatic bit overlaps(axi_addr_t addr, int len, burst_t other);
    return addr < other.addr + axi_addr_t'((other.len + 1) * BeatBytes) &&
        other.addr < addr + axi_addr_t'((len + 1) * BeatBytes);
  endfunction

  // A burst in the own region that meets no burst in flight
  function automatic bit pick_range(output axi_addr_t addr, output int len);
    for (int attempt = 0; attempt < 4; attempt++) begin
      bit clash;
      int page;
      int offset;
      len    = $urandom_range(max_len);
      page   = $urandom_range(RegionPages - 1);
      offset = $urandom_range(PageBytes / BeatBytes - (len + 1));
      addr   = region_base(INDEX) + axi_addr_t'(page * PageBytes + offset * BeatBytes);
      clash  = 1'b0;
      foreach (reads[index]) if (overlaps(addr, len, reads[index])) clash = 1'b1;
      foreach (writes[index]) if (overlaps(addr, len, writes[index])) clash = 1'b1;
      if (!clash) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic axi_ax_t make_ax(axi_addr_t addr, int len);
    axi_ax_t ax;
    ax.id    = axi_id_t'($urandom);
    ax.addr  = addr;
    ax.len   = AXI_LEN_W'(len);
    ax.size  = 3'd4;
    ax.burst = AXI_BURST_INCR;
    ax.cache = 4'b0011;
    ax.prot  = 3'b000;
    return ax;
  endfunction

  // Drop everything in flight, keeping what memory is known to hold
  task automatic clear_state();
    reads.delete();
    writes.delete();
    write_data.delete();
    read_beat = 0;
    req_o     = '0;
    ar_fire   = 1'b0;
    aw_fire   = 1'b0;
    w_fire    = 1'b0;
    r_fire    = 1'b0;
    b_fire    = 1'b0;
  endtask

  // Forget expected contents of one range, after a reset cut its write short
  task automatic forget(axi_addr_t addr, int len);
    for (int beat = 0; beat <= len; beat++) begin
      expected.delete(addr + axi_addr_t'(beat * BeatBytes));
    end
  endtask

  function automatic bit idle();
    return reads.size() == 0 && writes.size() == 0 && !req_o.ar_valid && !req_o.aw_valid &&
        !req_o.w_valid;
  endfunction

  initial begin
    errors        = 0;
    read_beats    = 0;
    write_bursts  = 0;
    read_bursts   = 0;
    burst_number  = 0;
    reads_left    = 0;
    writes_left   = 0;
    valid_percent = 60;
    ready_percent = 70;
    max_reads     = 3;
    max_writes    = 3;
    max_len       = 15;
    clear_state();
  end

  // Sample the handshakes where nothing moves
  always @(negedge clk_i) begin
    ar_fire   = rst_ni && req_o.ar_valid && rsp_i.ar_ready;
    aw_fire   = rst_ni && req_o.aw_valid && rsp_i.aw_ready;
    w_fire    = rst_ni && req_o.w_valid && rsp_i.w_ready;
    r_fire    = rst_ni && req_o.r_ready && rsp_i.r_valid;
    b_fire    = rst_ni && req_o.b_ready && rsp_i.b_valid;
    r_sampled = rsp_i.r;
    b_sampled = rsp_i.b;
  end

  always @(posedge clk_i) begin
    #1;
    if (rst_ni) step();
  end

  task automatic step();
    axi_addr_t addr;
    int len;

    // Address handshakes
    if (ar_fire) begin
      reads[$].address_done = 1'b1;
      req_o.ar_valid = 1'b0;
      read_bursts++;
    end
    if (aw_fire) begin
      foreach (writes[index]) begin
        if (!writes[index].address_done) begin
          writes[index].address_done = 1'b1;
          break;
        end
      end
      req_o.aw_valid = 1'b0;
    end
    if (w_fire) begin
      foreach (writes[index]) begin
        if (writes[index].beats_sent <= writes[index].len) begin
          writes[index].beats_sent++;
          break;
        end
      end
      req_o.w_valid = 1'b0;
    end

    // Read data in order of the own reads
    if (r_fire) begin
      if (reads.size() == 0 || !reads[0].address_done) begin
        fail("read data with no read outstanding");
      end else begin
        axi_addr_t beat_addr;
        beat_addr = reads[0].addr + axi_addr_t'(read_beat * BeatBytes);
        if (r_sampled.data !== expected_beat(beat_addr)) begin
          fail($sformatf(
               "read of 0x%010h returned 0x%032h, expected 0x%032h",
               beat_addr,
               r_sampled.data,
               expected_beat(
                   beat_addr
               )
               ));
        end
        if (r_sampled.resp !== AXI_RESP_OKAY) fail("read response not OKAY");
        if (r_sampled.last !== (read_beat == reads[0].len)) begin
          fail($sformatf("rlast %b on beat %0d of %0d", r_sampled.last, read_beat, reads[0].len + 1
               ));
        end
        read_beats++;
        if (read_beat == reads[0].len) begin
          void'(reads.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
    end

    // Write responses in order of the own writes
    if (b_fire) begin
      if (writes.size() == 0 || !writes[0].address_done ||
          writes[0].beats_sent <= writes[0].len) begin
        fail("write response with no complete write outstanding");
      end else begin
        if (b_sampled.resp !== AXI_RESP_OKAY) fail("write response not OKAY");
        for (int beat = 0; beat <= writes[0].len; beat++) begin
          expected[writes[0].addr+axi_addr_t'(beat*BeatBytes)] =
              write_data[writes[0].burst_number][beat];
        end
        write_data.delete(writes[0].burst_number);
        void'(writes.pop_front());
        write_bursts++;
      end
    end

    // New read
    if (!req_o.ar_valid && reads_left > 0 && reads.size() < max_reads && $urandom_range(
            99
        ) < valid_percent && pick_range(
            addr, len
        )) begin
      reads.push_back('{addr: addr, len: len, burst_number: 0, address_done: 1'b0,
                      beats_sent: 0});
      req_o.ar       = make_ax(addr, len);
      req_o.ar_valid = 1'b1;
      reads_left--;
    end

    // New write, data prepared at once
    if (writes_left > 0 && writes.size() < max_writes && $urandom_range(
            99
        ) < valid_percent && pick_range(
            addr, len
        )) begin
      writes.push_back('{addr: addr, len: len, burst_number: burst_number, address_done: 1'b0,
                       beats_sent: 0});
      for (int beat = 0; beat <= len; beat++) begin
        write_data[burst_number].push_back(write_beat(INDEX, burst_number));
      end
      burst_number++;
      writes_left--;
    end

    // Present the next write address and the next data beat, each held until taken
    if (!req_o.aw_valid && $urandom_range(99) < valid_percent) begin
      foreach (writes[index]) begin
        if (!writes[index].address_done) begin
          req_o.aw       = make_ax(writes[index].addr, writes[index].len);
          req_o.aw_valid = 1'b1;
          break;
        end
      end
    end
    if (!req_o.w_valid && $urandom_range(99) < valid_percent) begin
      foreach (writes[index]) begin
        if (writes[index].beats_sent <= writes[index].len) begin
          req_o.w.data  = write_data[writes[index].burst_number][writes[index].beats_sent];
          req_o.w.strb  = '1;
          req_o.w.last  = writes[index].beats_sent == writes[index].len;
          req_o.w_valid = 1'b1;
          break;
        end
      end
    end

    req_o.r_ready = $urandom_range(99) < ready_percent;
    req_o.b_ready = $urandom_range(99) < ready_percent;
  endtask

endmodule
