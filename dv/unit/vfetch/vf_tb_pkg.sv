// Voxel fetch testbench memory contents

package vf_tb_pkg;

  import mvr_pkg::*;

  // Latency modes of the memory model
  typedef enum int {
    MEM_RANDOM,
    MEM_FIXED40
  } mem_mode_e;

  mem_mode_e mem_mode = MEM_RANDOM;

  // Occupancy bitmap image
  axi_addr_t map_base;
  int unsigned map_bytes;
  byte unsigned map_image[int unsigned];

  // Injected error responses: brick address to beat and response code
  int unsigned error_beat[axi_addr_t];
  logic [1:0] error_code[axi_addr_t];
  // Bursts that answer the error on every beat, not only on error_beat
  bit error_all[axi_addr_t];

  // Bitmap lines answered with beats past the one requested, RLAST only on the last
  int unsigned extra_beats[axi_addr_t];

  // Burst that is never answered
  axi_addr_t dropped_addr = '1;

  // Slow memory, when above 0: every address taken at once, bursts answered in order, and
  // one read beat taken every beat_gap cycles
  int unsigned beat_gap = 0;

  // Ports whose read data is held back
  bit hold_data[2] = '{0, 0};

  // Beats sent on the ID of a read address that is not yet accepted, while early_left is
  // above 0, counted by the kind of read
  int unsigned early_left = 0;
  int unsigned early_map_sent = 0;
  int unsigned early_brick_sent[2] = '{0, 0};

  // Voxel memory contents as a hash of the byte address
  function automatic byte unsigned volume_byte(axi_addr_t addr);
    logic [31:0] value;
    value = addr[31:0] * 32'h9E37_79B1;
    value = value ^ (value >> 15) ^ 32'(addr[39:32]);
    value = value * 32'h85EB_CA6B;
    return value[23:16];
  endfunction

  function automatic byte unsigned memory_byte(axi_addr_t addr);
    if (addr >= map_base && addr < map_base + map_bytes) begin
      int unsigned offset;
      offset = int'(addr - map_base);
      return map_image.exists(offset) ? map_image[offset] : 8'h00;
    end
    return volume_byte(addr);
  endfunction

  function automatic bit is_map_addr(axi_addr_t addr);
    return addr >= map_base && addr < map_base + map_bytes + 16;
  endfunction

endpackage
