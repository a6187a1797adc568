// SECDED decoder

module mvr_secded_dec #(
    parameter int unsigned DATA_W  = 32,
    parameter int unsigned CHECK_W = mvr_pkg::secded_check_w(DATA_W),
    parameter int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [ CODE_W-1:0] code_i,
    output logic [ DATA_W-1:0] data_o,
    output logic               corrected_o,
    output logic               uncorrected_o,
    output logic [CHECK_W-1:0] syndrome_o
);

  localparam mvr_pkg::secded_matrix_t Matrix = mvr_pkg::secded_matrix(DATA_W);

  logic [CHECK_W-1:0] syndrome;
  logic [DATA_W-1:0] flip;
  logic single;

  // Recompute check bits against the stored ones
  always_comb begin
    syndrome = code_i[CODE_W-1:DATA_W];
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      if (code_i[bit_index]) syndrome ^= Matrix[bit_index][CHECK_W-1:0];
    end
  end

  // Locate a single data-bit error
  always_comb begin
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      flip[bit_index] = syndrome == Matrix[bit_index][CHECK_W-1:0];
    end
  end

  // Classify the syndrome
  // An odd syndrome that matches no column comes from three or more flips, so it is
  // reported as uncorrectable rather than miscorrected.
  assign single        = ^syndrome && ((|flip) || $onehot(syndrome));

  assign data_o        = code_i[DATA_W-1:0] ^ flip;
  assign corrected_o   = single;
  assign uncorrected_o = (syndrome != '0) && !single;
  assign syndrome_o    = syndrome;

endmodule
