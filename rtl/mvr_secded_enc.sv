// SECDED encoder

module mvr_secded_enc #(
    parameter int unsigned DATA_W  = 32,
    parameter int unsigned CHECK_W = mvr_pkg::secded_check_w(DATA_W),
    parameter int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data_i,
    output logic [CODE_W-1:0] code_o
);

  localparam mvr_pkg::secded_matrix_t Matrix = mvr_pkg::secded_matrix(DATA_W);

  logic [CHECK_W-1:0] check;

  // Form check bits
  always_comb begin
    check = '0;
    for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
      if (data_i[bit_index]) check ^= Matrix[bit_index][CHECK_W-1:0];
    end
  end

  assign code_o = {check, data_i};

`ifndef SYNTHESIS
  initial begin
    assert (CHECK_W == mvr_pkg::secded_check_w(DATA_W) && CODE_W == DATA_W + CHECK_W)
    else $fatal(1, "CHECK_W and CODE_W must keep their default values");
    assert (DATA_W >= 1 && DATA_W <= mvr_pkg::SECDED_DATA_W_MAX)
    else $fatal(1, "DATA_W out of range");
  end
`endif

endmodule
