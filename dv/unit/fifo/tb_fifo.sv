// FIFO unit test

module fifo_check #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned OPS   = 4000
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic done_o,
    output int   errors_o
);

  typedef struct packed {
    logic [3:0]  tag;
    logic [15:0] value;
  } entry_t;

  localparam int unsigned CountW = $clog2(DEPTH + 1);

  logic push_valid;
  logic push_ready;
  entry_t push_data;
  logic pop_valid;
  logic pop_ready;
  entry_t pop_data;
  logic [CountW-1:0] count;
  entry_t model[$];
  logic push_fire;
  logic pop_fire;
  int pushes;
  int pops;
  int full_cycles;
  int resets;
  bit running;

  // Pushes are refused until the first edge after reset
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running <= 1'b0;
    else running <= 1'b1;
  end

  mvr_fifo #(
      .T    (entry_t),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_ready_o(push_ready),
      .push_data_i (push_data),
      .pop_valid_o (pop_valid),
      .pop_ready_i (pop_ready),
      .pop_data_o  (pop_data),
      .count_o     (count)
  );

  initial begin
    int push_percent;
    int pop_percent;
    done_o      = 1'b0;
    errors_o    = 0;
    pushes      = 0;
    pops        = 0;
    full_cycles = 0;
    resets      = 0;
    push_valid  = 1'b0;
    pop_ready   = 1'b0;
    push_fire   = 1'b0;
    pop_fire    = 1'b0;
    wait (rst_ni);
    for (int op = 0; op < OPS; op++) begin
      @(negedge clk_i);

      // Account for the transfers of the last edge
      // Handshakes are noted before the edge, because ready changes after it.
      if (push_fire) begin
        model.push_back(push_data);
        pushes++;
      end
      if (pop_fire) begin
        void'(model.pop_front());
        pops++;
      end

      // Empty the model in reset, where the FIFO must refuse both sides
      if (!rst_ni) begin
        model.delete();
        if (count != '0 || pop_valid !== 1'b0 || push_ready !== 1'b0) begin
          $error("%m: in reset count %0d valid %b ready %b", count, pop_valid, push_ready);
          errors_o++;
        end
        resets++;
      end

      // Compare the state with the model
      if (rst_ni && (32'(count) != model.size() || pop_valid !== (model.size() > 0) ||
          push_ready !== (model.size() < DEPTH && running))) begin
        $error("%m: count %0d valid %b ready %b, model holds %0d", count, pop_valid, push_ready,
               model.size());
        errors_o++;
      end
      if (model.size() > 0 && pop_data !== model[0]) begin
        $error("%m: head %h, expected %h", pop_data, model[0]);
        errors_o++;
      end
      if (model.size() == DEPTH) full_cycles++;

      // Change the traffic mix every few hundred cycles
      push_percent = (op / 500) % 2 == 0 ? 70 : 30;
      pop_percent  = (op / 500) % 2 == 0 ? 30 : 70;
      push_valid   = $urandom_range(99) < push_percent;
      pop_ready    = $urandom_range(99) < pop_percent;
      push_data    = push_valid ? entry_t'($urandom()) : 'x;

      // Note the handshakes that the next edge will take
      #1;
      push_fire = push_valid && push_ready;
      pop_fire  = pop_valid && pop_ready;
    end
    $display("fifo depth %0d: %0d pushes, %0d pops, full for %0d cycles, %0d cycles in reset",
             DEPTH, pushes, pops, full_cycles, resets);
    done_o = 1'b1;
  end

endmodule

module tb_fifo;

  localparam int Configs = 4;
  localparam int DepthList[Configs] = '{1, 2, 3, 8};

  logic clk;
  logic rst_n;
  logic [Configs-1:0] done;
  int errors[Configs];
  longint cycles;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reset at the start and again in the middle of the traffic
  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (2500) @(posedge clk);
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
  end

  for (genvar index = 0; index < Configs; index++) begin : g_config
    fifo_check #(
        .DEPTH(DepthList[index])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .done_o  (done[index]),
        .errors_o(errors[index])
    );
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
    cycles = 0;
    forever begin
      @(posedge clk);
      cycles++;
      if (cycles > 10000) $fatal(1, "watchdog: test did not finish in %0d cycles", cycles);
    end
  end

endmodule
