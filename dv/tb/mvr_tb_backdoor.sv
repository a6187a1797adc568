// RAM backdoor list for the ECC test

module mvr_tb_backdoor;
  import mvr_tb_pkg::*;

  // Describe one entry of the list, or return 0 past its end
  function automatic bit lookup(int entry, output string name, output int depth,
                                output int width, output int bank);
    case (entry)
      // ------------------------------------------------------------------------------
      // RAM instances to flip, numbered from 0 without gaps. Each entry names the
      // array, its depth in words, its stored word width in bits (data and check
      // bits) and, for a LUT copy, the physical LUT bank (0 or 1) it belongs to, else -1.
      // The same number must appear in flip_entry below. Example:
      //
      //   0: begin
      //     name  = "colour LUT lane 0 bank 0";
      //     depth = 4096;
      //     width = 43;
      //     bank  = 0;
      //   end
      // ------------------------------------------------------------------------------
      0: begin
        name  = "colour LUT lane 0 set 0";
        depth = 4096;
        width = 43;
        bank  = 0;
      end
      1: begin
        name  = "colour LUT lane 3 set 1";
        depth = 4096;
        width = 43;
        bank  = 1;
      end
      default: begin
        name  = "";
        depth = 0;
        width = 0;
        bank  = -1;
        return 0;
      end
    endcase
    return 1;
  endfunction

  task automatic flip_entry(int entry, int addr, int bitpos);
    case (entry)
      // ------------------------------------------------------------------------------
      // One line per entry of the list above. Example:
      //
      //   0: tb_top.u_dut.u_classify.g_lane[0].g_set[0].u_color.flip_bit(addr, bitpos);
      // ------------------------------------------------------------------------------
      0: tb_top.u_dut.u_classify.g_lane[0].g_set[0].u_color.flip_bit(addr, bitpos);
      1: tb_top.u_dut.u_classify.g_lane[3].g_set[1].u_color.flip_bit(addr, bitpos);
      default: $error("backdoor entry %0d is not in the list", entry);
    endcase
  endtask

  class listed_flipper extends mvr_tb_flipper;
    virtual function int count();
      string text;
      int words, bits, lut_bank, entries;
      entries = 0;
      while (lookup(entries, text, words, bits, lut_bank)) entries++;
      return entries;
    endfunction

    virtual function string name(int entry);
      string text;
      int words, bits, lut_bank;
      void'(lookup(entry, text, words, bits, lut_bank));
      return text;
    endfunction

    virtual function int depth(int entry);
      string text;
      int words, bits, lut_bank;
      void'(lookup(entry, text, words, bits, lut_bank));
      return words;
    endfunction

    virtual function int width(int entry);
      string text;
      int words, bits, lut_bank;
      void'(lookup(entry, text, words, bits, lut_bank));
      return bits;
    endfunction

    virtual function int bank(int entry);
      string text;
      int words, bits, lut_bank;
      void'(lookup(entry, text, words, bits, lut_bank));
      return lut_bank;
    endfunction

    virtual task flip(int entry, int addr, int bitpos);
      flip_entry(entry, addr, bitpos);
    endtask
  endclass

  function automatic mvr_tb_flipper handle();
    listed_flipper flipper = new();
    return flipper;
  endfunction
endmodule
