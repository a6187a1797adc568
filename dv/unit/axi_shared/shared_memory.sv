// Memory model of the shared manager test

module shared_memory #(
    parameter int unsigned IDS = 8,
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);

  import mvr_pkg::*;
  import shared_tb_pkg::*;

  typedef struct {
    axi_ax_t ax;
    longint  due;
    int      beats_done;
  } burst_t;

  typedef struct {
    axi_id_t id;
    longint  due;
  } response_t;

  // Settings, written by the test
  int ar_ready_percent;
  int aw_ready_percent;
  int w_ready_percent;
  int latency_min;
  int latency_max;
  int switch_percent;
  bit stopped;

  // Results
  int errors;
  int outstanding;
  int most_outstanding;
  int read_beats_sent[IDS];
  int write_responses_sent[IDS];

  axi_data_t store[axi_addr_t];
  burst_t reads[IDS][$];
  burst_t writes[$];
  axi_w_t data_beats[$];
  response_t responses[IDS][$];
  longint now;
  int read_id;

  bit ar_fire;
  bit aw_fire;
  bit w_fire;
  bit r_fire;
  bit b_fire;
  axi_req_t sampled;

  task automatic fail(string text);
    errors++;
    if (errors <= 5) $error("memory: %s", text);
  endtask

  function automatic axi_data_t read_beat(axi_addr_t addr);
    return store.exists(addr) ? store[addr] : initial_beat(addr);
  endfunction

  function automatic int latency();
    return $urandom_range(latency_min, latency_max);
  endfunction

  // Burst rules of the shared port
  task automatic check_ax(string name, axi_ax_t ax);
    axi_addr_t last_byte;
    last_byte = ax.addr + axi_addr_t'((int'(ax.len) + 1) * BeatBytes) - 1;
    if (ax.size != 3'd4 || ax.burst != AXI_BURST_INCR || ax.cache != 4'b0011 || ax.prot != 0) begin
      fail($sformatf(
           "%s size %0d burst %0d cache %b prot %b", name, ax.size, ax.burst, ax.cache, ax.prot));
    end
    if (ax.addr[3:0] != 0 || ax.addr[39:12] != last_byte[39:12]) begin
      fail($sformatf("%s at 0x%010h len %0d unaligned or across a page", name, ax.addr, ax.len));
    end
    if (int'(ax.id) != region_owner(ax.addr)) begin
      fail($sformatf("%s ID %0d for the region of client %0d", name, ax.id, region_owner(ax.addr)));
    end
  endtask

  // Drop all bursts, keeping the stored data
  task automatic clear_state();
    foreach (reads[id]) reads[id].delete();
    foreach (responses[id]) responses[id].delete();
    writes.delete();
    data_beats.delete();
    outstanding = 0;
    read_id     = -1;
    rsp_o       = '0;
    ar_fire     = 1'b0;
    aw_fire     = 1'b0;
    w_fire      = 1'b0;
    r_fire      = 1'b0;
    b_fire      = 1'b0;
  endtask

  initial begin
    errors           = 0;
    most_outstanding = 0;
    now              = 0;
    ar_ready_percent = 70;
    aw_ready_percent = 70;
    w_ready_percent  = 70;
    latency_min      = 1;
    latency_max      = 40;
    switch_percent   = 30;
    stopped          = 1'b0;
    foreach (read_beats_sent[id]) begin
      read_beats_sent[id]      = 0;
      write_responses_sent[id] = 0;
    end
    clear_state();
  end

  always @(negedge clk_i) begin
    ar_fire = rst_ni && req_i.ar_valid && rsp_o.ar_ready;
    aw_fire = rst_ni && req_i.aw_valid && rsp_o.aw_ready;
    w_fire  = rst_ni && req_i.w_valid && rsp_o.w_ready;
    r_fire  = rst_ni && req_i.r_ready && rsp_o.r_valid;
    b_fire  = rst_ni && req_i.b_ready && rsp_o.b_valid;
    sampled = req_i;
  end

  always @(posedge clk_i) begin
    #1;
    now++;
    if (rst_ni) step();
  end

  // Match data beats to write addresses in their order
  task automatic take_data();
    while (data_beats.size() > 0) begin
      int index;
      axi_w_t beat;
      index = -1;
      foreach (writes[entry]) begin
        if (writes[entry].beats_done <= int'(writes[entry].ax.len)) begin
          index = entry;
          break;
        end
      end
      if (index < 0) break;
      beat = data_beats.pop_front();
      if (int'(beat.data[127:120]) != int'(writes[index].ax.id)) begin
        fail($sformatf(
             "write data of client %0d in the burst of ID %0d",
             beat.data[127:120],
             writes[index].ax.id
             ));
      end
      if (beat.last !== (writes[index].beats_done == int'(writes[index].ax.len))) begin
        fail($sformatf(
             "wlast %b on beat %0d of %0d",
             beat.last,
             writes[index].beats_done,
             writes[index].ax.len + 1
             ));
      end
      if (beat.strb != '1) fail("write strobes not all ones");
      store[writes[index].ax.addr+axi_addr_t'(writes[index].beats_done*BeatBytes)] = beat.data;
      writes[index].beats_done++;
      if (writes[index].beats_done > int'(writes[index].ax.len)) begin
        responses[writes[index].ax.id].push_back('{id: writes[index].ax.id, due: now + latency()
                                                 });
        writes.delete(index);
      end
    end
  endtask

  task automatic step();
    // Requests
    if (ar_fire) begin
      check_ax("read", sampled.ar);
      reads[sampled.ar.id].push_back('{ax: sampled.ar, due: now + latency(), beats_done: 0});
      outstanding++;
    end
    if (aw_fire) begin
      check_ax("write", sampled.aw);
      writes.push_back('{ax: sampled.aw, due: 0, beats_done: 0});
      outstanding++;
    end
    if (w_fire) data_beats.push_back(sampled.w);
    take_data();
    if (outstanding > most_outstanding) most_outstanding = outstanding;

    // Responses taken
    if (r_fire) begin
      read_beats_sent[rsp_o.r.id]++;
      reads[rsp_o.r.id][0].beats_done++;
      if (rsp_o.r.last) begin
        void'(reads[rsp_o.r.id].pop_front());
        outstanding--;
        read_id = -1;
      end
      rsp_o.r_valid = 1'b0;
    end
    if (b_fire) begin
      write_responses_sent[rsp_o.b.id]++;
      void'(responses[rsp_o.b.id].pop_front());
      outstanding--;
      rsp_o.b_valid = 1'b0;
    end

    // Next read beat, switching between IDs at random
    if (!rsp_o.r_valid && !stopped) begin
      if (read_id < 0 || $urandom_range(99) < switch_percent) begin
        int start;
        start = $urandom_range(IDS - 1);
        for (int offset = 0; offset < int'(IDS); offset++) begin
          int id;
          id = (start + offset) % IDS;
          if (reads[id].size() > 0 && reads[id][0].due <= now) begin
            read_id = id;
            break;
          end
        end
      end
      if (read_id >= 0 && reads[read_id].size() > 0) begin
        burst_t burst;
        burst = reads[read_id][0];
        rsp_o.r.id    = axi_id_t'(read_id);
        rsp_o.r.data  = read_beat(burst.ax.addr + axi_addr_t'(burst.beats_done * BeatBytes));
        rsp_o.r.resp  = AXI_RESP_OKAY;
        rsp_o.r.last  = burst.beats_done == int'(burst.ax.len);
        rsp_o.r_valid = 1'b1;
      end
    end

    // Next write response, any due ID
    if (!rsp_o.b_valid && !stopped) begin
      int start;
      start = $urandom_range(IDS - 1);
      for (int offset = 0; offset < int'(IDS); offset++) begin
        int id;
        id = (start + offset) % IDS;
        if (responses[id].size() > 0 && responses[id][0].due <= now) begin
          rsp_o.b.id    = axi_id_t'(id);
          rsp_o.b.resp  = AXI_RESP_OKAY;
          rsp_o.b_valid = 1'b1;
          break;
        end
      end
    end

    rsp_o.ar_ready = !stopped && $urandom_range(99) < ar_ready_percent;
    rsp_o.aw_ready = !stopped && $urandom_range(99) < aw_ready_percent;
    rsp_o.w_ready  = !stopped && $urandom_range(99) < w_ready_percent;
  endtask

endmodule
