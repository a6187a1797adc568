// RAM backdoor and ECC probes

// Backdoor over a numbered list of RAMs, for tests that scribble over them
virtual class mvr_tb_flipper;
  pure virtual function int count();
  pure virtual function string name(int entry);
  pure virtual function int depth(int entry);
  pure virtual function int width(int entry);
  pure virtual function int bank(int entry);
  pure virtual task flip(int entry, int addr, int bitpos);

  // Tell whether word addr exists, for RAMs whose word numbers leave gaps
  virtual function bit holds(int entry, int addr);
    return 1'b1;
  endfunction
endclass

typedef class mvr_tb_ram_registry;

// Flips still allowed, shared by every RAM armed together
class mvr_tb_flip_budget;
  int left;

  function new(int flips);
    left = flips;
  endfunction
endclass

// One macro or flop array behind a RAM wrapper, as a range of the wrapper's words and
// codeword bits
class mvr_tb_ram_tile;
  string path;
  int row;
  int first_row;
  int rows;
  int first_bit;
  int bits;
  bit flop_array;
  int flips;
  int flips_read;
  int wait_addr = -1;
  int wait_cycles;
endclass

// One RAM wrapper instance, seen through the probe bound into it
class mvr_tb_ram;
  string path;
  array_id_e array_id;
  int depth;
  int width;
  int words;
  int lut_bank = -1;
  int row_size;
  mvr_tb_ram_tile tiles[$];
  mvr_tb_ram_tile tiles_of_row[int][$];
  int rows_read[int];

  // Injection state: mode 0 idle, 1 single-bit, 2 double-bit, 3 count reads only
  // A probe that reads several words a cycle flips only word target when it is not negative.
  int mode;
  int target = -1;
  int reads_seen;
  longint last_event_cycle;
  mvr_tb_flip_budget budget;
  int holdoff;
  int max_gap;
  int waiting;
  int open_tiles;

  // Bits flipped in each word, the cycle of the first write after the flip, and every word
  // ever flipped
  int flipped[int];
  longint written[int];
  int flipped_ever[int];
  bit traced;

  // Cycle of each flip, and the later reads of flipped words before their next write, of
  // which some come in the cycle right after the flip
  longint flip_cycle[int];
  int rereads;
  int next_cycle_rereads;
  int flipped_reads;
  int refills;

  // Events seen at the wrapper's outputs
  int corrected;
  int uncorrected;
  int double_read;
  string faults[$];

  // Requests to the wrapper's backdoor, and the switch of its port watcher
  int flip_rows[$];
  int flip_positions[$];
  event flip_request;
  bit active;
  event wake;

  function void backdoor(int addr, int bitpos);
    flip_rows.push_back(addr);
    flip_positions.push_back(bitpos);
    ->flip_request;
  endfunction

  function void watch(bit on);
    active = on;
    if (on) ->wake;
  endfunction

  function void add_tile(string holder_path, int holder_depth, int holder_width);
    mvr_tb_ram_tile tile = new();
    string rest = holder_path.substr(path.len() + 1, holder_path.len() - 1);
    int row_index = 0, col_index = 0;
    int position;
    tile.path = holder_path;
    position = find(rest, "g_row[");
    if (position >= 0) row_index = rest.substr(position + 6, rest.len() - 1).atoi();
    position = find(rest, "g_col[");
    if (position >= 0) col_index = rest.substr(position + 6, rest.len() - 1).atoi();
    tile.row = row_index;
    tile.first_row = row_index * holder_depth;
    tile.rows = holder_depth;
    if (tile.first_row + tile.rows > depth) tile.rows = depth - tile.first_row;
    tile.flop_array = find(rest, "u_flops") >= 0;
    tile.first_bit = col_index * holder_width;
    tile.bits = holder_width;
    if (tile.first_bit + tile.bits > width) tile.bits = width - tile.first_bit;
    row_size = holder_depth;
    tiles.push_back(tile);
    add_row_tile(row_index, tile);
  endfunction

  // Tell whether a word number names a word, which every number below depth does unless
  // words gives the count
  function bit holds(int addr);
    if (words == 0) return addr >= 0 && addr < depth;
    return tiles_of_row.exists(addr / row_size);
  endfunction

  // File a tile under a row that it holds
  function void add_row_tile(int row_index, mvr_tb_ram_tile tile);
    tiles_of_row[row_index].push_back(tile);
  endfunction

  static function int find(string text, string pattern);
    for (int i = 0; i + pattern.len() <= text.len(); i++)
    if (text.substr(i, i + pattern.len() - 1) == pattern) return i;
    return -1;
  endfunction

  // Path of the instance that a probe is bound into, from the probe's own path
  // The path is cut at the probe's instance name, because simulators differ in whether %m
  // names the unnamed block of an initial.
  static function string bound_into(string probe_path, string probe_name);
    int position = find(probe_path, {".", probe_name});
    if (position <= 0) $fatal(1, "probe path %s does not hold %s", probe_path, probe_name);
    return probe_path.substr(0, position - 1);
  endfunction

  // Words and bits of the codeword that no tile holds
  // A RAM whose word numbers leave gaps gives the words it holds in words, else every number
  // below depth is a word.
  function string gaps();
    longint unsigned covered = 0;
    longint unsigned expected = longint'(words != 0 ? words : depth) * width;
    foreach (tiles[i]) if (tiles[i].rows > 0 && tiles[i].bits > 0) covered += tiles[i].rows * tiles[i].bits;
    if (tiles.size() == 0) return "no macro or flop array found behind it";
    if (covered != expected) return $sformatf("tiles hold %0d of %0d bits", covered, expected);
    return "";
  endfunction

  function void arm(int flip_mode, mvr_tb_flip_budget shared, int start_delay, int gap);
    mode = flip_mode;
    budget = shared;
    holdoff = start_delay;
    max_gap = gap;
    rows_read.delete();
    corrected = 0;
    uncorrected = 0;
    double_read = 0;
    rereads = 0;
    next_cycle_rereads = 0;
    flipped_reads = 0;
    refills = 0;
    foreach (tiles[i]) begin
      tiles[i].flips = 0;
      tiles[i].flips_read = 0;
      tiles[i].wait_addr = -1;
    end
    waiting = 0;
    open_tiles = tiles.size();
    watch(1);
  endfunction

  // Count events without flipping
  function void count_only();
    mode = 0;
    corrected = 0;
    uncorrected = 0;
    double_read = 0;
    watch(1);
  endfunction

  // Flip one or two bits of a word through the backdoor now, as if the word had decayed
  function void plant(int addr, int bit_count);
    int first = $urandom_range(width - 1, 0);
    backdoor(addr, first);
    if (bit_count == 2) backdoor(addr, (first + 1 + $urandom_range(width - 2, 0)) % width);
    flipped[addr] = bit_count;
    flipped_ever[addr] = bit_count;
    flip_cycle[addr] = mvr_tb_ram_registry::cycle;
    written.delete(addr);
  endfunction

  function void disarm();
    mode = 0;
    watch(flipped.size() != 0);
  endfunction

  function int tiles_read();
    int count = 0;
    foreach (tiles[i]) if (tiles[i].flips_read != 0) count++;
    return count;
  endfunction

  function int flips_made();
    int count = 0;
    foreach (tiles[i]) count += tiles[i].flips;
    return count;
  endfunction

  function int flips_read();
    int count = 0;
    foreach (tiles[i]) count += tiles[i].flips_read;
    return count;
  endfunction

  // Falling edge while armed: flip a word whose read request is on the port, so that the
  // flipped word is read in the cycles that follow
  function void step(bit read, int addr, bit collides);
    mvr_tb_ram_tile choice;
    int row;
    int first, second;

    // Age the flips that wait for their read
    if (waiting != 0)
      foreach (tiles[i])
      if (tiles[i].wait_addr >= 0 && --tiles[i].wait_cycles == 0) begin
        tiles[i].wait_addr = -1;
        waiting--;
      end
    if (!read) return;
    if (mode == 3) begin
      reads_seen++;
      return;
    end
    row = addr / row_size;
    rows_read[row]++;
    if (holdoff > 0) begin
      holdoff--;
      return;
    end
    if (budget.left == 0 || collides || holds_flip(addr)) return;

    // Prefer a tile of this row whose flips were never read
    for (int i = 0; i < tiles_of_row[row].size(); i++) begin
      mvr_tb_ram_tile tile = tiles_of_row[row][i];
      if (tile.wait_addr >= 0) continue;
      if (choice == null || (tile.flips_read == 0 && choice.flips_read != 0)) choice = tile;
    end
    if (choice == null) return;
    if (mode == 1 && choice.flips_read != 0 && open_tiles != 0) return;

    // Flip one bit of the tile, and for a double error one more bit of the codeword
    first = choice.first_bit + $urandom_range(choice.bits - 1, 0);
    backdoor(addr, first);
    flipped[addr] = 1;
    written.delete(addr);
    if (mode == 2) begin
      second = (first + 1 + $urandom_range(width - 2, 0)) % width;
      backdoor(addr, second);
      flipped[addr] = 2;
    end
    flipped_ever[addr] = flipped[addr];
    flip_cycle[addr] = mvr_tb_ram_registry::cycle;
    mvr_tb_ram_registry::recent[array_id].push_back($sformatf("%s word %0d", path, addr));
    if (mvr_tb_ram_registry::recent[array_id].size() > 4)
      void'(mvr_tb_ram_registry::recent[array_id].pop_front());
    if (traced)
      $display("[ecc] %t %s: flip word %0d bits %0d%s", $time, path, addr, first,
               mode == 2 ? $sformatf(" and %0d", second) : "");
    choice.flips++;
    choice.wait_addr = addr;
    choice.wait_cycles = 12;
    waiting++;
    if (budget.left > 0) budget.left--;
    holdoff = $urandom_range(max_gap, 0);
  endfunction

  // A word stays flipped for a few cycles after its write, because a wrapper can still
  // return a read that it took before the write
  function bit holds_flip(int addr);
    if (!flipped.exists(addr)) return 0;
    if (!written.exists(addr) || mvr_tb_ram_registry::cycle - written[addr] <= 6) return 1;
    flipped.delete(addr);
    written.delete(addr);
    return 0;
  endfunction

  // Read of a word after the cycle of its flip and before its next write
  function void on_reread(int addr);
    if (!flipped.exists(addr) || written.exists(addr) || !flip_cycle.exists(addr)) return;
    if (flip_cycle[addr] == mvr_tb_ram_registry::cycle) return;
    rereads++;
    if (mvr_tb_ram_registry::cycle == flip_cycle[addr] + 1) next_cycle_rereads++;
    if (traced) $display("[ecc] %t %s: read flipped word %0d again", $time, path, addr);
  endfunction

  // Each read of a flipped word before its next write, also in the cycle of the flip
  function void on_flipped_read(int addr);
    if (flipped.exists(addr) && !written.exists(addr)) flipped_reads++;
  endfunction

  function void on_write(int addr);
    if (traced) $display("[ecc] %t %s: write word %0d", $time, path, addr);
    if (flipped.exists(addr) && !written.exists(addr)) begin
      written[addr] = mvr_tb_ram_registry::cycle;
      refills++;
    end
  endfunction

  function void on_event(bit is_corrected, int addr);
    if (traced)
      $display("[ecc] %t %s: %s event at word %0d", $time, path,
               is_corrected ? "corrected" : "uncorrectable", addr);
    if (is_corrected) corrected++;
    else uncorrected++;
    last_event_cycle = mvr_tb_ram_registry::cycle;
    if (mvr_tb_ram_registry::log_events) begin
      mvr_tb_ram_registry::event_log_cycle.push_back(mvr_tb_ram_registry::cycle);
      mvr_tb_ram_registry::event_log_array.push_back(array_id);
      mvr_tb_ram_registry::event_log_corrected.push_back(is_corrected);
    end
    if (!mvr_tb_ram_registry::last_cycle_of.exists(array_id) ||
        mvr_tb_ram_registry::last_cycle_of[array_id] != mvr_tb_ram_registry::cycle) begin
      mvr_tb_ram_registry::last_cycle_of[array_id] = mvr_tb_ram_registry::cycle;
      mvr_tb_ram_registry::event_cycles++;
    end
    if (!holds_flip(addr))
      note($sformatf("%s event at word %0d, which holds no flipped bit",
                     is_corrected ? "corrected" : "uncorrectable", addr));
    else if (is_corrected && flipped[addr] != 1)
      note($sformatf("word %0d with %0d flipped bits reported as corrected", addr, flipped[addr]));
    else if (!is_corrected && flipped[addr] == 1)
      note($sformatf("word %0d with one flipped bit reported as uncorrectable", addr));
    else if (!is_corrected && flipped[addr] == 2) double_read++;
    if (waiting != 0)
      foreach (tiles[i])
      if (tiles[i].wait_addr == addr) begin
        if (tiles[i].flips_read == 0) open_tiles--;
        tiles[i].flips_read++;
        tiles[i].wait_addr = -1;
        waiting--;
      end
  endfunction

  function void note(string text);
    if (faults.size() < 20) faults.push_back(text);
  endfunction
endclass

// Every RAM wrapper and every macro or flop array of the elaborated design, filled by the
// probes bound into them at time 0
class mvr_tb_ram_registry;
  static mvr_tb_ram rams[$];
  static string holder_paths[$];
  static int holder_depths[$];
  static int holder_widths[$];
  static string unprotected[$];
  static bit linked;
  static longint cycle;
  static longint last_cycle_of[array_id_e];
  static string recent[array_id_e][$];
  static int event_cycles;

  // Every event with its cycle, while log_events is set
  static bit log_events;
  static longint event_log_cycle[$];
  static array_id_e event_log_array[$];
  static bit event_log_corrected[$];

  static function void clear_event_log();
    event_log_cycle.delete();
    event_log_array.delete();
    event_log_corrected.delete();
  endfunction

  // Cycles that saw more than one event
  static function int crowded_cycles();
    int count = 0;
    for (int i = 1; i < event_log_cycle.size(); i++)
      if (event_log_cycle[i] == event_log_cycle[i-1] &&
          (i == 1 || event_log_cycle[i-1] != event_log_cycle[i-2]))
        count++;
    return count;
  endfunction

  static function void add_holder(string path, int depth, int width);
    holder_paths.push_back(path);
    holder_depths.push_back(depth);
    holder_widths.push_back(width);
  endfunction

  // Give each macro or flop array to the wrapper that holds it
  static function void link();
    if (linked) return;
    linked = 1;
    foreach (holder_paths[h]) begin
      int owner = -1;
      foreach (rams[r]) begin
        string prefix = {rams[r].path, "."};
        if (holder_paths[h].len() > prefix.len() &&
            holder_paths[h].substr(0, prefix.len() - 1) == prefix &&
            (owner < 0 || rams[r].path.len() > rams[owner].path.len()))
          owner = r;
      end
      if (owner < 0) unprotected.push_back(holder_paths[h]);
      else rams[owner].add_tile(holder_paths[h], holder_depths[h], holder_widths[h]);
    end
  endfunction
endclass
