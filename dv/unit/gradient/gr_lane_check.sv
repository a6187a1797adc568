// Gradient lane check

module gr_lane_check (
    input  logic clk,
    output logic done,
    output int   errors
);

  import mvr_pkg::*;
  import gr_model_pkg::*;

  localparam int unsigned Phases = 12;
  localparam int unsigned PerPhase = 600;

  logic rst_n;
  job_cfg_t job_cfg;
  logic in_valid;
  gr_stencil_t stencil;
  logic out_valid;
  lane_grad_t grad;

  lane_grad_t expected[$];
  int sent;
  int received;
  int zero_cases;

  mvr_gr_lane dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .job_cfg_i(job_cfg),
      .valid_i  (in_valid),
      .stencil_i(stencil),
      .valid_o  (out_valid),
      .grad_o   (grad)
  );

  // Fine samples: equal to a shared level, a few fraction steps off it, or extreme
  function automatic fine_t random_value(int flat);
    case ($urandom_range(
        6, 0
    ))
      0: return fine_t'(flat);
      1: return fine_t'(flat) + fine_t'($urandom_range(3, 0));
      2: return '1;
      3: return '0;
      default: return fine_t'($urandom());
    endcase
  endfunction

  function automatic gr_neighbour_t random_neighbour(int flat);
    gr_neighbour_t result;
    result.exists = $urandom_range(5, 0) != 0;
    result.fine   = random_value(flat);
    return result;
  endfunction

  task automatic random_config();
    int r;
    job_cfg = '0;
    job_cfg.desc.ss_log2 = 2'($urandom_range(2, 0));
    job_cfg.desc.gm_shift = 4'($urandom_range(15, 0));
    job_cfg.setup.major = axis_e'($urandom_range(2, 0));
    job_cfg.setup.dir_neg = $urandom_range(1, 0);
    r = $urandom_range(4, 0);
    job_cfg.setup.sx = r == 0 ? '0 : r == 1 ? shear_t'(1 << 24) : r == 2 ? -shear_t'(1 << 24) :
        shear_t'($urandom_range(1 << 25, 0)) - shear_t'(1 << 24);
    r = $urandom_range(4, 0);
    job_cfg.setup.sy = r == 0 ? '0 : r == 1 ? shear_t'(1 << 24) : r == 2 ? -shear_t'(1 << 24) :
        shear_t'($urandom_range(1 << 25, 0)) - shear_t'(1 << 24);
  endtask

  // Compare in order
  always @(posedge clk) begin
    if (rst_n && out_valid) begin
      lane_grad_t item;
      if (expected.size() == 0) begin
        $error("gradient out with none expected");
        errors++;
      end else begin
        item = expected.pop_front();
        if (grad !== item) begin
          $error("sample %0d: gradient %h, expected %h", received, grad, item);
          errors++;
        end
        if (item.qa == 512 && item.qb == 512 && item.face == 4) zero_cases++;
      end
      received++;
      if (errors > 20) $fatal(1, "too many errors");
    end
  end

  initial begin
    done = 1'b0;
    errors = 0;
    sent = 0;
    received = 0;
    zero_cases = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    stencil = '0;
    job_cfg = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    for (int phase = 0; phase < Phases; phase++) begin
      random_config();
      $display("[%0t] phase %0d: major %0d dir_neg %0d SS %0d sx %0d sy %0d gm_shift %0d", $time,
               phase, job_cfg.setup.major, job_cfg.setup.dir_neg, 1 << job_cfg.desc.ss_log2,
               job_cfg.setup.sx, job_cfg.setup.sy, job_cfg.desc.gm_shift);
      for (int index = 0; index < PerPhase; index++) begin
        int flat;
        @(negedge clk);
        in_valid = $urandom_range(3, 0) != 0;
        if (in_valid) begin
          flat = $urandom();
          {stencil.centre.value, stencil.centre.frac} = random_value(flat);
          stencil.centre.exists = $urandom_range(1, 0);
          stencil.centre.skipped = $urandom_range(1, 0);
          stencil.centre.poisoned = $urandom_range(1, 0);
          stencil.x_low = random_neighbour(flat);
          stencil.x_high = random_neighbour(flat);
          stencil.y_low = random_neighbour(flat);
          stencil.y_high = random_neighbour(flat);
          stencil.w_low = random_neighbour(flat);
          stencil.w_high = random_neighbour(flat);
          expected.push_back(model(stencil, job_cfg));
          sent++;
        end
      end
      @(negedge clk);
      in_valid = 1'b0;
      wait (received == sent);
      $display("[%0t] phase %0d done, %0d samples checked", $time, phase, received);
    end
    $display("[%0t] %0d all-zero gradients seen", $time, zero_cases);
    if (zero_cases == 0) begin
      $error("no all-zero gradient was exercised");
      errors++;
    end
    $display("[%0t] lane check finished with %0d errors", $time, errors);
    done = 1'b1;
  end

endmodule
