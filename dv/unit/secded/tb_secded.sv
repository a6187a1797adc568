// SECDED unit test

module secded_width_check #(
    parameter int unsigned DATA_W = 32
) (
    output logic done_o,
    output int   errors_o
);

  localparam int unsigned CheckW = mvr_pkg::secded_check_w(DATA_W);
  localparam int unsigned CodeW = DATA_W + CheckW;
  localparam int unsigned Words = 4;

  logic [DATA_W-1:0] data;
  logic [CodeW-1:0] code;
  logic [CodeW-1:0] received;
  logic [DATA_W-1:0] decoded;
  logic corrected;
  logic uncorrected;
  logic [CheckW-1:0] syndrome;
  logic [CodeW-1:0] recoded;
  int singles;
  int doubles;
  int triples;

  mvr_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  // Re-encode the decoder output to measure how far it moved the word
  mvr_secded_enc #(
      .DATA_W(DATA_W)
  ) u_recode (
      .data_i(decoded),
      .code_o(recoded)
  );

  mvr_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_i       (received),
      .data_o       (decoded),
      .corrected_o  (corrected),
      .uncorrected_o(uncorrected),
      .syndrome_o   (syndrome)
  );

  function automatic logic [DATA_W-1:0] random_data(input int word);
    logic [DATA_W+31:0] value;
    if (word == 0) return '0;
    if (word == 1) return '1;
    for (int unsigned chunk = 0; chunk < DATA_W; chunk += 32) value[chunk+:32] = $urandom();
    return DATA_W'(value);
  endfunction

  // Check one received word against the expected outcome
  task automatic expect_outcome(input string what, input int errors);
    #1;
    case (errors)
      0: begin
        if (decoded !== data || corrected || uncorrected || syndrome != '0) begin
          $error("width %0d %s: clean word flagged (c=%b u=%b)", DATA_W, what, corrected,
                 uncorrected);
          errors_o++;
        end
      end
      1: begin
        if (decoded !== data || !corrected || uncorrected) begin
          $error("width %0d %s: single flip not corrected (c=%b u=%b)", DATA_W, what, corrected,
                 uncorrected);
          errors_o++;
        end
        singles++;
      end
      3: begin
        // Three flips are never reported clean, and a correction must land on a codeword
        // one flip away from the received word.
        if (!corrected && !uncorrected) begin
          $error("width %0d %s: triple flip reported clean", DATA_W, what);
          errors_o++;
        end
        if (corrected && $countones(recoded ^ received) != 1) begin
          $error("width %0d %s: correction moved the word by %0d bits", DATA_W, what,
                 $countones(recoded ^ received));
          errors_o++;
        end
        triples++;
      end
      default: begin
        if (corrected || !uncorrected) begin
          $error("width %0d %s: double flip not flagged (c=%b u=%b)", DATA_W, what, corrected,
                 uncorrected);
          errors_o++;
        end
        doubles++;
      end
    endcase
  endtask

  initial begin
    done_o   = 1'b0;
    errors_o = 0;
    singles  = 0;
    doubles  = 0;
    triples  = 0;
    for (int word = 0; word < Words; word++) begin
      data = random_data(word);
      #1;
      received = code;
      expect_outcome("no flip", 0);

      // Flip every single bit
      for (int first = 0; first < CodeW; first++) begin
        received = code;
        received[first] ^= 1'b1;
        expect_outcome($sformatf("bit %0d", first), 1);
      end

      // Flip every pair of bits
      for (int first = 0; first < CodeW; first++) begin
        for (int second = first + 1; second < CodeW; second++) begin
          received = code;
          received[first] ^= 1'b1;
          received[second] ^= 1'b1;
          expect_outcome($sformatf("bits %0d and %0d", first, second), 2);
        end
      end

      // Flip random triples
      for (int trial = 0; trial < 2000; trial++) begin
        int first;
        int second;
        int third;
        first = $urandom_range(CodeW - 1);
        do second = $urandom_range(CodeW - 1); while (second == first);
        do third = $urandom_range(CodeW - 1); while (third == first || third == second);
        received = code;
        received[first] ^= 1'b1;
        received[second] ^= 1'b1;
        received[third] ^= 1'b1;
        expect_outcome($sformatf("bits %0d, %0d and %0d", first, second, third), 3);
      end
    end
    $display(
        "secded width %0d (%0d check bits): %0d single, %0d double and %0d triple flips checked",
        DATA_W, CheckW, singles, doubles, triples);
    done_o = 1'b1;
  end

endmodule

module tb_secded;

  localparam int Widths = 10;
  localparam int WidthList[Widths] = '{16, 22, 24, 30, 32, 36, 43, 64, 128, 256};
  localparam int ExpectedCheck[Widths] = '{6, 6, 6, 7, 7, 7, 7, 8, 9, 10};

  logic [Widths-1:0] done;
  int errors[Widths];

  for (genvar index = 0; index < Widths; index++) begin : g_width
    secded_width_check #(
        .DATA_W(WidthList[index])
    ) u_check (
        .done_o  (done[index]),
        .errors_o(errors[index])
    );
  end

  // Check the code sizes against the Hamming bound
  initial begin
    for (int index = 0; index < Widths; index++) begin
      if (mvr_pkg::secded_check_w(WidthList[index]) != ExpectedCheck[index])
        $error(
            "width %0d: %0d check bits, expected %0d",
            WidthList[index],
            mvr_pkg::secded_check_w(
                WidthList[index]
            ),
            ExpectedCheck[index]
        );
    end
  end

  initial begin
    int total;
    wait (&done);
    total = 0;
    foreach (errors[index]) total += errors[index];
    if (total != 0) $fatal(1, "%0d failures", total);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #100_000_000;
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
