// CRC-32 and write signature

class mvr_ref_crc;
  static bit [31:0] table_[256];
  static bit table_ready = 0;

  static function void build_table();
    bit [31:0] c;
    for (int n = 0; n < 256; n++) begin
      c = n;
      for (int k = 0; k < 8; k++) c = c[0] ? (32'hEDB8_8320 ^ (c >> 1)) : (c >> 1);
      table_[n] = c;
    end
    table_ready = 1;
  endfunction

  // Continue a running CRC, zlib style (start from 0)
  static function bit [31:0] update(bit [31:0] crc, byte unsigned bytes[$]);
    bit [31:0] c;
    if (!table_ready) build_table();
    c = ~crc;
    foreach (bytes[i]) c = table_[(c^bytes[i])&8'hFF] ^ (c >> 8);
    return ~c;
  endfunction

  // CRC of one 16-byte beat prefixed by its line address, as the write signature uses
  static function bit [31:0] beat_signature(longint unsigned addr, bit [127:0] beat);
    byte unsigned bytes[$];
    longint unsigned line = addr >> 4;
    for (int i = 0; i < 5; i++) bytes.push_back(byte'(line >> (8 * i)));
    for (int i = 0; i < 16; i++) bytes.push_back(beat[8*i+:8]);
    return update(0, bytes);
  endfunction
endclass
