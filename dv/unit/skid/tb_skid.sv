// Skid buffer unit test

module tb_skid;

  localparam int Ops = 6000;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  logic [31:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [31:0] out_data;
  logic [31:0] model[$];
  logic [31:0] next_value;
  logic [31:0] out_data_q;
  logic in_fire;
  logic out_fire;
  int errors;
  int sent;
  int received;
  int streaming;
  int resets;
  longint cycles;

  mvr_skid #(
      .T(logic [31:0])
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    errors     = 0;
    sent       = 0;
    received   = 0;
    streaming  = 0;
    resets     = 0;
    next_value = 0;
    in_valid   = 1'b0;
    out_ready  = 1'b0;
    in_fire    = 1'b0;
    out_fire   = 1'b0;
    rst_n      = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int op = 0; op < Ops; op++) begin
      @(negedge clk);

      // Account for the transfers of the last edge
      // Handshakes are noted before the edge, because ready changes after it.
      if (in_fire) begin
        model.push_back(in_data);
        sent++;
      end
      if (out_fire) begin
        if (model.size() == 0 || out_data_q !== model[0]) begin
          $error("output %h, expected %h", out_data_q, model.size() > 0 ? model[0] : 'x);
          errors++;
        end
        if (model.size() > 0) void'(model.pop_front());
        received++;
      end
      // Empty the model in reset, where the buffer must refuse input and offer nothing
      if (!rst_n) begin
        model.delete();
        if (in_ready !== 1'b0 || out_valid !== 1'b0) begin
          $error("in reset ready %b valid %b", in_ready, out_valid);
          errors++;
        end
        resets++;
      end
      if (model.size() > 2) begin
        $error("%0d entries held, at most 2 fit", model.size());
        errors++;
      end

      // Offer a new word once the last one is taken, and stream in the middle section
      if (op >= 2000 && op < 3000) begin
        if (op > 2004 && !(in_fire && out_fire)) begin
          $error("a bubble while streaming at cycle %0d", op);
          errors++;
        end
        streaming++;
        out_ready = 1'b1;
        if (!in_valid || in_fire) begin
          in_valid = 1'b1;
          in_data  = next_value++;
        end
      end else begin
        out_ready = $urandom_range(99) < 60;
        if (!in_valid || in_fire) begin
          in_valid = $urandom_range(99) < 60;
          in_data  = 'x;
          if (in_valid) in_data = next_value++;
        end
      end

      // Reset in the middle of the traffic, so the next offer meets the first cycle after it
      if (op == 4000) rst_n = 1'b0;
      if (op == 4003) rst_n = 1'b1;
      if (op == 4003 && !in_valid) begin
        in_valid = 1'b1;
        in_data  = next_value++;
      end

      // Note the handshakes that the next edge will take
      #1;
      in_fire    = in_valid && in_ready;
      out_fire   = out_valid && out_ready;
      out_data_q = out_data;
    end
    $display("skid: %0d words sent, %0d received, %0d streaming cycles, %0d cycles in reset", sent,
             received, streaming, resets);
    if (errors != 0) $fatal(1, "%0d failures", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > 10000) $fatal(1, "watchdog: test did not finish in %0d cycles", cycles);
    end
  end

endmodule
