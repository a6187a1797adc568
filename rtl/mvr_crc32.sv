// CRC-32 over 16-byte beats

module mvr_crc32 (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         init_i,
    input  logic         valid_i,
    input  logic [127:0] data_i,
    input  logic [  4:0] bytes_i,
    output logic [ 31:0] crc_o
);

  localparam int unsigned BeatBytes = 16;
  localparam int unsigned BeatW = 8 * BeatBytes;
  localparam int unsigned ZeroCounts = 32;
  localparam logic [31:0] Poly = 32'hEDB8_8320;
  localparam logic [31:0] Seed = 32'hFFFF_FFFF;

  logic [31:0] state;
  logic [31:0] start;
  logic [BeatW-1:0] aligned;
  logic [3:0] lead;
  logic beat_in_q;
  logic init_in_q;
  logic [BeatW-1:0] data_in_q;
  logic [4:0] bytes_in_q;
  logic beat_q;
  logic init_q;
  logic [4:0] bytes_q;
  logic [31:0] data_term_q;

  typedef logic [BeatW-1:0][31:0] beat_matrix_t;
  typedef logic [ZeroCounts-1:0][31:0][31:0] zero_matrix_t;

  // Advance the register by one bit
  function automatic logic [31:0] crc_bit(input logic [31:0] crc, input logic data_bit);
    return (crc >> 1) ^ ((crc[0] ^ data_bit) ? Poly : 32'h0);
  endfunction

  // Build the beat matrix from single data bits run through a whole beat
  function automatic beat_matrix_t beat_columns();
    beat_matrix_t columns;
    logic [31:0] crc;
    for (int unsigned column = 0; column < BeatW; column++) begin
      crc = '0;
      for (int unsigned bit_index = 0; bit_index < BeatW; bit_index++) begin
        crc = crc_bit(crc, bit_index == column);
      end
      columns[column] = crc;
    end
    return columns;
  endfunction

  // Build the zero-byte matrices from single register bits run over n zero bytes
  // The table holds every value of the 5-bit count, so that no read lies past its end. The
  // counts above 16 are refused, and their entries are zero, which costs the least logic.
  function automatic zero_matrix_t zero_columns();
    zero_matrix_t columns;
    logic [31:0] crc;
    for (int unsigned column = 0; column < 32; column++) begin
      crc = 32'(1) << column;
      columns[0][column] = crc;
      for (int unsigned count = 1; count <= BeatBytes; count++) begin
        for (int unsigned bit_index = 0; bit_index < 8; bit_index++) crc = crc_bit(crc, 1'b0);
        columns[count][column] = crc;
      end
      for (int unsigned count = BeatBytes + 1; count < ZeroCounts; count++) begin
        columns[count][column] = '0;
      end
    end
    return columns;
  endfunction

  localparam beat_matrix_t BeatColumns = beat_columns();
  localparam zero_matrix_t ZeroColumns = zero_columns();

  // Multiply by the beat matrix
  function automatic logic [31:0] crc_beat(input logic [BeatW-1:0] beat);
    logic [31:0] crc;
    crc = '0;
    for (int unsigned column = 0; column < BeatW; column++) begin
      if (beat[column]) crc ^= BeatColumns[column];
    end
    return crc;
  endfunction

  // Multiply by the matrix of a number of zero bytes
  function automatic logic [31:0] crc_zeros(input logic [31:0] crc_in, input logic [4:0] count);
    logic [31:0] crc;
    crc = '0;
    for (int unsigned column = 0; column < 32; column++) begin
      if (crc_in[column]) crc ^= ZeroColumns[count][column];
    end
    return crc;
  endfunction

  // Register the beat
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_in_q <= 1'b0;
      init_in_q <= 1'b0;
      beat_q    <= 1'b0;
      init_q    <= 1'b0;
    end else begin
      beat_in_q <= valid_i;
      init_in_q <= init_i;
      beat_q    <= beat_in_q;
      init_q    <= init_in_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      data_in_q  <= data_i;
      bytes_in_q <= bytes_i;
    end
  end

  // Form the data term of a beat
  // The register is linear, so a beat of n bytes adds the register advanced over n zero
  // bytes to the term of the data alone. That term equals a whole beat of 16-n leading
  // zero bytes followed by the data, so one matrix serves every byte count. The shift
  // also drops the bytes past the count.
  assign lead    = 4'(BeatBytes - bytes_in_q);
  assign aligned = data_in_q << {lead, 3'b000};

  always_ff @(posedge clk_i) begin
    if (beat_in_q) begin
      bytes_q     <= bytes_in_q;
      data_term_q <= crc_beat(aligned);
    end
  end

  // Update the register
  assign start = init_q ? Seed : state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) state <= Seed;
    else if (beat_q) state <= crc_zeros(start, bytes_q) ^ data_term_q;
    else if (init_q) state <= Seed;
  end

  assign crc_o = ~state;

`ifndef SYNTHESIS
  // The checks use the reset only to disable themselves
  // verilator lint_off SYNCASYNCNET
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> bytes_i >= 5'd1 && bytes_i <= 5'd16)
  else $error("byte count out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({init_i, valid_i}))
  else $error("unknown control input");
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
