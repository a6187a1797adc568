// Shared manager test definitions

package shared_tb_pkg;

  import mvr_pkg::*;

  localparam int unsigned BeatBytes = AXI_DATA_W / 8;
  localparam int unsigned PageBytes = 4096;
  localparam int unsigned RegionPages = 16;

  // Each client owns 64 KiB at its own base
  function automatic axi_addr_t region_base(int client);
    return axi_addr_t'(client + 1) << 20;
  endfunction

  function automatic int region_owner(axi_addr_t addr);
    return int'(addr >> 20) - 1;
  endfunction

  // Contents of a beat never written
  function automatic axi_data_t initial_beat(axi_addr_t addr);
    return {addr, ~addr, addr * 40'd3, 8'hA5};
  endfunction

  // Write data carries the client and its burst number in the top bytes
  function automatic axi_data_t write_beat(int client, int burst_number);
    axi_data_t value;
    value = {$urandom, $urandom, $urandom, $urandom};
    value[127:120] = 8'(client);
    value[119:104] = 16'(burst_number);
    return value;
  endfunction

endpackage
