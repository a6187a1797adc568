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

  // Fine sample of eight voxels, written from the rendering rules
  function automatic longint fine_sample(logic [7:0][VOXEL_W-1:0] voxels, longint fx, longint fy,
                                         longint fz);
    longint c[4];
    longint c0, c1;
    for (int pair = 0; pair < 4; pair++) begin
      c[pair] = (longint'(voxels[2*pair]) <<< 8) +
          (((longint'(voxels[2*pair+1]) - longint'(voxels[2*pair])) * fx + 8) >>> 4);
    end
    c0 = c[0] + (((c[1] - c[0]) * fy + 2048) >>> 12);
    c1 = c[2] + (((c[3] - c[2]) * fy + 2048) >>> 12);
    return c0 + (((c1 - c0) * fz + 2048) >>> 12);
  endfunction

  // Gradient of one stencil, written from the rendering rules
  function automatic lane_grad_t model(gr_stencil_t st, job_cfg_t cfg);
    lane_grad_t result;
    longint centre, gx, gy, gw, gz, sx, sy;
    longint g[3];
    longint h[3];
    longint major_abs, minor_a, minor_b, mag;
    int axis;
    centre = longint'({st.centre.value, st.centre.frac});
    gx = (st.x_high.exists ? st.x_high.fine : centre) - (st.x_low.exists ? st.x_low.fine : centre);
    gy = (st.y_high.exists ? st.y_high.fine : centre) - (st.y_low.exists ? st.y_low.fine : centre);
    gw = ((st.w_high.exists ? st.w_high.fine : centre) -
          (st.w_low.exists ? st.w_low.fine : centre)) * (1 << cfg.desc.ss_log2);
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
    foreach (h[k]) h[k] = (magnitude(g[k]) + 128) >>> 8;
    mag = isqrt(h[0] * h[0] + h[1] * h[1] + h[2] * h[2]);
    if (magnitude(g[2]) >= magnitude(g[0]) && magnitude(g[2]) >= magnitude(g[1])) axis = 2;
    else if (magnitude(g[1]) >= magnitude(g[0])) axis = 1;
    else axis = 0;
    major_abs       = magnitude(g[axis]);
    minor_a         = g[(axis+1)%3];
    minor_b         = g[(axis+2)%3];
    result          = '0;
    result.s        = st.centre;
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
