// RAM probes bound into the design

// Probe bound into every RAM wrapper, which registers it. A class declared inside a bound
// module made every top-level test about three times slower, so the probe keeps its state
// in a package class and has no ports and no process of its own.
module mvr_tb_ram_probe #(
    parameter int unsigned DEPTH = 1,
    parameter int unsigned DATA_W = 1,
    parameter mvr_pkg::array_id_e ARRAY_ID = mvr_pkg::ARR_COLOR_LUT
);
  mvr_tb_pkg::mvr_tb_ram ram = new();

  // Register the wrapper under its own path
  initial begin
    int position;
    ram.path = mvr_tb_pkg::mvr_tb_ram::bound_into($sformatf("%m"), "u_tb_probe");
    ram.array_id = ARRAY_ID;
    ram.depth = DEPTH;
    ram.width = DATA_W + mvr_pkg::secded_check_w(DATA_W);
    position = mvr_tb_pkg::mvr_tb_ram::find(ram.path, "g_set[");
    if (ARRAY_ID inside {mvr_pkg::ARR_COLOR_LUT, mvr_pkg::ARR_GM_LUT, mvr_pkg::ARR_REFL_LUT} &&
        position >= 0)
      ram.lut_bank = ram.path.substr(position + 6, ram.path.len() - 1).atoi();
    mvr_tb_pkg::mvr_tb_ram_registry::rams.push_back(ram);
  end
endmodule

// Probe bound into every macro model core and flop array, to find the arrays of the design
module mvr_tb_ram_holder #(
    parameter int unsigned DEPTH = 1,
    parameter int unsigned WIDTH = 1
);
  initial begin
    mvr_tb_pkg::mvr_tb_ram_registry::add_holder(
        mvr_tb_pkg::mvr_tb_ram::bound_into($sformatf("%m"), "u_tb_holder"), DEPTH, WIDTH);
  end
endmodule

// Flip through the wrapper's own backdoor task, and watch its ports while the ECC test
// arms it. Both reach the wrapper by upward names, so each wrapper kind has a module of
// its own, because Verilator resolves upward names in every generate branch, taken or not.
module mvr_tb_ram_watch_sp;
  mvr_tb_pkg::mvr_tb_ram ram;

  initial begin
    #0 ram = mvr_ram_sp.u_tb_probe.ram;
    forever begin
      @(ram.flip_request);
      while (ram.flip_rows.size() != 0)
      mvr_ram_sp.flip_bit(ram.flip_rows.pop_front(), ram.flip_positions.pop_front());
    end
  end

  // Flip ahead of a read request, before the edge that takes it. Then count the events and
  // note the writes that replace flipped words.
  initial begin
    #0;
    forever begin
      @(ram.wake);
      fork
        while (ram.active) begin
          @(negedge mvr_ram_sp.clk_i);
          if (mvr_ram_sp.rst_ni === 1'b1 && ram.mode != 0 &&
              ((mvr_ram_sp.req_i === 1'b1 && mvr_ram_sp.we_i === 1'b0 && ram.budget.left != 0) ||
               ram.waiting != 0))
            ram.step(mvr_ram_sp.req_i === 1'b1 && mvr_ram_sp.we_i === 1'b0, int'(mvr_ram_sp.addr_i),
                     0);
        end
        while (ram.active) begin
          @(posedge mvr_ram_sp.clk_i);
          if (mvr_ram_sp.rst_ni === 1'b1) begin
            if (mvr_ram_sp.ecc_corr_o === 1'b1 || mvr_ram_sp.ecc_uncorr_o === 1'b1)
              ram.on_event(mvr_ram_sp.ecc_corr_o === 1'b1, int'(mvr_ram_sp.ecc_addr_o));
            if (mvr_ram_sp.req_i === 1'b1 && mvr_ram_sp.we_i === 1'b1 && ram.flipped.size() != 0)
              ram.on_write(int'(mvr_ram_sp.addr_i));
          end
        end
      join
    end
  end
endmodule

module mvr_tb_ram_watch_dp;
  mvr_tb_pkg::mvr_tb_ram ram;

  initial begin
    #0 ram = mvr_ram_dp.u_tb_probe.ram;
    forever begin
      @(ram.flip_request);
      while (ram.flip_rows.size() != 0)
      mvr_ram_dp.flip_bit(ram.flip_rows.pop_front(), ram.flip_positions.pop_front());
    end
  end

  initial begin
    #0;
    forever begin
      @(ram.wake);
      fork
        while (ram.active) begin
          @(negedge mvr_ram_dp.clk_i);
          if (mvr_ram_dp.rst_ni === 1'b1 && ram.mode != 0 &&
              ((mvr_ram_dp.re_i === 1'b1 && ram.budget.left != 0) || ram.waiting != 0))
            ram.step(mvr_ram_dp.re_i === 1'b1, int'(mvr_ram_dp.raddr_i),
                     mvr_ram_dp.we_i === 1'b1 && mvr_ram_dp.waddr_i == mvr_ram_dp.raddr_i);
        end
        while (ram.active) begin
          @(posedge mvr_ram_dp.clk_i);
          if (mvr_ram_dp.rst_ni === 1'b1) begin
            if (mvr_ram_dp.ecc_corr_o === 1'b1 || mvr_ram_dp.ecc_uncorr_o === 1'b1)
              ram.on_event(mvr_ram_dp.ecc_corr_o === 1'b1, int'(mvr_ram_dp.ecc_addr_o));
            if (mvr_ram_dp.we_i === 1'b1 && ram.flipped.size() != 0)
              ram.on_write(int'(mvr_ram_dp.waddr_i));
          end
        end
      join
    end
  end
endmodule

// Probe of the bitmap lookup's line buffer, which is a flop array with its own SECDED
// words. It registers the buffer as a RAM of one tile, flips through the lookup's backdoor
// ahead of a brick's reads, and takes one event for each of the brick's nine reads.
module mvr_tb_bmp_watch #(
    parameter int unsigned LINES = 1,
    parameter int unsigned WIDTH = 1
);
  mvr_tb_pkg::mvr_tb_ram ram = new();

  // Register the line buffer under the lookup's path
  initial begin
    ram.path = mvr_tb_pkg::mvr_tb_ram::bound_into($sformatf("%m"), "u_tb_bmp_watch");
    ram.array_id = mvr_pkg::ARR_BITMAP;
    ram.depth = LINES;
    ram.width = WIDTH;
    ram.add_tile({ram.path, ".line_code_q"}, LINES, WIDTH);
    ram.tiles[0].flop_array = 1;
    mvr_tb_pkg::mvr_tb_ram_registry::rams.push_back(ram);
  end

  initial begin
    #0;
    forever begin
      @(ram.flip_request);
      while (ram.flip_rows.size() != 0)
      mvr_vf_bmp.flip_bit(ram.flip_rows.pop_front(), ram.flip_positions.pop_front());
    end
  end

  // Pick one of the lines that the head brick reads as it leaves
  function automatic int head_line();
    int lines[$];
    for (int neighbour = 0; neighbour < mvr_pkg::NEIGHBOUR_N; neighbour++)
    if (mvr_vf_bmp.queue_out.need[neighbour] === 1'b1)
      lines.push_back(int'(mvr_vf_bmp.queue_out.line[neighbour]));
    if (lines.size() == 0) return -1;
    return lines[$urandom_range(lines.size() - 1, 0)];
  endfunction

  // Tally each line of the leaving brick that holds a flipped word, once per brick
  function automatic void note_rereads();
    bit seen[int];
    for (int neighbour = 0; neighbour < mvr_pkg::NEIGHBOUR_N; neighbour++)
    if (mvr_vf_bmp.queue_out.need[neighbour] === 1'b1 &&
        !seen.exists(int'(mvr_vf_bmp.queue_out.line[neighbour]))) begin
      seen[int'(mvr_vf_bmp.queue_out.line[neighbour])] = 1;
      ram.on_reread(int'(mvr_vf_bmp.queue_out.line[neighbour]));
    end
  endfunction

  // Flip ahead of a leaving brick, before the edge that takes it. Then count the events
  // of each read and note the line fills that replace flipped words.
  initial begin
    #0;
    forever begin
      @(ram.wake);
      fork
        while (ram.active) begin
          bit leaving;
          int line;
          @(negedge mvr_vf_bmp.clk_i);
          leaving = mvr_vf_bmp.rst_ni === 1'b1 && mvr_vf_bmp.out_valid_o === 1'b1 &&
              mvr_vf_bmp.out_ready_i === 1'b1;
          line = leaving ? head_line() : -1;
          if (leaving && ram.flipped.size() != 0) note_rereads();
          if (mvr_vf_bmp.rst_ni === 1'b1 && ram.mode != 0 &&
              ((line >= 0 && ram.budget.left != 0) || ram.waiting != 0))
            ram.step(line >= 0, line, 0);
          if (leaving && ram.flipped.size() != 0)
            for (int neighbour = 0; neighbour < mvr_pkg::NEIGHBOUR_N; neighbour++)
            if (mvr_vf_bmp.queue_out.need[neighbour] === 1'b1)
              ram.on_flipped_read(int'(mvr_vf_bmp.queue_out.line[neighbour]));
        end
        while (ram.active) begin
          @(posedge mvr_vf_bmp.clk_i);
          if (mvr_vf_bmp.rst_ni === 1'b1) begin
            for (int neighbour = 0; neighbour < mvr_pkg::NEIGHBOUR_N; neighbour++)
            if (mvr_vf_bmp.read_corr_q[neighbour] === 1'b1 ||
                mvr_vf_bmp.read_uncorr_q[neighbour] === 1'b1)
              ram.on_event(mvr_vf_bmp.read_corr_q[neighbour] === 1'b1,
                           int'(mvr_vf_bmp.read_line_q[neighbour]));
            if (mvr_vf_bmp.r_first === 1'b1 && ram.flipped.size() != 0)
              ram.on_write(int'(mvr_vf_bmp.r_line));
          end
        end
      join
    end
  end
endmodule

// Probe of the compositor's need map, whose banks are flop arrays with their own SECDED
// words. It registers the map as a RAM numbered as its log index less 1,024 (256 * plane +
// row), with a tile for each bank of one plane and row parity. It flips through the map's
// backdoor ahead of a read and takes one event for each word read.
module mvr_tb_need_map_watch #(
    parameter int unsigned ROWS  = 2,
    parameter int unsigned WIDTH = 1
);
  localparam int PlaneStride = 256;

  mvr_tb_pkg::mvr_tb_ram ram = new();

  // Register the map under its own path
  initial begin
    ram.path = mvr_tb_pkg::mvr_tb_ram::bound_into($sformatf("%m"), "u_tb_map_watch");
    ram.array_id = mvr_pkg::ARR_ACCUM;
    ram.depth = 2 * PlaneStride;
    ram.width = WIDTH;
    ram.words = 2 * ROWS;
    ram.row_size = 1;
    for (int plane = 0; plane < 2; plane++) begin
      for (int parity = 0; parity < 2; parity++) begin
        mvr_tb_pkg::mvr_tb_ram_tile tile = new();
        tile.path = $sformatf("%s.g_plane[%0d].g_parity[%0d].code_q", ram.path, plane, parity);
        tile.row = plane * PlaneStride + parity;
        tile.first_row = tile.row;
        tile.rows = ROWS / 2;
        tile.first_bit = 0;
        tile.bits = WIDTH;
        tile.flop_array = 1;
        ram.tiles.push_back(tile);
        for (int row = parity; row < ROWS; row += 2) ram.add_row_tile(plane * PlaneStride + row, tile);
      end
    end
    mvr_tb_pkg::mvr_tb_ram_registry::rams.push_back(ram);
  end

  initial begin
    #0;
    forever begin
      @(ram.flip_request);
      while (ram.flip_rows.size() != 0)
      mvr_co_needmap.flip_bit(ram.flip_rows.pop_front(), ram.flip_positions.pop_front());
    end
  end

  // Words read in this cycle, each once
  function automatic void words_read(ref int words[$]);
    words.delete();
    for (int port = 0; port < 3; port++)
    if (mvr_co_needmap.read_word(2'(port)) >= 0) words.push_back(mvr_co_needmap.read_word(2'(port)));
  endfunction

  // Words that may be flipped: the target alone when one is set
  function automatic void flip_choices(int words[$], ref int choices[$]);
    choices.delete();
    foreach (words[k]) if (ram.target < 0 || words[k] == ram.target) choices.push_back(words[k]);
  endfunction

  // Flip ahead of a read, before the edge that ends its cycle. Then count the events of each
  // read and note the writes and clears that replace flipped words.
  initial begin
    #0;
    forever begin
      @(ram.wake);
      fork
        while (ram.active) begin
          int words[$];
          int choices[$];
          @(negedge mvr_co_needmap.clk_i);
          if (mvr_co_needmap.rst_ni === 1'b1) words_read(words);
          flip_choices(words, choices);
          if (ram.flipped.size() != 0) foreach (words[k]) ram.on_reread(words[k]);
          if (mvr_co_needmap.rst_ni === 1'b1 && ram.mode != 0 &&
              ((choices.size() != 0 && ram.budget.left != 0) || ram.waiting != 0))
            ram.step(choices.size() != 0,
                     choices.size() != 0 ? choices[$urandom_range(choices.size() - 1, 0)] : 0, 0);
          if (ram.flipped.size() != 0) foreach (words[k]) ram.on_flipped_read(words[k]);
        end
        while (ram.active) begin
          @(posedge mvr_co_needmap.clk_i);
          if (mvr_co_needmap.rst_ni === 1'b1) begin
            for (int port = 0; port < 3; port++)
            if (mvr_co_needmap.read_corrected(2'(port)) || mvr_co_needmap.read_uncorrected(2'(port)))
              ram.on_event(mvr_co_needmap.read_corrected(2'(port)), mvr_co_needmap.read_word(2'(port)));
            foreach (ram.flipped[word])
            if (!ram.written.exists(word) && mvr_co_needmap.word_written(word)) ram.on_write(word);
          end
        end
      join
    end
  end
endmodule

module mvr_tb_backdoor;
  import mvr_tb_pkg::*;

  // Count cycles for the probes
  always @(posedge tb_top.clk) mvr_tb_ram_registry::cycle++;

  bind mvr_ram_sp mvr_tb_ram_watch_sp u_tb_watch ();
  bind mvr_ram_dp mvr_tb_ram_watch_dp u_tb_watch ();

  bind mvr_ram_sp mvr_tb_ram_probe #(
      .DEPTH(DEPTH),
      .DATA_W(DATA_W),
      .ARRAY_ID(ARRAY_ID)
  ) u_tb_probe ();

  bind mvr_ram_dp mvr_tb_ram_probe #(
      .DEPTH(DEPTH),
      .DATA_W(DATA_W),
      .ARRAY_ID(ARRAY_ID)
  ) u_tb_probe ();

  bind mvr_vf_bmp mvr_tb_bmp_watch #(
      .LINES(LINES),
      .WIDTH(CodeW)
  ) u_tb_bmp_watch ();

  bind mvr_co_needmap mvr_tb_need_map_watch #(
      .ROWS (ROWS),
      .WIDTH(CodeW)
  ) u_tb_map_watch ();

  bind mvr_sram_1p_model mvr_tb_ram_holder #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_tb_holder ();
  bind mvr_sram_2p_model mvr_tb_ram_holder #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_tb_holder ();
  bind mvr_ram_flops mvr_tb_ram_holder #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_tb_holder ();

  // Numbered view of the registry for the scribbling tests
  class registry_flipper extends mvr_tb_flipper;
    virtual function int count();
      return mvr_tb_ram_registry::rams.size();
    endfunction

    virtual function string name(int entry);
      return mvr_tb_ram_registry::rams[entry].path;
    endfunction

    virtual function int depth(int entry);
      return mvr_tb_ram_registry::rams[entry].depth;
    endfunction

    virtual function int width(int entry);
      return mvr_tb_ram_registry::rams[entry].width;
    endfunction

    virtual function int bank(int entry);
      return mvr_tb_ram_registry::rams[entry].lut_bank;
    endfunction

    virtual function bit holds(int entry, int addr);
      return mvr_tb_ram_registry::rams[entry].holds(addr);
    endfunction

    virtual task flip(int entry, int addr, int bitpos);
      mvr_tb_ram_registry::rams[entry].backdoor(addr, bitpos);
    endtask
  endclass

  function automatic mvr_tb_flipper handle();
    registry_flipper flipper = new();
    return flipper;
  endfunction
endmodule
