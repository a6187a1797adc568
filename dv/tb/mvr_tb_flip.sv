// RAM backdoor handle

// The RAM instances are a design detail, so the list lives in a module of its own that
// extends this class
virtual class mvr_tb_flipper;
  pure virtual function int count();
  pure virtual function string name(int entry);
  pure virtual function int depth(int entry);
  pure virtual function int width(int entry);
  pure virtual function int bank(int entry);
  pure virtual task flip(int entry, int addr, int bitpos);
endclass
