// LUT sets and their tags

class mvr_ref_lut_set;
  bit valid;
  bit [7:0] tag;
  bit [35:0] color[COLOR_LUT_ENTRIES];
  bit [35:0] gm[GM_LUT_ENTRIES];
  bit [23:0] refl[REFL_LUT_ENTRIES];
  bit poisoned;

  // Entries of a beat that answered an error are stored as poisoned and read as 0
  bit color_poison[COLOR_LUT_ENTRIES];
  bit gm_poison[GM_LUT_ENTRIES];
  bit refl_poison[REFL_LUT_ENTRIES];

  // Copy the tables out of a LUT image, as the DMA does
  function void load(mvr_tb_mem mem, longint unsigned base, bit [7:0] set_id);
    poisoned = mem.error_for(base, LUT_IMAGE_BYTES) != 2'b00;
    for (int i = 0; i < COLOR_LUT_ENTRIES; i++) begin
      longint unsigned addr = base + LUT_COLOR_OFFSET + 8 * i;
      color_poison[i] = mem.error_for(addr, 8) != 2'b00;
      color[i] = color_poison[i] ? '0 : 36'(mem.rd(addr, 8));
    end
    for (int i = 0; i < GM_LUT_ENTRIES; i++) begin
      longint unsigned addr = base + LUT_GM_OFFSET + 8 * i;
      gm_poison[i] = mem.error_for(addr, 8) != 2'b00;
      gm[i] = gm_poison[i] ? '0 : 36'(mem.rd(addr, 8));
    end
    for (int i = 0; i < REFL_LUT_ENTRIES; i++) begin
      longint unsigned addr = base + LUT_REFL_OFFSET + 4 * i;
      longint unsigned word = mem.rd(addr, 4);
      refl_poison[i] = mem.error_for(addr, 4) != 2'b00;
      refl[i] = refl_poison[i] ? '0 : {word[27:16], word[11:0]};
    end
    tag   = set_id;
    valid = !poisoned;
  endfunction
endclass

class mvr_ref_lut_state;
  mvr_ref_lut_set bank[2];
  int active;

  function new();
    bank[0] = new();
    bank[1] = new();
    active  = 0;
  endfunction

  function void reset();
    bank[0].valid = 0;
    bank[1].valid = 0;
    active = 0;
  endfunction

  // Select the set for a job and return 1 when it loads one
  function bit select(mvr_tb_mem mem, bit [7:0] set_id, bit reload, longint unsigned base);
    int inactive = 1 - active;
    if (reload) begin
      if (bank[active].tag == set_id) bank[active].valid = 0;
      if (bank[inactive].tag == set_id) bank[inactive].valid = 0;
    end
    if (!reload && bank[active].valid && bank[active].tag == set_id) return 0;
    if (!reload && bank[inactive].valid && bank[inactive].tag == set_id) begin
      active = inactive;
      return 0;
    end
    bank[inactive].load(mem, base, set_id);
    active = inactive;
    return 1;
  endfunction

  // Clear the valid bit of every bank holding a set, as an uncorrectable error in it does
  function void invalidate(bit [7:0] set_id);
    foreach (bank[i]) if (bank[i].tag == set_id) bank[i].valid = 0;
  endfunction

  function mvr_ref_lut_set current();
    return bank[active];
  endfunction
endclass
