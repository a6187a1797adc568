// Interpolation unit test

module tb_interp;

  import mvr_pkg::*;

  localparam cfg_t CFG = CFG_DEFAULT;
  localparam int unsigned LANES = CFG.npipe + 2;
  localparam int unsigned Bundles = 3000;
  localparam int unsigned WatchdogCycles = 20000;

  typedef struct {
    lane_meta_t   meta;
    lane_sample_t lanes[LANES];
  } expected_t;

  logic clk;
  logic rst_n;
  logic in_valid;
  lane_meta_t in_meta;
  sample_weights_t in_weights;
  sample_cell_t in_lane[LANES];
  logic out_valid;
  lane_meta_t out_meta;
  lane_sample_t out_lane[LANES];

  expected_t expected[$];
  int sent;
  int received;
  int errors;

  mvr_interp #(
      .CFG(CFG)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_valid_i  (in_valid),
      .in_meta_i   (in_meta),
      .in_weights_i(in_weights),
      .in_lane_i   (in_lane),
      .out_valid_o (out_valid),
      .out_meta_o  (out_meta),
      .out_lane_o  (out_lane)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // Rounded lerps as the rendering rules give them, voxels to Q16.8 and Q16.8 to Q16.8
  function automatic longint first(longint a, longint b, longint f);
    return (a <<< 8) + (((b - a) * f + 8) >>> 4);
  endfunction

  function automatic longint lerp(longint a, longint b, longint f);
    return a + (((b - a) * f + 2048) >>> 12);
  endfunction

  function automatic int corner_value();
    case ($urandom_range(
        3, 0
    ))
      0: return 0;
      1: return 16'hFFFF;
      default: return $urandom_range(16'hFFFF, 0);
    endcase
  endfunction

  function automatic int weight_value();
    case ($urandom_range(
        3, 0
    ))
      0: return 0;
      1: return 4095;
      default: return $urandom_range(4095, 0);
    endcase
  endfunction

  // Drive random bundles and record what must come out
  task automatic drive_bundle();
    expected_t item;
    in_meta = lane_meta_t'({
      $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()
    });
    in_weights.fx = weight_t'(weight_value());
    in_weights.fy = weight_t'(weight_value());
    in_weights.fz = weight_t'(weight_value());
    item.meta = in_meta;
    for (int lane = 0; lane < LANES; lane++) begin
      longint c[8];
      longint cy[4];
      longint cz[2];
      longint fine;
      for (int index = 0; index < 8; index++) begin
        c[index] = corner_value();
        in_lane[lane].voxels[index] = 16'(c[index]);
      end
      in_lane[lane].owned    = $urandom_range(1, 0);
      in_lane[lane].exists   = $urandom_range(1, 0);
      in_lane[lane].skipped  = $urandom_range(1, 0);
      in_lane[lane].poisoned = $urandom_range(1, 0);
      for (int pair = 0; pair < 4; pair++)
      cy[pair] = first(c[2*pair], c[2*pair+1], longint'(in_weights.fx));
      for (int z = 0; z < 2; z++) cz[z] = lerp(cy[2*z], cy[2*z+1], longint'(in_weights.fy));
      fine                      = lerp(cz[0], cz[1], longint'(in_weights.fz));
      item.lanes[lane].value    = sample_t'(fine >>> SAMPLE_FRAC);
      item.lanes[lane].frac     = SAMPLE_FRAC'(fine);
      item.lanes[lane].owned    = in_lane[lane].owned;
      item.lanes[lane].exists   = in_lane[lane].exists;
      item.lanes[lane].skipped  = in_lane[lane].skipped;
      item.lanes[lane].poisoned = in_lane[lane].poisoned;
    end
    expected.push_back(item);
  endtask

  // Compare bundles in order
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      expected_t item;
      if (expected.size() == 0) begin
        $error("bundle out with none expected");
        errors++;
      end else begin
        item = expected.pop_front();
        if (out_meta != item.meta) begin
          $error("bundle %0d: metadata differs", received);
          errors++;
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (out_lane[lane] != item.lanes[lane]) begin
            $error("bundle %0d lane %0d: %h, expected %h", received, lane, out_lane[lane],
                   item.lanes[lane]);
            errors++;
          end
        end
      end
      received++;
      if (received % 1000 == 0) $display("[%0t] %0d bundles checked", $time, received);
    end
  end

  initial begin
    errors = 0;
    sent = 0;
    received = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_meta = '0;
    in_weights = '0;
    foreach (in_lane[lane]) in_lane[lane] = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    while (sent < Bundles) begin
      @(negedge clk);
      in_valid = $urandom_range(3, 0) != 0;
      if (in_valid) begin
        drive_bundle();
        sent++;
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    wait (received == Bundles);
    repeat (20) @(posedge clk);
    if (expected.size() != 0 || received != Bundles) begin
      $error("%0d bundles sent, %0d received", sent, received);
      errors++;
    end
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(WatchdogCycles * 10);
    $fatal(1, "watchdog: not finished after %0d cycles", WatchdogCycles);
  end

endmodule
