// Gradient lane unit test

module tb_gradient;

  import mvr_pkg::*;

  localparam int unsigned Phases = 12;
  localparam int unsigned PerPhase = 600;
  localparam int unsigned WatchdogCycles = 100000;

  logic clk;
  logic rst_n;
  job_cfg_t job_cfg;
  logic in_valid;
  gr_stencil_t stencil;
  logic out_valid;
  lane_grad_t grad;

  lane_grad_t expected[$];
  int sent;
  int received;
  int errors;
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

  initial clk = 1'b0;
  always #5 clk = !clk;

  function automatic longint floor_shift(longint value, int bits);
    return value >>> bits;
  endfunction

  function automatic longint isqrt(longint value);
    longint root;
    root = longint'($floor($sqrt(real'(value))));
    while ((root + 1) * (root + 1) <= value) root++;
    while (root * root > value) root--;
    return root;
  endfunction

  function automatic longint magnitude(longint value);
    return value < 0 ? -value : value;
  endfunction

  // Gradient rules, written from the rendering rules
  function automatic lane_grad_t model(gr_stencil_t st, job_cfg_t cfg);
    lane_grad_t result;
    longint centre, gx, gy, gw, gz, sx, sy;
    longint g[3];
    longint major_abs, minor_a, minor_b, mag;
    int axis;
    centre = st.centre.value;
    gx = (st.x_high.exists ? st.x_high.value : centre) - (st.x_low.exists ? st.x_low.value : centre);
    gy = (st.y_high.exists ? st.y_high.value : centre) - (st.y_low.exists ? st.y_low.value : centre);
    gw = ((st.w_high.exists ? st.w_high.value : centre) -
          (st.w_low.exists ? st.w_low.value : centre)) * (1 << cfg.desc.ss_log2);
    sx = longint'(cfg.setup.sx);
    sy = longint'(cfg.setup.sy);
    gz = gw - floor_shift(sx * gx + (1 << 23), 24) - floor_shift(sy * gy + (1 << 23), 24);
    if (cfg.setup.dir_neg) gz = -gz;
    case (cfg.setup.major)
      AXIS_X: begin
        g[0] = gz;
        g[1] = gx;
        g[2] = gy;
      end
      AXIS_Y: begin
        g[0] = gy;
        g[1] = gz;
        g[2] = gx;
      end
      default: begin
        g[0] = gx;
        g[1] = gy;
        g[2] = gz;
      end
    endcase
    mag = isqrt(g[0] * g[0] + g[1] * g[1] + g[2] * g[2]);
    if (magnitude(g[2]) >= magnitude(g[0]) && magnitude(g[2]) >= magnitude(g[1])) axis = 2;
    else if (magnitude(g[1]) >= magnitude(g[0])) axis = 1;
    else axis = 0;
    major_abs       = magnitude(g[axis]);
    minor_a         = g[(axis+1)%3];
    minor_b         = g[(axis+2)%3];
    result          = '0;
    result.s        = st.centre;
    result.gx       = grad_t'(g[0]);
    result.gy       = grad_t'(g[1]);
    result.gz       = grad_t'(g[2]);
    result.gm_index = 8'((mag >> cfg.desc.gm_shift) > 255 ? 255 : (mag >> cfg.desc.gm_shift));
    result.face     = 3'(2 * axis + (g[axis] < 0 ? 1 : 0));
    if (major_abs == 0) begin
      result.qa = cube_q_t'(512);
      result.qb = cube_q_t'(512);
    end else begin
      result.qa = cube_q_t'((minor_a + major_abs) * 512 / major_abs);
      result.qb = cube_q_t'((minor_b + major_abs) * 512 / major_abs);
    end
    return result;
  endfunction

  function automatic sample_t random_value(int flat);
    case ($urandom_range(
        5, 0
    ))
      0: return sample_t'(flat);
      1: return 16'hFFFF;
      2: return 16'h0000;
      default: return sample_t'($urandom());
    endcase
  endfunction

  function automatic gr_neighbour_t random_neighbour(int flat);
    gr_neighbour_t result;
    result.exists = $urandom_range(5, 0) != 0;
    result.value  = random_value(flat);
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
        if (grad != item) begin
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
          stencil.centre.value = random_value(flat);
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
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #(WatchdogCycles * 10);
    $fatal(1, "watchdog: not finished after %0d cycles", WatchdogCycles);
  end

endmodule
