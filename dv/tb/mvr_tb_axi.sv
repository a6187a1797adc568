// AXI4 subordinate memory model

class mvr_tb_axi_burst;
  bit write;
  bit [AXI_ID_W-1:0] id;
  longint unsigned addr;
  int len;
  int beat;
  longint unsigned ready_at;
  longint unsigned issued_at;
  bit [1:0] resp;
  bit [1:0] beat_resp[];

  // Beats returned, with RLAST on the last of them; differs from len for a broken burst
  int delivered;
  bit stray;
endclass

class mvr_tb_axi_sub;
  string name;
  virtual mvr_tb_axi_if vif;
  mvr_tb_mem mem;

  // Timing knobs
  int fixed_latency = -1;
  int latency_min = 2;
  int latency_max = 60;
  int ready_pct = 70;
  int valid_pct = 80;
  bit reorder = 1;
  bit stop = 0;
  bit write_allowed = 1;
  int max_outstanding = 32;
  int bank_busy = 4;

  // Extra random wait, up to this many cycles, before each write response
  int b_delay_max = 0;

  // Read data of up to interleave_max bursts of different IDs is interleaved beat by beat.
  // Before each beat the current burst is set aside with a chance of interleave_pct.
  int interleave_pct = 0;
  int interleave_max = 4;

  // Up to early_w_beats write beats are taken before their address, and the write address
  // channel has its own ready chance when aw_ready_pct is not negative
  int early_w_beats = 0;
  int aw_ready_pct = -1;

  // A read with ID order_read_id must not be accepted while a write with ID order_write_id
  // waits for its response; -1 turns the check off
  int order_read_id = -1;
  int order_write_id = -1;
  int order_violations;

  // No read beat is presented while r_hold is set, and read addresses are still accepted
  bit r_hold = 0;

  // Read beats are at least r_beat_gap cycles apart when it is above 1
  int r_beat_gap = 0;

  // A read address with ID ar_delay_id (any ID when negative) waits at least ar_delay
  // cycles for its ready
  int ar_delay = 0;
  int ar_delay_id = -1;

  // A read burst that touches a late window is answered its extra cycles after the others
  longint unsigned late_lo[$];
  longint unsigned late_hi[$];
  int late_extra[$];

  // A read burst starting at hold_addr is kept back while hold is set
  bit hold = 0;
  longint unsigned hold_addr;

  // Write responses with ID b_hold_id are kept back; -1 releases them
  int b_hold_id = -1;

  // The next read burst with ID flip_id flips the byte at flip_addr in memory as it is
  // accepted, before any of its data is returned
  bit flip_armed = 0;
  bit [AXI_ID_W-1:0] flip_id;
  longint unsigned flip_addr;
  byte unsigned flip_mask;
  longint unsigned flip_cycle;

  // The next read burst at rlast_addr returns rlast_shift beats more (or fewer) than it
  // asked for, with RLAST on its last returned beat
  bit rlast_armed = 0;
  longint unsigned rlast_addr;
  int rlast_shift;
  longint unsigned rlast_cycle;

  // With follow_broken set, a waiting broken burst keeps back the bursts that may follow it.
  // It goes out once it is due and another burst waits behind it, and the oldest waiting
  // burst is made due then, so its first beat is presented in the cycle after the broken
  // burst's last beat. The request of that cycle is kept in rlast_next_valid and
  // rlast_next_ready. A broken burst still alone 2,000 cycles after it is due goes out
  // with no beat to follow.
  bit follow_broken = 0;
  bit follow_now = 0;
  bit rlast_watch = 0;
  bit rlast_next_valid;
  bit rlast_next_ready;

  // Once stray_armed is set and no burst is being returned, one beat goes out with an ID
  // that no accepted burst holds
  bit stray_armed = 0;
  bit [AXI_ID_W-1:0] stray_id;
  longint unsigned stray_cycle;

  // State
  longint unsigned cycle;
  longint unsigned last_handshake;
  longint unsigned last_r_beat;
  int ar_waited;
  bit aw_waiting;
  longint unsigned aw_valid_from;
  mvr_tb_axi_burst reads[$];
  mvr_tb_axi_burst writes[$];
  mvr_tb_axi_burst write_rsp[$];
  mvr_tb_axi_burst read_active;
  mvr_tb_axi_burst read_open[$];
  mvr_pkg::axi_w_t w_early[$];
  mvr_tb_axi_burst b_active;
  longint unsigned bank_free[8];
  int errors;

  // Log of every request address, for checks on what a job fetched
  longint unsigned ar_log_addr[$];
  longint unsigned ar_log_bytes[$];
  longint unsigned ar_log_cycle[$];
  bit [AXI_ID_W-1:0] ar_log_id[$];
  longint unsigned aw_log_addr[$];
  longint unsigned aw_log_bytes[$];
  longint unsigned aw_log_cycle[$];
  bit [AXI_ID_W-1:0] aw_log_id[$];

  // Read address handshakes with ID mark_read_id and the first valid cycle of write
  // addresses with ID mark_write_id, by address. They are kept until reset, for the
  // record cycle count.
  int mark_read_id = -1;
  int mark_write_id = -1;
  longint unsigned read_marks[longint unsigned][$];
  longint unsigned write_marks[longint unsigned][$];

  // Read addresses for the fetch scoreboard, which empties it; clear_logs leaves it alone
  longint unsigned fetch_log[$];

  // Write responses and erroring read beats, with the cycle of their handshake
  longint unsigned b_log_addr[$];
  longint unsigned b_log_cycle[$];
  bit [AXI_ID_W-1:0] b_log_id[$];
  longint unsigned b_error_cycle[$];
  longint unsigned r_error_cycle[$];
  longint unsigned r_error_addr[$];
  int beats_read;
  int beats_written;
  int r_ready_stalls;
  int bank_conflicts;

  // Read beats returned while another burst was open, and write beats taken early
  int beats_interleaved;
  int beats_early;

  // Last beats of read bursts, with the cycle of their handshake
  longint unsigned r_last_addr[$];
  longint unsigned r_last_cycle[$];
  bit [AXI_ID_W-1:0] r_last_id[$];

  function new(string name_value, virtual mvr_tb_axi_if vif_value, mvr_tb_mem mem_value,
               int unsigned seed);
    name = name_value;
    vif = vif_value;
    mem = mem_value;
    errors = 0;
    void'($urandom(seed));
  endfunction

  function void set_throughput();
    fixed_latency = 40;
    ready_pct = 100;
    valid_pct = 100;
    reorder = 0;
    bank_busy = 0;
  endfunction

  function bit chance(int pct);
    return ($urandom_range(99, 0) < pct);
  endfunction

  function int b_delay();
    return (b_delay_max > 0) ? $urandom_range(b_delay_max, 0) : 0;
  endfunction

  // Writes of an ID accepted before this cycle that still wait for their response
  function int writes_open(int id);
    int count = 0;
    foreach (writes[i]) if (writes[i].id == id && writes[i].issued_at < cycle) count++;
    foreach (write_rsp[i]) if (write_rsp[i].id == id) count++;
    if (b_active != null && b_active.id == id) count++;
    return count;
  endfunction

  function void check_order(mvr_pkg::axi_ax_t ar);
    int open;
    if (order_read_id < 0 || ar.id != order_read_id) return;
    open = writes_open(order_write_id);
    if (open == 0) return;
    order_violations++;
    if (order_violations <= 4)
      protocol_error($sformatf(
                     "read ID %0d at %h accepted while %0d writes of ID %0d wait for their response",
                     ar.id, ar.addr, open, order_write_id));
  endfunction

  function int latency();
    return (fixed_latency >= 0) ? fixed_latency : $urandom_range(latency_max, latency_min);
  endfunction

  function void protocol_error(string text);
    errors++;
    $error("%s: %s", name, text);
  endfunction

  function void check_burst(mvr_pkg::axi_ax_t ax, string kind);
    longint unsigned last = ax.addr + (longint'(ax.len) + 1) * 16 - 1;
    if (ax.size != 3'd4)
      protocol_error($sformatf("%s size %0d, expected 16-byte beats", kind, ax.size));
    if (ax.burst != AXI_BURST_INCR) protocol_error($sformatf("%s burst type %0d", kind, ax.burst));
    if (ax.addr[3:0] != 0)
      protocol_error($sformatf("%s address %h not beat aligned", kind, ax.addr));
    if ((ax.addr >> 12) != (last >> 12))
      protocol_error($sformatf("%s at %h, %0d beats, crosses 4 KB", kind, ax.addr, ax.len + 1));
  endfunction

  function void clear();
    reads.delete();
    writes.delete();
    write_rsp.delete();
    read_active = null;
    read_open.delete();
    w_early.delete();
    b_active = null;
    foreach (bank_free[i]) bank_free[i] = 0;
    ar_waited = 0;
    aw_waiting = 0;
    read_marks.delete();
    write_marks.delete();
  endfunction

  function int outstanding();
    return reads.size() + writes.size() + write_rsp.size() + (read_active != null) +
        read_open.size();
  endfunction

  // Accept a read; the bank is the low three bits of the 128-byte slot
  function void accept_read(mvr_pkg::axi_ax_t ar);
    mvr_tb_axi_burst burst = new();
    int bank = (ar.addr >> 7) & 7;
    longint unsigned start = cycle;
    check_burst(ar, "read");
    if (bank_busy != 0) begin
      if (bank_free[bank] > start) begin
        start = bank_free[bank];
        bank_conflicts++;
      end
      bank_free[bank] = start + bank_busy;
    end
    burst.write = 0;
    burst.id = ar.id;
    burst.addr = ar.addr;
    burst.len = ar.len + 1;
    burst.beat = 0;
    burst.issued_at = cycle;
    burst.ready_at = start + latency();
    foreach (late_lo[i])
      if (ar.addr < late_hi[i] && late_lo[i] < ar.addr + burst.len * 16)
        burst.ready_at += late_extra[i];
    burst.resp = mem.error_for(ar.addr, burst.len * 16);
    burst.delivered = burst.len;
    if (rlast_armed && ar.addr == rlast_addr) begin
      burst.delivered = burst.len + rlast_shift;
      rlast_armed = 0;
    end
    burst.beat_resp = new[burst.delivered > burst.len ? burst.delivered : burst.len];
    foreach (burst.beat_resp[b])
      burst.beat_resp[b] = (b < burst.len) ? mem.beat_error(ar.addr, burst.len * 16, ar.addr + 16 * b) : 2'b00;
    if (flip_armed && ar.id == flip_id) begin
      mem.wr8(flip_addr, mem.rd8(flip_addr) ^ flip_mask);
      flip_armed = 0;
      flip_cycle = cycle;
    end
    reads.push_back(burst);
    ar_log_addr.push_back(ar.addr);
    ar_log_bytes.push_back(burst.len * 16);
    ar_log_cycle.push_back(cycle);
    ar_log_id.push_back(ar.id);
    fetch_log.push_back(ar.addr);
  endfunction

  function void accept_write(mvr_pkg::axi_ax_t aw);
    mvr_tb_axi_burst burst = new();
    check_burst(aw, "write");
    if (!write_allowed)
      protocol_error($sformatf("write request at %h on a read-only port", aw.addr));
    burst.write = 1;
    burst.id = aw.id;
    burst.addr = aw.addr;
    burst.len = aw.len + 1;
    burst.beat = 0;
    burst.issued_at = cycle;
    burst.resp = mem.write_error_for(aw.addr, burst.len * 16);
    writes.push_back(burst);
    aw_log_addr.push_back(aw.addr);
    aw_log_bytes.push_back(burst.len * 16);
    aw_log_cycle.push_back(cycle);
    aw_log_id.push_back(aw.id);
  endfunction

  // Take a write beat into the oldest burst whose address has arrived, or hold it
  function void accept_beat(mvr_pkg::axi_w_t w);
    if (writes.size() == 0 || w_early.size() != 0) begin
      if (early_w_beats == 0) begin
        protocol_error("write data before its address");
        return;
      end
      w_early.push_back(w);
      beats_early++;
      return;
    end
    write_beat(w);
  endfunction

  // Apply early beats once their addresses have arrived
  function void drain_early();
    while (w_early.size() != 0 && writes.size() != 0) write_beat(w_early.pop_front());
  endfunction

  function void write_beat(mvr_pkg::axi_w_t w);
    mvr_tb_axi_burst burst = writes[0];
    if (burst.resp == 2'b00) mem.wr_beat(burst.addr + 16 * burst.beat, w.data, w.strb);
    burst.beat++;
    beats_written++;
    if (w.last != (burst.beat == burst.len))
      protocol_error($sformatf(
                     "wlast %0b on beat %0d of %0d at %h", w.last, burst.beat, burst.len, burst.addr
                     ));
    if (burst.beat == burst.len) begin
      void'(writes.pop_front());
      burst.ready_at = cycle + latency() + b_delay();
      write_rsp.push_back(burst);
    end
  endfunction

  // Choose the next read burst: any ID whose oldest burst is due, in order within an ID
  function mvr_tb_axi_burst next_read();
    int candidates[$];
    int broken = -1;
    bit seen[16];
    foreach (seen[i]) seen[i] = 0;

    // An ID with an open burst returns nothing else until that burst ends
    foreach (read_open[i]) seen[read_open[i].id] = 1;
    if (read_active != null) seen[read_active.id] = 1;
    foreach (reads[i]) begin
      if (!seen[reads[i].id] && reads[i].ready_at <= cycle && !(hold && reads[i].addr == hold_addr))
        candidates.push_back(i);
      seen[reads[i].id] = 1;
      if (!reorder) break;
    end
    if (candidates.size() == 0) return null;

    // Find a waiting broken burst
    if (follow_broken)
      foreach (reads[i])
        if (reads[i].delivered != reads[i].len) begin
          broken = i;
          break;
        end

    // Keep the other bursts back, but let the bursts that must precede it go first
    if (broken >= 0) begin
      int kept[$];
      bit due = 0;
      foreach (candidates[i]) begin
        if (candidates[i] < broken && (!reorder || reads[candidates[i]].id == reads[broken].id))
          kept.push_back(candidates[i]);
        if (candidates[i] == broken) due = 1;
      end
      if (kept.size() != 0) candidates = kept;
      else if (!due) return null;
      else if (reads.size() == 1 && cycle < reads[broken].ready_at + 2000) return null;
      else begin
        mvr_tb_axi_burst burst = reads[broken];
        reads.delete(broken);

        // Make the oldest waiting burst due to follow the broken one
        if (reads.size() != 0 && reads[0].ready_at > cycle) reads[0].ready_at = cycle;
        return burst;
      end
    end

    begin
      int pick = reorder ? candidates[$urandom_range(candidates.size()-1, 0)] : candidates[0];
      mvr_tb_axi_burst burst = reads[pick];
      reads.delete(pick);
      return burst;
    end
  endfunction

  // Set the current burst aside with a chance, then go on with an open burst or a new
  // one of another ID
  function void switch_read();
    int pick;
    if (read_active != null && !chance(interleave_pct)) return;
    if (read_active != null) read_open.push_back(read_active);
    read_active = null;
    if (read_open.size() != 0 && (read_open.size() >= interleave_max || chance(50))) begin
      pick = $urandom_range(read_open.size() - 1, 0);
      read_active = read_open[pick];
      read_open.delete(pick);
      return;
    end
    read_active = next_read();
    if (read_active == null && read_open.size() != 0) read_active = read_open.pop_front();
  endfunction

  // A one-beat burst with an ID free of accepted bursts, or null while all are taken
  function mvr_tb_axi_burst stray_beat();
    bit taken[16];
    mvr_tb_axi_burst burst;
    foreach (taken[i]) taken[i] = 0;
    foreach (reads[i]) taken[reads[i].id] = 1;
    foreach (read_open[i]) taken[read_open[i].id] = 1;
    for (int id = 15; id >= 0; id--)
      if (!taken[id]) begin
        burst = new();
        burst.id = AXI_ID_W'(id);
        burst.addr = 0;
        burst.len = 1;
        burst.delivered = 1;
        burst.beat_resp = new[1];
        burst.beat_resp[0] = 2'b00;
        burst.stray = 1;
        stray_id = burst.id;
        stray_armed = 0;
        return burst;
      end
    return null;
  endfunction

  // Put one stray beat on the read channel now, between edges, for the next edge to take
  // The beat goes out only on an idle read channel, so the burst being returned is not cut.
  // The loop of run() never saw it, so it drives the channel idle again after that edge.
  function bit send_stray_now();
    bit taken[16];
    mvr_pkg::axi_rsp_t rsp;
    if (stop || read_active != null || vif.rsp.r_valid) return 0;
    foreach (taken[i]) taken[i] = 0;
    foreach (reads[i]) taken[reads[i].id] = 1;
    for (int id = 15; id >= 0; id--)
      if (!taken[id]) begin
        rsp = vif.rsp;
        rsp.r_valid = 1;
        rsp.r.id = AXI_ID_W'(id);
        rsp.r.data = '0;
        rsp.r.resp = 2'b00;
        rsp.r.last = 1;
        vif.rsp = rsp;
        stray_id = AXI_ID_W'(id);
        stray_cycle = cycle + 1;
        return 1;
      end
    return 0;
  endfunction

  function mvr_tb_axi_burst next_write_rsp();
    bit seen[16];
    foreach (seen[i]) seen[i] = 0;
    foreach (write_rsp[i]) begin
      if (!seen[write_rsp[i].id] && write_rsp[i].ready_at <= cycle && (reorder || i == 0) &&
          write_rsp[i].id != b_hold_id) begin
        mvr_tb_axi_burst burst = write_rsp[i];
        write_rsp.delete(i);
        return burst;
      end
      seen[write_rsp[i].id] = 1;
    end
    return null;
  endfunction

  // Drive the response a step after the edge, so that every simulator sees it in the
  // next cycle whatever order it runs the processes of one edge in
  task drive(mvr_pkg::axi_rsp_t rsp);
    #1 vif.rsp = rsp;
  endtask

  task run();
    mvr_pkg::axi_rsp_t rsp;
    mvr_pkg::axi_req_t req;
    rsp = '0;
    vif.rsp = '0;
    forever begin
      bit in_reset;

      // Sample the request between edges, where it holds the value the next edge sees
      @(negedge vif.clk_i);
      req = vif.req;
      in_reset = !vif.rst_ni;
      @(posedge vif.clk_i);
      cycle++;
      if (in_reset || !vif.rst_ni) begin
        clear();
        rsp = '0;
        drive(rsp);
        continue;
      end

      // Note the request in the cycle after a broken burst's last beat
      if (rlast_watch && cycle == rlast_cycle + 1) begin
        rlast_next_valid = rsp.r_valid;
        rlast_next_ready = req.r_ready;
        rlast_watch = 0;
      end
      if (rsp.r_valid && !req.r_ready) r_ready_stalls++;

      // Note handshakes and waiting addresses
      if ((req.ar_valid && rsp.ar_ready) || (req.aw_valid && rsp.aw_ready) ||
          (req.w_valid && rsp.w_ready) || (rsp.r_valid && req.r_ready) ||
          (rsp.b_valid && req.b_ready))
        last_handshake = cycle;
      if (rsp.r_valid && req.r_ready) last_r_beat = cycle;
      ar_waited = (req.ar_valid && !rsp.ar_ready) ? ar_waited + 1 : 0;
      if (req.aw_valid && !aw_waiting) begin
        aw_waiting = 1;
        aw_valid_from = cycle;
      end
      if (req.ar_valid && rsp.ar_ready && req.ar.id == mark_read_id)
        read_marks[req.ar.addr].push_back(cycle);
      if (req.aw_valid && rsp.aw_ready) begin
        if (req.aw.id == mark_write_id) write_marks[req.aw.addr].push_back(aw_valid_from);
        aw_waiting = 0;
      end

      // Transfers completed at this edge
      if (req.ar_valid && rsp.ar_ready) accept_read(req.ar);
      if (req.aw_valid && rsp.aw_ready) accept_write(req.aw);
      if (w_early.size() != 0) drain_early();
      if (req.w_valid && rsp.w_ready) accept_beat(req.w);
      if (rsp.r_valid && req.r_ready) begin
        if (rsp.r.resp != 2'b00) begin
          r_error_cycle.push_back(cycle);
          r_error_addr.push_back(read_active.addr + 16 * read_active.beat);
        end
        read_active.beat++;
        beats_read++;
        if (read_open.size() != 0) beats_interleaved++;
        if (read_active.beat == read_active.delivered) begin
          if (read_active.delivered != read_active.len) begin
            rlast_cycle = cycle;
            rlast_watch = 1;
            follow_now  = follow_broken;
          end
          if (read_active.stray) stray_cycle = cycle;
          r_last_addr.push_back(read_active.addr);
          r_last_cycle.push_back(cycle);
          r_last_id.push_back(read_active.id);
          read_active = null;
        end
      end
      if (rsp.b_valid && req.b_ready) begin
        b_log_addr.push_back(b_active.addr);
        b_log_cycle.push_back(cycle);
        b_log_id.push_back(b_active.id);
        if (b_active.resp != 2'b00) b_error_cycle.push_back(cycle);
        b_active = null;
      end
      if (req.ar_valid && rsp.ar_ready) check_order(req.ar);

      // Next outputs
      rsp.ar_ready = !stop && outstanding() < max_outstanding && chance(ready_pct);
      if (ar_delay > 0 && ar_waited < ar_delay &&
          (!req.ar_valid || ar_delay_id < 0 || req.ar.id == ar_delay_id))
        rsp.ar_ready = 0;
      rsp.aw_ready = !stop && write_allowed && outstanding() < max_outstanding &&
          chance(aw_ready_pct >= 0 ? aw_ready_pct : ready_pct);
      rsp.w_ready = !stop && (writes.size() != 0 || w_early.size() < early_w_beats) &&
          chance(ready_pct);
      if (!(rsp.r_valid && !req.r_ready)) begin
        rsp.r_valid = 0;
        if (interleave_pct > 0 && !stop) switch_read();
        if (read_active == null && !stop && stray_armed && read_open.size() == 0)
          read_active = stray_beat();
        if (read_active == null && !stop) read_active = next_read();
        if (read_active != null && !stop && !r_hold && cycle + 1 >= last_r_beat + r_beat_gap &&
            (chance(valid_pct) || follow_now)) begin
          rsp.r_valid = 1;
          rsp.r.id = read_active.id;
          rsp.r.data = mem.rd_beat(read_active.addr + 16 * read_active.beat);
          rsp.r.resp = read_active.beat_resp[read_active.beat];
          rsp.r.last = (read_active.beat + 1 == read_active.delivered);
        end
        follow_now = 0;
      end
      if (!(rsp.b_valid && !req.b_ready)) begin
        rsp.b_valid = 0;
        if (b_active == null && !stop) b_active = next_write_rsp();
        if (b_active != null && !stop && chance(valid_pct)) begin
          rsp.b_valid = 1;
          rsp.b.id = b_active.id;
          rsp.b.resp = b_active.resp;
        end
      end
      drive(rsp);
    end
  endtask

  function void add_late(longint unsigned lo, longint unsigned bytes, int extra);
    late_lo.push_back(lo);
    late_hi.push_back(lo + bytes);
    late_extra.push_back(extra);
  endfunction

  function void clear_late();
    late_lo.delete();
    late_hi.delete();
    late_extra.delete();
  endfunction

  // A write burst with this ID has all its beats and is due for its response
  function bit response_due(int id);
    foreach (write_rsp[i]) if (write_rsp[i].id == id && write_rsp[i].ready_at <= cycle) return 1;
    return 0;
  endfunction

  // Forget the logs, so that later checks see only later traffic
  function void clear_logs();
    ar_log_addr.delete();
    ar_log_bytes.delete();
    ar_log_cycle.delete();
    ar_log_id.delete();
    aw_log_addr.delete();
    aw_log_bytes.delete();
    aw_log_cycle.delete();
    aw_log_id.delete();
    b_log_addr.delete();
    b_log_cycle.delete();
    b_log_id.delete();
    b_error_cycle.delete();
    r_error_cycle.delete();
    r_error_addr.delete();
    r_last_addr.delete();
    r_last_cycle.delete();
    r_last_id.delete();
  endfunction

  // True when the held burst is due and no other read data waits to be returned
  function bit holding();
    bit due = 0;
    if (!hold || read_active != null || read_open.size() != 0) return 0;
    foreach (reads[i])
    if (reads[i].addr == hold_addr) due |= reads[i].ready_at <= cycle;
    else if (reads[i].ready_at <= cycle) return 0;
    return due;
  endfunction

  // Erroring read beats that fell in [base, base + bytes)
  function int error_beats(longint unsigned base, longint unsigned bytes);
    int count = 0;
    foreach (r_error_addr[i])
    if (r_error_addr[i] >= base && r_error_addr[i] < base + bytes) count++;
    return count;
  endfunction

  // Cycle of the first read request at or after a cycle that touched a region, or 0
  function longint unsigned first_read(longint unsigned base, longint unsigned bytes,
                                       longint unsigned after = 0);
    foreach (ar_log_addr[i])
    if (ar_log_cycle[i] >= after && ar_log_addr[i] < base + bytes &&
          base < ar_log_addr[i] + ar_log_bytes[i])
      return ar_log_cycle[i];
    return 0;
  endfunction

  // Cycle of the last write response for a burst that started in a region, or 0
  function longint unsigned last_write_response(longint unsigned base, longint unsigned bytes);
    longint unsigned last = 0;
    foreach (b_log_addr[i])
    if (b_log_addr[i] >= base && b_log_addr[i] < base + bytes && b_log_cycle[i] > last)
      last = b_log_cycle[i];
    return last;
  endfunction

  // True when any read request touched [base, base + bytes)
  function bit read_touched(longint unsigned base, longint unsigned bytes);
    foreach (ar_log_addr[i])
    if (ar_log_addr[i] < base + bytes && base < ar_log_addr[i] + ar_log_bytes[i]) return 1;
    return 0;
  endfunction
endclass
