// Reference bricks and plane constants for the slice-buffer streams

  // Poisoned-brick event of a block, by its place in the walk
  typedef struct {
    int            walk;
    int            strip;
    int            layer;
    block_poison_t poison;
  } block_event_t;

  block_event_t expected_events[$];
  int walk_of_block[longint];
  int event_next;
  int event_last_walk;
  int events_seen;
  int events_late;
  int events_next_layer;
  int events_after_layer;
  int empty_events_lost;
  int unneeded_events_lost;
  int slot_layer_max;
  bit needed_bricks[longint];

  function automatic longint block_key(int s, int layer, int brow);
    return (longint'(s) * 4096 + layer) * 4096 + brow;
  endfunction

  // Subvolume of the block commands, whole volume unless a job draws a box
  task automatic whole_subvolume();
    sub_org  = '{0, 0, 0};
    sub_size = '{px, py, pz};
  endtask

  // Random box of at least half the cells from its origin on every axis
  // The box draws from its own seed, so the job's other random values stay as they were.
  task automatic random_subvolume();
    int dims[3];
    dims = '{px, py, pz};
    for (int axis = 0; axis < 3; axis++) begin
      sub_org[axis]  = $dist_uniform(box_seed, 0, dims[axis] / 2);
      sub_size[axis] = $dist_uniform(box_seed, (dims[axis] - sub_org[axis] + 1) / 2,
                                     dims[axis] - sub_org[axis]);
    end
  endtask

  // A cell index of -1 counts in the box that starts at 0
  function automatic bit cell_owned(longint ix, longint iy, int iw);
    longint position[3];
    position = '{ix, iy, iw};
    for (int axis = 0; axis < 3; axis++) begin
      if (position[axis] < (sub_org[axis] == 0 ? -1 : sub_org[axis])) return 1'b0;
      if (position[axis] > sub_org[axis] + sub_size[axis] - 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  // A tiled strip issues the cells up to two rows past its subvolume
  function automatic bit row_issued(longint v, int m);
    longint iy;
    if (!partial_on) return 1'b1;
    iy = floor_div(v * One + shear_y(m), One);
    return iy >= (sub_org[1] == 0 ? -1 : sub_org[1]) - 2 && iy <= sub_org[1] + sub_size[1] + 1;
  endfunction

  // Index of a permuted brick in the object brick grid
  function automatic int object_brick(int bx, int by, int bz);
    int obx, oby, obz;
    case (major)
      0: begin
        obx = bz;
        oby = bx;
        obz = by;
      end
      1: begin
        obx = by;
        oby = bz;
        obz = bx;
      end
      default: begin
        obx = bx;
        oby = by;
        obz = bz;
      end
    endcase
    return obx + obj_bx * (oby + obj_by * obz);
  endfunction

  // Brick of the permuted brick grid as the fetch delivers it
  function automatic fetch_brick_t make_brick(int bx, int by, int bz);
    fetch_brick_t result;
    int obx, oby, obz, b;
    result = '0;
    result.pos.px = brick_idx_t'(bx);
    result.pos.py = brick_idx_t'(by);
    result.pos.pz = brick_idx_t'(bz);
    result.neighbour = NEIGHBOUR_SELF;
    b = object_brick(bx, by, bz);
    obx = b % obj_bx;
    oby = (b / obj_bx) % obj_by;
    obz = b / (obj_bx * obj_by);
    result.skipped = brick_skip[b];
    result.poisoned = brick_poison[b];
    for (int index = 0; index < 64; index++) begin
      int ox, oy, oz;
      ox = 4 * obx + index % 4;
      oy = 4 * oby + (index / 4) % 4;
      oz = 4 * obz + index / 16;
      if (!result.skipped && !result.poisoned && ox < obj_nx && oy < obj_ny && oz < obj_nz)
        result.voxels[index] = 16'(volume[ox+obj_nx*(oy+obj_ny*oz)]);
      else result.voxels[index] = 16'($urandom());
    end
    return result;
  endfunction

  // Bitmap bits of the block's neighbouring rows and layers, sent ahead of its bricks
  task automatic push_neighbours(block_cmd_t cmd);
    int rows, layers;
    rows = (py + 3) / 4;
    layers = (pz + 3) / 4;
    for (int neighbour = 0; neighbour < NEIGHBOUR_N; neighbour++) begin
      int row, layer;
      if (neighbour == int'(NEIGHBOUR_SELF)) continue;
      row = int'(cmd.brow) + neighbour % 3 - 1;
      layer = int'(cmd.bz) + neighbour / 3 - 1;
      if (row < 0 || row >= rows || layer < 0 || layer >= layers) continue;
      for (int bx = cmd.bx_first; bx <= cmd.bx_last; bx++) begin
        fetch_brick_t peek;
        peek = make_brick(bx, row, layer);
        peek.pos.py = cmd.brow;
        peek.pos.pz = cmd.bz;
        peek.peek = 1'b1;
        peek.neighbour = NEIGHBOUR_W'(neighbour);
        peek.poisoned = 1'b0;
        peek.voxels = '0;
        brick_queue.push_back(peek);
      end
    end
  endtask

  // Block, plane and brick streams of the job
  task automatic make_streams();
    int strips, layers, brows, pad, row_first, row_last;
    strips = (bw + W - 1) / W;
    layers = (pz + 3) / 4;
    brows = (py + 3) / 4;
    pad = dir_neg ? 4 * layers - pz : 0;
    // A tiled strip sends its tile's brick rows and one more on each side
    row_first = 0;
    row_last = brows - 1;
    if (partial_on) begin
      row_first = sub_org[1] / 4 > 0 ? sub_org[1] / 4 - 1 : 0;
      row_last = (sub_org[1] + sub_size[1] - 1) / 4 + 1 < brows ?
          (sub_org[1] + sub_size[1] - 1) / 4 + 1 : brows - 1;
    end
    live_pad = pad;
    live_layers = layers;
    live_row_first = row_first;
    live_row_last = row_last;
    samples_expected = 0;
    expected_events.delete();
    walk_of_block.delete();
    event_next = 0;
    event_last_walk = -1;
    slot_layer_max = -1;
    needed_bricks.delete();
    strip_samples.delete();
    strip_expected.delete();
    strip_v_first.delete();
    strip_v_last.delete();
    window_first.delete();
    window_last.delete();
    for (int s = 0; s < strips; s++) begin
      int u_first, u_last;
      block_cmd_t cmd;
      u_first = s * W;
      u_last = (s + 1) * W - 1 < bw - 1 ? (s + 1) * W - 1 : bw - 1;
      strip_expected[s] = 0;
      strip_v_first[s] = partial_on ? $dist_uniform(box_seed, 0, bh - 1) : 0;
      strip_v_last[s] = partial_on ? $dist_uniform(box_seed, strip_v_first[s], bh - 1) : bh - 1;
      strip_live_layer[s] = -1;
      strip_live_row[s] = -1;
      for (int layer = 0; layer < layers; layer++) begin
        int first_step, last_step, pm_first, pm_last;
        longint col_low, col_high;
        first_step = 4 * layer - pad < 0 ? 0 : 4 * layer - pad;
        last_step = 4 * layer - pad + 3 > pz - 1 ? pz - 1 : 4 * layer - pad + 3;
        pm_first = -1;
        pm_last = -1;
        col_low = 64'sh7FFF_FFFF;
        col_high = -64'sh7FFF_FFFF;
        for (int m = 0; m < ss * pz; m++) begin
          if (step_floor(m) >= first_step - 1 && step_floor(m) <= last_step) begin
            longint low, high;
            if (pm_first < 0) pm_first = m;
            pm_last = m;
            low = floor_div(u_first * One + shear_x(m), One) - 1;
            high = floor_div(u_last * One + shear_x(m), One) + 2;
            if (low < col_low) col_low = low;
            if (high > col_high) col_high = high;
          end
        end
        for (int row = row_first; row <= row_last; row++) begin
          int brow;
          brow = sy >= 0 ? row : row_first + row_last - row;
          cmd = '0;
          cmd.strip = STRIP_IDX_W'(s);
          cmd.strip_seq = STRIP_SEQ_W'(strip_seq_next);
          cmd.u_first = bp_coord_t'(u_first);
          cmd.u_last = bp_coord_t'(u_last);
          cmd.layer = brick_idx_t'(layer);
          cmd.bz = brick_idx_t'(dir_neg ? layers - 1 - layer : layer);
          cmd.brow = brick_idx_t'(brow);
          cmd.empty = col_high < 0 || col_low > px - 1;
          cmd.bx_first = brick_idx_t'(clamp(col_low, px - 1) / 4);
          cmd.bx_last = brick_idx_t'(clamp(col_high, px - 1) / 4);
          window_first[s*4096+layer] = cmd.empty ? 1 : int'(cmd.bx_first);
          window_last[s*4096+layer] = cmd.empty ? 0 : int'(cmd.bx_last);
          cmd.m_first = plane_idx_t'(first_step * ss);
          cmd.m_last = plane_idx_t'((last_step + 1) * ss - 1);
          cmd.pm_first = plane_idx_t'(pm_first);
          cmd.pm_last = plane_idx_t'(pm_last);
          cmd.v_first = bp_coord_t'(strip_v_first[s]);
          cmd.v_last = bp_coord_t'(strip_v_last[s]);
          cmd.partial = partial_on;
          cmd.subvol.org_x = dim_t'(sub_org[0]);
          cmd.subvol.org_y = dim_t'(sub_org[1]);
          cmd.subvol.org_z = dim_t'(sub_org[2]);
          cmd.subvol.size_x = dim_t'(sub_size[0]);
          cmd.subvol.size_y = dim_t'(sub_size[1]);
          cmd.subvol.size_z = dim_t'(sub_size[2]);
          cmd.first_layer = layer == 0;
          cmd.last_layer = layer == layers - 1;
          cmd.first_brow = row == row_first;
          cmd.last_brow = row == row_last;
          block_queue.push_back(cmd);
          walk_of_block[block_key(s, layer, brow)] = block_queue.size() - 1;
          if (!cmd.empty && !cmd.first_layer) begin
            block_event_t expected;
            expected.walk = block_queue.size() - 1;
            expected.strip = s;
            expected.layer = layer;
            expected.poison = '0;
            expected.poison.valid = 1'b1;
            expected.poison.bz = cmd.bz;
            expected.poison.by = cmd.brow;
            expected.poison.bx = cmd.bx_first;
            for (int bx = cmd.bx_first; bx <= cmd.bx_last; bx++) begin
              expected.poison.mask[bx-cmd.bx_first] =
                  brick_poison[object_brick(bx, brow, cmd.bz)];
            end
            expected_events.push_back(expected);
          end
          // An empty layer sends its first row only, without planes
          if (cmd.empty) break;
          for (int bx = cmd.bx_first; bx <= cmd.bx_last; bx++) begin
            if (strip_live_layer[s] < 0 && !brick_skip[object_brick(bx, brow, cmd.bz)]) begin
              strip_live_layer[s] = layer;
              strip_live_row[s] = row - row_first;
            end
          end
          for (int m = pm_first; m <= pm_last; m++) plane_queue.push_back(make_plane(m, u_first));
          if (skip_on) push_neighbours(cmd);
          for (int bx = cmd.bx_first; bx <= cmd.bx_last; bx++)
          brick_queue.push_back(make_brick(bx, brow, cmd.bz));
        end
      end
      for (int m = 0; m < ss * pz; m++)
      for (int v = 0; v < bh; v++)
      for (int u = u_first; u <= u_last; u++)
      if (sample_counted(u, v, m)) strip_expected[s]++;
      samples_expected += strip_expected[s];
      if (partial_on && strip_live_layer[s] < 0)
        $display("[%0t] config %0d strip %0d fetches no brick", $time, ID, s);
      else if (partial_on && (strip_live_layer[s] != 0 || strip_live_row[s] > 0))
        $display("[%0t] config %0d strip %0d turns live at layer %0d, brick row %0d", $time, ID,
                 s, strip_live_layer[s], strip_live_row[s]);
      cmd.flush = 1'b1;
      cmd.empty = 1'b1;
      cmd.last_of_strip = 1'b1;
      cmd.last_of_job = s == strips - 1;
      block_queue.push_back(cmd);
      strip_seq_next++;
    end
  endtask

  // Find whether the block that walks beam v of plane m is the strip's first block with a
  // fetched brick or follows it
  // A plane is walked in the layer of its cell's front slice, and a beam in the brick row of
  // its cell row, the last brick row in walking order also taking the rows past it.
  function automatic bit block_live(int s, longint v, int m);
    int layer, row;
    longint iy;
    if (!partial_on) return 1'b1;
    if (strip_live_layer[s] < 0) return 1'b0;
    layer = int'(floor_div(step_floor(m) + live_pad + 1, 4));
    if (layer < 0) layer = 0;
    if (layer > live_layers - 1) layer = live_layers - 1;
    iy = floor_div(v * One + shear_y(m), One);
    row = int'(sy >= 0 ? floor_div(iy + 1, 4) : floor_div(iy, 4));
    if (row < live_row_first) row = live_row_first;
    if (row > live_row_last) row = live_row_last;
    row = sy >= 0 ? row - live_row_first : live_row_last - row;
    return layer > strip_live_layer[s] || layer == strip_live_layer[s] && row >= strip_live_row[s];
  endfunction

  function automatic plane_const_t make_plane(int m, int u_first);
    plane_const_t pc;
    longint fx_exact, fy_exact;
    fx_exact = shear_x(m);
    fy_exact = shear_y(m);
    pc = '0;
    pc.m = plane_idx_t'(m);
    pc.ix0 = COORD_W'(floor_div(u_first * One + fx_exact, One));
    pc.iy0 = COORD_W'(floor_div(fy_exact, One));
    pc.iz0 = COORD_W'(step_floor(m));
    pc.fx = weight_t'(fx_exact >>> 16);
    pc.fy = weight_t'(fy_exact >>> 16);
    pc.fz = weight_t'(step_weight(m));
    pc.fx_exact = pos_t'(fx_exact);
    pc.fy_exact = pos_t'(fy_exact);
    return pc;
  endfunction

  // Layer and brick row of the block that walks beam v of plane m, in walk order within the
  // strip's blocks
  function automatic int slot_layer(longint v, int m);
    int layer;
    layer = int'(floor_div(step_floor(m) + live_pad + 1, 4));
    if (layer < 0) layer = 0;
    if (layer > live_layers - 1) layer = live_layers - 1;
    return layer;
  endfunction

  function automatic int slot_walk(int s, longint v, int m);
    int row;
    longint iy;
    iy = floor_div(v * One + shear_y(m), One);
    row = int'(sy >= 0 ? floor_div(iy + 1, 4) : floor_div(iy, 4));
    if (row < live_row_first) row = live_row_first;
    if (row > live_row_last) row = live_row_last;
    if (!walk_of_block.exists(block_key(s, slot_layer(v, m), row))) return -1;
    return walk_of_block[block_key(s, slot_layer(v, m), row)];
  endfunction

  // Check the poisoned-brick event of a slot against the blocks of the walk
  // An event comes with its block's last slot or on a report slot, never with a slot of
  // another block nor after a slot of a later layer, and a block without a poisoned brick
  // may send none. Past the slice buffer a report slot can also stand for a dropped group.
  task automatic check_event(int s, bit group, int walk, int layer, block_poison_t got);
    int layer_before;
    layer_before = slot_layer_max;
    if (group && layer > slot_layer_max) slot_layer_max = layer;
    if (group && walk <= event_last_walk) begin
      $error("slot of walk block %0d after the event of block %0d", walk, event_last_walk);
      errors++;
    end
    if (!got.valid) return;
    events_seen++;
    while (event_next < expected_events.size() && expected_events[event_next].poison != got &&
           expected_events[event_next].poison.mask == '0) begin
      empty_events_lost++;
      event_next++;
    end
    if (event_next >= expected_events.size() || expected_events[event_next].poison != got ||
        expected_events[event_next].strip != s) begin
      block_poison_t next;
      next = event_next < expected_events.size() ? expected_events[event_next].poison : '0;
      $error("strip %0d: block event %p, expected %p", s, got, next);
      errors++;
      return;
    end
    if (group && expected_events[event_next].walk < walk) events_late++;
    if (layer_before > expected_events[event_next].layer) begin
      $error("event of walk block %0d after a slot of a later layer",
             expected_events[event_next].walk);
      errors++;
      events_after_layer++;
    end else if (group && layer > expected_events[event_next].layer) events_next_layer++;
    if (group && expected_events[event_next].walk != walk) begin
      $error("event of walk block %0d on a slot of block %0d", expected_events[event_next].walk,
             walk);
      errors++;
    end
    event_last_walk = expected_events[event_next].walk;
    event_next++;
  endtask

  // Expect by the strip's end every event with a poisoned brick
  // Those that a centre's next-layer footprint named are told apart in the message.
  task automatic check_strip_events(int s);
    while (event_next < expected_events.size() && expected_events[event_next].strip == s) begin
      block_poison_t lost;
      bit needed;
      lost = expected_events[event_next].poison;
      needed = 1'b0;
      for (int bit_index = 0; bit_index < WINDOW_BRICKS; bit_index++) begin
        if (lost.mask[bit_index] &&
            needed_bricks.exists((longint'(lost.bx + bit_index) * 4096 + lost.by) * 4096 + lost.bz))
          needed = 1'b1;
      end
      if (lost.mask != '0) begin
        $error("strip %0d ended without the event of walk block %0d, %p%s", s,
               expected_events[event_next].walk, lost, needed ? ", which a centre needs" : "");
        errors++;
        unneeded_events_lost += int'(!needed);
      end else begin
        empty_events_lost++;
      end
      event_next++;
    end
    event_last_walk = -1;
    slot_layer_max = -1;
    needed_bricks.delete();
  endtask

  // Bricks of the next layer that the footprint of the centre's inner lanes reaches, as the
  // ahead field names them and as the footprint finds them
  task automatic ahead_bricks(input ahead_t ahead, input int lane, output bit named[longint]);
    named.delete();
    if (!ahead.z_ahead) return;
    for (int by = ahead.by_lo; by <= ahead.by_hi; by++)
    for (int bx = clamp(ahead.ix + lane, px - 1) / 4; bx <= clamp(ahead.ix + lane + 3, px - 1) / 4;
         bx++) begin
      named[(longint'(bx) * 4096 + by) * 4096 + ahead.bz] = 1'b1;
    end
  endtask

  task automatic next_layer_bricks(input longint ix, input longint iy, input int iw,
                                   output bit found[longint]);
    int pad, layer_high;
    pad = dir_neg ? 4 * ((pz + 3) / 4) - pz : 0;
    layer_high = (clamp(iw + 1, pz - 1) + pad) / 4;
    found.delete();
    for (int c = -1; c <= 2; c++)
    for (int b = -1; b <= 2; b++)
    for (int a = -1; a <= 2; a++) begin
      int fx, fy, fw, zp;
      fx = clamp(ix + a, px - 1);
      fy = clamp(iy + b, py - 1);
      fw = clamp(iw + c, pz - 1);
      zp = dir_neg ? pz - 1 - fw : fw;
      if ((fw + pad) / 4 > layer_high) begin
        found[(longint'(fx / 4) * 4096 + fy / 4) * 4096 + zp / 4] = 1'b1;
      end
    end
  endtask

  // Skip and poison flags of the footprint, x0 - 1 to x0 + 2 on every axis after clamping
  // A poisoned brick has not arrived when the sample issues if it lies in the brick row or
  // layer after the sample's cell, or in the layer before outside that layer's window. It
  // cannot mark the sample. One in the next brick row of the walk alone is reported in
  // poison_row, since the gradient unit takes it from the ahead neighbour, and the others in
  // poison_ahead.
  task automatic footprint(input int strip, input longint ix, input longint iy, input int iw,
                           output logic skipped, output logic poisoned, output bit poison_row,
                           output bit poison_ahead);
    int row_low, row_high, layer_high, pad;
    pad = dir_neg ? 4 * ((pz + 3) / 4) - pz : 0;
    row_low = clamp(iy, py - 1) / 4;
    row_high = clamp(iy + 1, py - 1) / 4;
    layer_high = (clamp(iw + 1, pz - 1) + pad) / 4;
    skipped = 1'b0;
    poisoned = 1'b0;
    poison_row = 1'b0;
    poison_ahead = 1'b0;
    for (int c = -1; c <= 2; c++)
    for (int b = -1; b <= 2; b++)
    for (int a = -1; a <= 2; a++) begin
      int fx, fy, fw, zp, ox, oy, oz, index;
      bit ahead, row_ahead;
      fx = clamp(ix + a, px - 1);
      fy = clamp(iy + b, py - 1);
      fw = clamp(iw + c, pz - 1);
      zp = dir_neg ? pz - 1 - fw : fw;
      to_object(fx, fy, zp, ox, oy, oz);
      index = brick_index(ox, oy, oz);
      ahead = (fw + pad) / 4 > layer_high;
      row_ahead = sy >= 0 ? fy / 4 > row_high : fy / 4 < row_low;
      if ((fw + pad) / 4 < layer_high && (!window_first.exists(strip * 4096 + layer_high - 1) ||
          fx / 4 < window_first[strip*4096+layer_high-1] ||
          fx / 4 > window_last[strip*4096+layer_high-1])) begin
        ahead = 1'b1;
      end
      skipped |= brick_skip[index];
      if (ahead) poison_ahead |= brick_poison[index];
      else if (row_ahead) poison_row |= brick_poison[index];
      else poisoned |= brick_poison[index];
    end
  endtask
