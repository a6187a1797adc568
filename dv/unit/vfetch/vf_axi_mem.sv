// Reordering AXI read memory model

module vf_axi_mem #(
    parameter int PORT = 0,
    parameter int MAX_OUTSTANDING = 16
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  mvr_pkg::axi_req_t req_i,
    output mvr_pkg::axi_rsp_t rsp_o
);

  import mvr_pkg::*;
  import vf_tb_pkg::*;

  typedef struct {
    axi_id_t   id;
    axi_addr_t addr;
    int        len;
    int        extra;
    int        beat;
    longint    ready_at;
    bit        dropped;
  } burst_t;

  burst_t bursts[$];
  int current;
  bit early_q;
  longint cycle;
  int ar_count;
  int max_seen;
  longint last_beat;

  function automatic int outstanding();
    return bursts.size();
  endfunction

  // Build one response beat
  function automatic axi_r_t make_beat(burst_t burst);
    axi_r_t beat;
    axi_addr_t addr;
    beat = '0;
    beat.id = burst.id;
    beat.last = burst.beat == burst.len + burst.extra;
    addr = burst.addr + axi_addr_t'(16 * burst.beat);
    for (int i = 0; i < 16; i++) beat.data[8*i+:8] = memory_byte(addr + axi_addr_t'(i));
    if (error_beat.exists(burst.addr) &&
        (error_all.exists(burst.addr) || error_beat[burst.addr] == burst.beat)) begin
      beat.resp = error_code[burst.addr];
    end
    return beat;
  endfunction

  // Pick the next burst to answer
  function automatic int pick();
    int ready[$];
    for (int i = 0; i < bursts.size(); i++) begin
      if (bursts[i].ready_at <= cycle && !bursts[i].dropped) ready.push_back(i);
    end
    if (ready.size() == 0) return -1;
    if (mem_mode == MEM_FIXED40 || beat_gap != 0) return ready[0];
    return ready[$urandom_range(ready.size()-1, 0)];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bursts.delete();
      current = -1;
      early_q = 1'b0;
      cycle   = 0;
      last_beat = 0;
      rsp_o <= '0;
    end else begin
      cycle++;

      // Take a beat, which belongs to no burst when sent early
      if (rsp_o.r_valid && req_i.r_ready && early_q) begin
        early_q = 1'b0;
      end else if (rsp_o.r_valid && req_i.r_ready) begin
        last_beat = cycle;
        bursts[current].beat++;
        if (bursts[current].beat > bursts[current].len + bursts[current].extra) begin
          bursts.delete(current);
          current = -1;
        end else if (mem_mode == MEM_RANDOM && $urandom_range(3, 0) == 0) begin
          current = -1;
        end
      end

      // Take a read address
      if (rsp_o.ar_ready && req_i.ar_valid) begin
        burst_t burst;
        foreach (bursts[i]) begin
          if (bursts[i].id == req_i.ar.id) begin
            $error("port %0d: ID %0d reused while in flight", PORT, req_i.ar.id);
          end
        end
        if (req_i.ar.size != 3'd4 || req_i.ar.burst != AXI_BURST_INCR) begin
          $error("port %0d: read address with size %0d burst %0d", PORT, req_i.ar.size,
                 req_i.ar.burst);
        end
        burst.id = req_i.ar.id;
        burst.addr = req_i.ar.addr;
        burst.len = int'(req_i.ar.len);
        burst.extra = extra_beats.exists(req_i.ar.addr) ? int'(extra_beats[req_i.ar.addr]) : 0;
        burst.beat = 0;
        if (beat_gap != 0) burst.ready_at = cycle;
        else burst.ready_at = cycle + (mem_mode == MEM_FIXED40 ? 39 : $urandom_range(120, 4));
        burst.dropped = req_i.ar.addr == dropped_addr;
        bursts.push_back(burst);
        ar_count++;
        if (bursts.size() > MAX_OUTSTANDING) begin
          $error("port %0d: %0d bursts outstanding", PORT, bursts.size());
        end
        if (bursts.size() > max_seen) max_seen = bursts.size();
      end

      // Present the next beat unless one is waiting, now and then one on the ID of the
      // waiting read address
      // The address cannot be accepted before the next edge, so the beat comes too early
      // for it whether or not that edge accepts it.
      if (!(rsp_o.r_valid && !req_i.r_ready)) begin
        if (current < 0) current = pick();
        if (early_left != 0 && req_i.ar_valid && !rsp_o.ar_ready && req_i.r_ready &&
            $urandom_range(3, 0) == 0) begin
          axi_r_t beat;
          beat = '0;
          beat.id = req_i.ar.id;
          beat.last = 1'b1;
          rsp_o.r <= beat;
          rsp_o.r_valid <= 1'b1;
          early_q = 1'b1;
          early_left--;
          if (is_map_addr(req_i.ar.addr)) early_map_sent++;
          else early_brick_sent[PORT]++;
        end else if (hold_data[PORT]) begin
          rsp_o.r_valid <= 1'b0;
        end else if (beat_gap != 0) begin
          // Show the beat so that it is taken beat_gap cycles after the last one
          if (current >= 0 && cycle - last_beat + 1 >= longint'(beat_gap)) begin
            rsp_o.r <= make_beat(bursts[current]);
            rsp_o.r_valid <= 1'b1;
          end else begin
            rsp_o.r_valid <= 1'b0;
          end
        end else if (current >= 0 && (mem_mode == MEM_FIXED40 || $urandom_range(9, 0) != 0)) begin
          rsp_o.r <= make_beat(bursts[current]);
          rsp_o.r_valid <= 1'b1;
        end else begin
          rsp_o.r_valid <= 1'b0;
        end
      end

      rsp_o.ar_ready <= mem_mode == MEM_FIXED40 || beat_gap != 0 || $urandom_range(3, 0) != 0;
    end
  end

endmodule
