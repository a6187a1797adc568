// Gradient rules for the testbenches

package gr_model_pkg;

  import mvr_pkg::*;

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

  // Gradient of one stencil, written from the rendering rules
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

endpackage
