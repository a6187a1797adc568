// Testbench memory image

class mvr_tb_mem;
  // Keep the image in 4 KB pages of 16-byte beats, created on their first write, so that
  // a 256-cube volume fits. A page never written reads as zeros. Pages are plain arrays
  // rather than objects, because creating an object draws from the caller's random
  // stream and would change every test's stimulus. Each beat is held as two 64-bit halves,
  // low half first, because Verilator fails with an internal error on reads of 128-bit
  // elements of these arrays.
  bit [63:0] pages[longint unsigned][512];

  // Error windows answer SLVERR or DECERR. A read errors on the beats that touch its
  // window, or with err_burst set on every beat of a burst that touches it. A write
  // burst that touches a window errors unless the window is for reads only.
  longint unsigned err_lo[$];
  longint unsigned err_hi[$];
  bit [1:0] err_resp[$];
  bit err_burst[$];
  bit err_reads_only[$];

  // Bursts the bus model breaks without an error response (a wrong RLAST), which poison
  // their bricks all the same
  longint unsigned poison_lo[$];
  longint unsigned poison_hi[$];

  longint unsigned alloc_next;

  function new(longint unsigned heap_base = 64'h0020_0000);
    alloc_next = heap_base;
  endfunction

  // Reserve an aligned region and leave a guard gap behind it
  function longint unsigned alloc(longint unsigned bytes, longint unsigned align = 256);
    longint unsigned base;
    base = (alloc_next + align - 1) / align * align;
    alloc_next = base + bytes + 4096;
    return base;
  endfunction

  function longint unsigned bytes_held();
    return 64'(pages.num()) * 4096;
  endfunction

  function bit [127:0] rd_beat(longint unsigned addr);
    int unsigned half = 2 * int'(addr[11:4]);
    if (!pages.exists(addr >> 12)) return '0;
    return {pages[addr>>12][half+1], pages[addr>>12][half]};
  endfunction

  function void put_beat(longint unsigned addr, bit [127:0] beat);
    int unsigned half = 2 * int'(addr[11:4]);
    pages[addr>>12][half] = beat[63:0];
    pages[addr>>12][half+1] = beat[127:64];
  endfunction

  function void wr_beat(longint unsigned addr, bit [127:0] beat, bit [15:0] strb);
    bit [127:0] mask;
    if (strb == '0) return;
    if (strb == '1) begin
      put_beat(addr, beat);
      return;
    end
    for (int i = 0; i < 16; i++) mask[8*i+:8] = {8{strb[i]}};
    put_beat(addr, (rd_beat(addr) & ~mask) | (beat & mask));
  endfunction

  function byte unsigned rd8(longint unsigned addr);
    return 8'(rd_beat(addr) >> (8 * addr[3:0]));
  endfunction

  function void wr8(longint unsigned addr, byte unsigned value);
    wr_beat(addr, 128'(value) << (8 * addr[3:0]), 16'h1 << addr[3:0]);
  endfunction

  // Little-endian value of up to eight bytes
  function longint unsigned rd(longint unsigned addr, int bytes);
    longint unsigned value = 0;
    if (int'(addr[3:0]) + bytes <= 16) begin
      value = 64'(rd_beat(addr) >> (8 * addr[3:0]));
      if (bytes < 8) value &= (64'h1 << (8 * bytes)) - 1;
      return value;
    end
    for (int i = bytes - 1; i >= 0; i--) value = (value << 8) | rd8(addr + i);
    return value;
  endfunction

  function void wr(longint unsigned addr, longint unsigned value, int bytes);
    bit [15:0] strb;
    if (int'(addr[3:0]) + bytes <= 16) begin
      strb = 16'((32'h1 << bytes) - 1) << addr[3:0];
      wr_beat(addr, 128'(value) << (8 * addr[3:0]), strb);
      return;
    end
    for (int i = 0; i < bytes; i++) wr8(addr + i, byte'(value >> (8 * i)));
  endfunction

  function void add_error(longint unsigned lo, longint unsigned bytes, bit [1:0] resp,
                          bit whole_burst = 0, bit reads_only = 0);
    err_lo.push_back(lo);
    err_hi.push_back(lo + bytes);
    err_resp.push_back(resp);
    err_burst.push_back(whole_burst);
    err_reads_only.push_back(reads_only);
  endfunction

  function void clear_errors();
    err_lo.delete();
    err_hi.delete();
    err_resp.delete();
    err_burst.delete();
    err_reads_only.delete();
    poison_lo.delete();
    poison_hi.delete();
  endfunction

  function void add_poison(longint unsigned lo, longint unsigned bytes);
    poison_lo.push_back(lo);
    poison_hi.push_back(lo + bytes);
  endfunction

  // True when a read of [addr, addr + bytes) errs or is broken by the bus model
  function bit poisoned(longint unsigned addr, longint unsigned bytes);
    if (error_for(addr, bytes) != 2'b00) return 1;
    foreach (poison_lo[i]) if (addr < poison_hi[i] && poison_lo[i] < addr + bytes) return 1;
    return 0;
  endfunction

  // Return the error response of any window touching [addr, addr + bytes), or OKAY
  function bit [1:0] error_for(longint unsigned addr, longint unsigned bytes);
    foreach (err_lo[i]) if (addr < err_hi[i] && err_lo[i] < addr + bytes) return err_resp[i];
    return 2'b00;
  endfunction

  // Return the response of a write burst touching [addr, addr + bytes), or OKAY
  function bit [1:0] write_error_for(longint unsigned addr, longint unsigned bytes);
    foreach (err_lo[i])
    if (!err_reads_only[i] && addr < err_hi[i] && err_lo[i] < addr + bytes) return err_resp[i];
    return 2'b00;
  endfunction

  // Return the response of one read beat of the burst [addr, addr + bytes)
  function bit [1:0] beat_error(longint unsigned addr, longint unsigned bytes,
                                longint unsigned beat_addr);
    longint unsigned beat = beat_addr & ~64'hF;
    foreach (err_lo[i]) begin
      if (err_burst[i] && addr < err_hi[i] && err_lo[i] < addr + bytes) return err_resp[i];
      if (!err_burst[i] && beat < err_hi[i] && err_lo[i] < beat + 16) return err_resp[i];
    end
    return 2'b00;
  endfunction

  // Fill a region with a pattern that must never be read as data
  function void fill_junk(longint unsigned addr, longint unsigned bytes, int unsigned seed);
    int unsigned state = seed | 1;
    bit [127:0] beat = '0;
    bit [15:0] strb = '0;

    // Gather each beat before writing it
    for (longint unsigned i = 0; i < bytes; i++) begin
      longint unsigned at = addr + i;
      state = state * 1103515245 + 12345;
      beat[8*at[3:0]+:8] = byte'(state >> 16);
      strb[at[3:0]] = 1'b1;
      if (at[3:0] == 4'hF || i + 1 == bytes) begin
        wr_beat(at, beat, strb);
        strb = '0;
      end
    end
  endfunction
endclass
