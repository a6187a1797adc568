// Slice buffer unit test

module tb_slicebuf;

  import mvr_pkg::*;

  localparam int unsigned Configs = 3;
  localparam int unsigned WatchdogCycles = 2000000;

  logic clk;
  logic [Configs-1:0] done;
  int errors[Configs];

  initial clk = 1'b0;
  always #5 clk = !clk;

  sb_harness #(
      .CFG(CFG_DEFAULT),
      .ID (0)
  ) u_default (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  sb_harness #(
      .CFG(CFG_P4_W16),
      .ID (1)
  ) u_p4_w16 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  sb_harness #(
      .CFG(CFG_P16_W64),
      .ID (2)
  ) u_p16_w64 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  // Wait for every configuration
  initial begin
    wait (&done);
    for (int index = 0; index < Configs; index++) begin
      if (errors[index] != 0) $fatal(1, "configuration %0d: %0d errors", index, errors[index]);
    end

    // Expect next-layer bricks and poisoned blocks for both walks, every SS and tiled strips
    // The cases come from the last thirteen jobs, so a run cut short by +jobs cannot meet them.
    if (u_default.job_count < u_default.job_total) begin
      $display("poisoned-block cases not checked: %0d of %0d jobs run", u_default.job_count,
               u_default.job_total);
    end else begin
      int stops[Configs];
      int reports[Configs];
      for (int reverse = 0; reverse < 2; reverse++) begin
        for (int ss_log2 = 0; ss_log2 < 3; ss_log2++) begin
          for (int tiled = 0; tiled < 2; tiled++) begin
            int ahead, poisoned;
            ahead = u_default.ahead_cover[reverse][ss_log2][tiled] +
                u_p4_w16.ahead_cover[reverse][ss_log2][tiled] +
                u_p16_w64.ahead_cover[reverse][ss_log2][tiled];
            poisoned = u_default.event_cover[reverse][ss_log2][tiled] +
                u_p4_w16.event_cover[reverse][ss_log2][tiled] +
                u_p16_w64.event_cover[reverse][ss_log2][tiled];
            $display("%s walk, SS %0d%s: %0d centre lanes naming next-layer bricks, %0d events with a poisoned brick",
                     reverse ? "reverse" : "forward", 1 << ss_log2, tiled ? ", tiled" : "", ahead,
                     poisoned);
            if (ahead == 0 || poisoned == 0) $fatal(1, "case not exercised");
          end
        end
      end

      // Expect two stopped strips in each configuration, each sending report slots after its
      // stop
      stops   = '{u_default.stopped_strips, u_p4_w16.stopped_strips, u_p16_w64.stopped_strips};
      reports = '{u_default.stop_reports, u_p4_w16.stop_reports, u_p16_w64.stop_reports};
      for (int index = 0; index < Configs; index++) begin
        $display("configuration %0d: %0d stopped strips, %0d report slots after their stops",
                 index, stops[index], reports[index]);
        if (stops[index] < 2 || reports[index] < 2 * 3)
          $fatal(1, "stopped strips with reports not exercised");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #(WatchdogCycles * 10);
    $fatal(1, "watchdog: not finished after %0d cycles", WatchdogCycles);
  end

endmodule

// One configuration's DUT, stimulus and checks
module sb_harness #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT,
    parameter int ID = 0
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  import mvr_pkg::*;

  localparam int unsigned NPIPE = CFG.npipe;
  localparam int unsigned W = CFG.strip_w;
  localparam int unsigned LANES = NPIPE + 2;
  localparam longint One = 64'sd1 <<< POS_FRAC;
  localparam longint HalfVoxel = 64'sd1 <<< (POS_FRAC - 1);
  localparam int unsigned PoisonJob = 18;
  localparam int unsigned StopJob = PoisonJob + 12;
  localparam int unsigned Jobs = StopJob + 1;

  // Jobs to run, all unless +jobs=N asks for the first N only
  int unsigned job_count;
  int unsigned job_total = Jobs;

  logic rst_n;
  logic abort;
  bit aborted;

  job_cfg_t job_cfg;
  logic block_valid;
  logic block_ready;
  block_cmd_t block;
  logic plane_valid;
  logic plane_ready;
  plane_const_t plane;
  logic brick_valid;
  logic brick_ready;
  fetch_brick_t brick;
  int acc_rows_free;
  logic [ACC_ROW_W-1:0] rows_ready;
  logic [31:0] scrub_ival;
  logic scrub_extra;
  logic strip_valid;
  logic strip_ready;
  strip_desc_t strip_desc;
  logic strip_stopped;
  logic opaque_strip;
  logic [STRIP_SEQ_W-1:0] opaque_seq;
  int ready_seed;
  logic issue_valid;
  lane_meta_t issue_meta;
  sample_weights_t issue_weights;
  sample_cell_t issue_lane[LANES];
  ecc_event_t staging_ecc;
  ecc_event_t slice_ecc;
  ecc_event_t beam_ecc;

  mvr_slicebuf #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .abort_i        (abort),
      .job_cfg_i      (job_cfg),
      .block_valid_i  (block_valid),
      .block_ready_o  (block_ready),
      .block_i        (block),
      .plane_valid_i  (plane_valid),
      .plane_ready_o  (plane_ready),
      .plane_i        (plane),
      .brick_valid_i  (brick_valid),
      .brick_ready_o  (brick_ready),
      .brick_i        (brick),
      .rows_ready_i   (rows_ready),
      .opaque_strip_i (opaque_strip),
      .opaque_seq_i   (opaque_seq),
      .drop_query_valid_o(),
      .drop_query_refresh_o(),
      .drop_query_v_o    (),
      .drop_query_seq_o  (),
      .drop_query_ready_i(1'b0),
      .drop_rsp_valid_i  (1'b0),
      .drop_rsp_rays_i   ('0),
      .scrub_ival_i   (scrub_ival),
      .scrub_extra_i  (scrub_extra),
      .strip_valid_o  (strip_valid),
      .strip_ready_i  (strip_ready),
      .strip_o        (strip_desc),
      .strip_stopped_o(strip_stopped),
      .issue_valid_o  (issue_valid),
      .issue_meta_o   (issue_meta),
      .issue_weights_o(issue_weights),
      .issue_lane_o   (issue_lane),
      .staging_ecc_o  (staging_ecc),
      .slice_ecc_o    (slice_ecc),
      .beam_ecc_o     (beam_ecc)
  );

  // Job geometry, permuted axes
  int px, py, pz, ss, ss_log2, major, dir_neg;
  longint sx, sy, x0, y0;
  int bw, bh;
  int obj_nx, obj_ny, obj_nz, obj_bx, obj_by, obj_bz;
  int sub_org[3];
  int sub_size[3];
  int box_seed;
  int unsigned volume[];
  bit brick_skip[];
  bit brick_poison[];

  // Stimulus queues
  block_cmd_t block_queue[$];
  plane_const_t plane_queue[$];
  fetch_brick_t brick_queue[$];

  // Checker state
  longint cycle;
  int checked_groups;
  int checked_lanes;
  int foreign_lanes;
  int poison_ahead_lanes;
  int ahead_lanes;
  int ahead_checked;
  int poisoned_events;
  // By walk direction, SS and tiling, for the coverage of the two checks
  int ahead_cover[2][3][2];
  int event_cover[2][3][2];
  int window_first[int];
  int window_last[int];
  bit skip_on;
  int samples_seen;
  int samples_expected;
  int strip_samples[int];
  int strip_expected[int];
  int strips_ended;
  int strips_told;
  bit partial_on;
  int strip_v_first[int];
  int strip_v_last[int];
  int strip_live_layer[int];
  int strip_live_row[int];
  int live_pad;
  int live_layers;
  int live_row_first;
  int live_row_last;
  int dark_kind;
  int dark_groups;
  int strip_seq_first;
  int told_base;
  bit job_ended;
  bit seen[longint];
  longint last_pass_cycle[longint];
  int last_pass_plane[longint];
  int groups_since_scrub;
  int ring_base;
  int strip_seq_next;
  int current_strip;
  bit full_rate;
  bit flipping;
  int corrected_events;
  int flips;
  longint first_group_cycle;
  longint last_group_cycle;
  int job_groups;
  int rows_free_history[RAM_READ_LATENCY+3];
  int rows_free_recent;
  longint group_cycle;
  int group_v;
  int group_m;
  longint carry_cycle;
  int carry_v;
  int carry_m;
  bit carry_start;
  bit carry_parity;
  int late_starts;
  int starved_feed;
  int starved_fill;
  int starved_plane;
  int starved_feed_pending;
  int starved_fill_pending;
  int starved_plane_pending;
  bit grouped;
  bit coupled;
  int feed_planes[$];
  int feed_seek[$];
  int planes_open;
  int feed_gap;

  // Early strip stop, from the issue bundle's groups
  bit stop_on;
  int stop_after[int];
  int strip_groups[int];
  bit strip_stop_seen[int];
  int stopped_strips;
  int stop_reports;
  int report_slots;

  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && (a < 0)) q = q - 1;
    return q;
  endfunction

  function automatic int clamp(longint value, int high);
    if (value < 0) return 0;
    if (value > high) return high;
    return int'(value);
  endfunction

  function automatic longint shear_x(int m);
    return x0 + sx * (2 * m + 1 - ss) * (8 / ss);
  endfunction

  function automatic longint shear_y(int m);
    return y0 + sy * (2 * m + 1 - ss) * (8 / ss);
  endfunction

  function automatic int step_floor(int m);
    return int'(floor_div(2 * m + 1 - ss, 2 * ss));
  endfunction

  function automatic int step_weight(int m);
    longint num;
    num = 2 * m + 1 - ss;
    return int'((num - floor_div(num, 2 * ss) * 2 * ss) * 4096 / (2 * ss));
  endfunction

  function automatic bit sample_exists(longint u, longint v, int m);
    longint x;
    longint y;
    x = u * One + shear_x(m);
    y = v * One + shear_y(m);
    return m >= 0 && m < ss * pz && x >= -HalfVoxel && x < px * One - HalfVoxel &&
        y >= -HalfVoxel && y < py * One - HalfVoxel;
  endfunction

  // Samples the slice buffer issues
  function automatic bit sample_counted(longint u, longint v, int m);
    return sample_exists(u, v, m) && row_issued(v, m);
  endfunction

  // Map permuted voxel coordinates to object ones
  task automatic to_object(input int x, input int y, input int zp, output int ox, output int oy,
                           output int oz);
    case (major)
      0: begin
        ox = zp;
        oy = x;
        oz = y;
      end
      1: begin
        ox = y;
        oy = zp;
        oz = x;
      end
      default: begin
        ox = x;
        oy = y;
        oz = zp;
      end
    endcase
  endtask

  function automatic int brick_index(int ox, int oy, int oz);
    return (ox / 4) + obj_bx * ((oy / 4) + obj_by * (oz / 4));
  endfunction

  // Expected lane_cell of a lane
  task automatic expected_cell(input longint u, input longint v, input int m,
                               output sample_cell_t lane_cell, output bit poison_ahead);
    longint ix, iy;
    int iw;
    bit poison_row;
    lane_cell = '0;
    ix = floor_div(u * One + shear_x(m), One);
    iy = floor_div(v * One + shear_y(m), One);
    iw = step_floor(m);
    lane_cell.exists = sample_exists(u, v, m);
    lane_cell.owned = lane_cell.exists && cell_owned(ix, iy, iw);
    for (int index = 0; index < 8; index++) begin
      int cx, cy, cw, zp, ox, oy, oz, b;
      cx = clamp(ix + index % 2, px - 1);
      cy = clamp(iy + (index / 2) % 2, py - 1);
      cw = clamp(iw + index / 4, pz - 1);
      zp = dir_neg ? pz - 1 - cw : cw;
      to_object(cx, cy, zp, ox, oy, oz);
      b = brick_index(ox, oy, oz);
      lane_cell.voxels[index] = (brick_skip[b] || brick_poison[b]) ? '0 :
          16'(volume[ox+obj_nx*(oy+obj_ny*oz)]);
    end
    footprint(u < 0 ? 0 : int'(u / W), ix, iy, iw, lane_cell.skipped, lane_cell.poisoned,
              poison_row, poison_ahead);
    poison_ahead |= poison_row;
  endtask

  // Random job in permuted axes
  task automatic make_job(input int job);
    int dims[3];
    longint ax0, axl, ay0, ayl;
    int r;
    ss_log2 = $urandom_range(2, 0);
    ss = 1 << ss_log2;
    major = $urandom_range(2, 0);
    dir_neg = $urandom_range(1, 0);
    px = $urandom_range(14, 1);
    py = $urandom_range(14, 1);
    pz = $urandom_range(14, 1);
    if ($urandom_range(3, 0) == 0) px = $urandom_range(2, 1);
    else if ($urandom_range(2, 0) == 0) px = $urandom_range(3 * W / 2, W - 4);
    if ($urandom_range(3, 0) == 0) py = $urandom_range(2, 1);
    r = $urandom_range(5, 0);
    sx = r == 0 ? 0 : r == 1 ? (64'sd1 <<< 24) : r == 2 ? -(64'sd1 <<< 24) :
        longint'($urandom_range(1 << 25, 0)) - (64'sd1 <<< 24);
    r = $urandom_range(5, 0);
    sy = r == 0 ? 0 : r == 1 ? (64'sd1 <<< 24) : r == 2 ? -(64'sd1 <<< 24) :
        longint'($urandom_range(1 << 25, 0)) - (64'sd1 <<< 24);
    if (job == 0) begin
      // Thin volume: one beam and one group per plane
      ss_log2 = 0;
      ss = 1;
      major = 2;
      dir_neg = 0;
      px = 8;
      py = 1;
      pz = 24;
      sx = 0;
      sy = 0;
    end
    if (job == 1) begin
      // Steady state: one full strip, inputs at full rate
      ss_log2 = 0;
      ss = 1;
      major = 2;
      dir_neg = 0;
      px = W;
      py = 16;
      pz = 16;
      sx = 0;
      sy = 0;
    end
    if (job == 3) begin
      // Long enough for the flipped bits to be read back
      px = W + 4;
      py = 12;
      pz = 12;
      ss_log2 = 1;
      ss = 2;
    end
    if (job == 16 || job == 17 || job >= PoisonJob + 6 && (job - PoisonJob) % 3 != 0) begin
      // Oblique steady state, paced as the traverse sends blocks
      // The shear leaves the edge strips outside the volume for whole layers. The tiled jobs
      // with poisoned bricks and SS 2 or 4 take this volume too, for those layers.
      ss_log2 = 0;
      ss = 1;
      major = 2;
      dir_neg = job == 17;
      px = 2 * W;
      py = 16;
      pz = 48;
      sx = job == 16 ? 64'sd16777216 : -64'sd11747597;
      sy = job == 16 ? -64'sd9227468 : 64'sd6710886;
    end
    if (job >= PoisonJob) begin
      // Many poisoned bricks, one job for each walk, SS and tiling
      ss_log2 = (job - PoisonJob) % 3;
      ss = 1 << ss_log2;
      if (py < 6) py = $urandom_range(14, 6);
      if (pz < 6) pz = $urandom_range(14, 6);
      sy = longint'($urandom_range(1 << 24, 0));
      if ((job - PoisonJob) / 3 % 2 != 0) sy = -sy - 1;
    end
    if (job == StopJob) begin
      // Two strips at SS 2 that stop early, every brick from the second layer on poisoned
      ss_log2 = 1;
      ss = 2;
      major = 2;
      dir_neg = 0;
      px = W + 4;
      py = 12;
      pz = 16;
      sx = 0;
      sy = 0;
    end
    full_rate = job == 1 || job == 16 || job == 17;
    coupled = job == 16 || job == 17;
    x0 = 0;
    y0 = 0;
    ax0 = shear_x(0);
    axl = shear_x(ss * pz - 1);
    ay0 = shear_y(0);
    ayl = shear_y(ss * pz - 1);
    x0 = -HalfVoxel - (ax0 > axl ? ax0 : axl);
    y0 = -HalfVoxel - (ay0 > ayl ? ay0 : ayl);
    bw = px + int'(floor_div((axl > ax0 ? axl - ax0 : ax0 - axl) + One - 1, One));
    bh = py + int'(floor_div((ayl > ay0 ? ayl - ay0 : ay0 - ayl) + One - 1, One));

    case (major)
      0: begin
        obj_nx = pz;
        obj_ny = px;
        obj_nz = py;
      end
      1: begin
        obj_nx = py;
        obj_ny = pz;
        obj_nz = px;
      end
      default: begin
        obj_nx = px;
        obj_ny = py;
        obj_nz = pz;
      end
    endcase
    obj_bx = (obj_nx + 3) / 4;
    obj_by = (obj_ny + 3) / 4;
    obj_bz = (obj_nz + 3) / 4;
    volume = new[obj_nx * obj_ny * obj_nz];
    foreach (volume[i]) volume[i] = $urandom_range(16'hFFFF, 0);
    brick_skip   = new[obj_bx * obj_by * obj_bz];
    brick_poison = new[obj_bx * obj_by * obj_bz];
    // Jobs that measure the issue rate run without skipping, as the fetch then sends no
    // neighbouring bitmap bits
    skip_on = !(job == 1 || job == 16 || job == 17) && $urandom_range(3, 0) != 0;
    foreach (brick_skip[i]) begin
      brick_skip[i]   = skip_on && $urandom_range(15, 0) == 0;
      brick_poison[i] = !brick_skip[i] && $urandom_range(job >= PoisonJob ? 3 : 15, 0) == 0;
    end
    if (job == StopJob) begin
      skip_on = 1'b0;
      foreach (brick_skip[i]) begin
        brick_skip[i]   = 1'b0;
        brick_poison[i] = i / (obj_bx * obj_by) >= 1;
      end
    end
    // Job 10 skips every brick of the front layer, so its strips turn live late, and job 14
    // skips every brick, so no strip turns live
    dark_kind = job == 10 ? 1 : job == 14 ? 2 : 0;
    if (dark_kind != 0) begin
      skip_on = 1'b1;
      foreach (brick_skip[i]) begin
        int front;
        case (major)
          0: front = i % obj_bx;
          1: front = (i / obj_bx) % obj_by;
          default: front = i / (obj_bx * obj_by);
        endcase
        if (dir_neg) front = (major == 0 ? obj_bx : major == 1 ? obj_by : obj_bz) - 1 - front;
        brick_skip[i]   = dark_kind == 2 || front == 0;
        brick_poison[i] = 1'b0;
      end
    end

    job_cfg                 = '0;
    job_cfg.desc.ss_log2    = 2'(ss_log2);
    job_cfg.desc.term_skip  = job == StopJob;
    job_cfg.setup.major     = axis_e'(major);
    job_cfg.setup.dir_neg   = dir_neg[0];
    job_cfg.setup.px        = dim_t'(px);
    job_cfg.setup.py        = dim_t'(py);
    job_cfg.setup.pz        = dim_t'(pz);
    job_cfg.setup.sx        = shear_t'(sx);
    job_cfg.setup.sy        = shear_t'(sy);
    job_cfg.setup.x0        = pos_t'(x0);
    job_cfg.setup.y0        = pos_t'(y0);
    job_cfg.setup.bp_width  = bp_coord_t'(bw);
    job_cfg.setup.bp_height = bp_coord_t'(bh);
    job_cfg.setup.dax       = pos_t'(sx * 16 / ss);
    job_cfg.setup.day       = pos_t'(sy * 16 / ss);
    box_seed = (ID * 1000 + job) * 7919 + 12345;
    whole_subvolume();
    if (job % 4 == 2 && job < PoisonJob || job >= PoisonJob + 6 && job < StopJob)
      random_subvolume();
    partial_on = job % 4 == 2 && job >= 6 && job < PoisonJob ||
        job >= PoisonJob + 6 && job < StopJob;
    // Tiles start on a brick row
    if (partial_on) begin
      sub_size[1] += sub_org[1] % 4;
      sub_org[1] -= sub_org[1] % 4;
    end
  endtask

  `include "sb_stream_ref.svh"

  // Pace blocks and planes as the traverse does
  // The traverse offers a block only after the previous block's planes are taken and it has
  // stepped to the block's first plane, and it sends a block's planes only once the block
  // is taken. The seek moves 4 * SS planes a cycle while it is that far behind.
  task automatic make_feed();
    int previous_first;
    int distance;
    feed_planes.delete();
    feed_seek.delete();
    previous_first = 0;
    foreach (block_queue[index]) begin
      block_cmd_t cmd;
      cmd = block_queue[index];
      feed_planes.push_back(
          cmd.empty || cmd.flush ? 0 : int'(cmd.pm_last) - int'(cmd.pm_first) + 1);
      distance = cmd.first_layer ? int'(cmd.pm_first) : int'(cmd.pm_first) - previous_first;
      feed_seek.push_back(distance / (4 * ss) + distance % (4 * ss));
      previous_first = int'(cmd.pm_first);
    end
    planes_open = 0;
    feed_gap = feed_seek.size() > 0 ? feed_seek[0] : 0;
  endtask

  // Drive the streams with random gaps
  always @(posedge clk) begin
    if (rst_n && abort) begin
      block_queue.delete();
      plane_queue.delete();
      brick_queue.delete();
      feed_planes.delete();
      feed_seek.delete();
      planes_open = 0;
      block_valid <= 1'b0;
      plane_valid <= 1'b0;
      brick_valid <= 1'b0;
    end else if (rst_n) begin
      if (block_valid && block_ready) begin
        void'(block_queue.pop_front());
        if (coupled) begin
          planes_open += feed_planes.pop_front();
          void'(feed_seek.pop_front());
          feed_gap = feed_seek.size() > 0 ? 2 + feed_seek[0] : 0;
        end
      end
      if (plane_valid && plane_ready) begin
        void'(plane_queue.pop_front());
        if (coupled) planes_open--;
      end
      if (brick_valid && brick_ready) void'(brick_queue.pop_front());
      if (coupled && planes_open == 0 && !(block_valid && !block_ready) && feed_gap > 0) feed_gap--;
      if (coupled) begin
        block_valid <= block_queue.size() > (block_valid && block_ready ? 1 : 0) &&
            planes_open == 0 && feed_gap == 0;
        plane_valid <= planes_open > (plane_valid && plane_ready ? 1 : 0);
      end else begin
        block_valid <= block_queue.size() > (block_valid && block_ready ? 1 : 0) &&
            (full_rate || $urandom_range(
            3, 0
        ) != 0);
        plane_valid <= plane_queue.size() > (plane_valid && plane_ready ? 1 : 0) &&
            (full_rate || $urandom_range(
            7, 0
        ) != 0);
      end
      brick_valid <= brick_queue.size() > (brick_valid && brick_ready ? 1 : 0) &&
          (full_rate || $urandom_range(
          3, 0
      ) != 0);
      scrub_extra <= !full_rate && $urandom_range(499, 0) == 0;
      strip_ready <= full_rate || $dist_uniform(ready_seed, 0, 3) != 0;
      // Now and then hold the ready count behind the strip base, which leaves no row free
      if (full_rate) acc_rows_free <= 2 * CFG.max_dim;
      else if ($urandom_range(63, 0) == 0) begin
        case ($urandom_range(3, 0))
          0, 1: acc_rows_free <= 2 * CFG.max_dim;
          2: acc_rows_free <= $urandom_range(bh, 0);
          default: acc_rows_free <= -int'($urandom_range(8, 1));
        endcase
      end
    end
  end

  // Count ready rows from the issue stage's own strip base
  assign rows_ready = ACC_ROW_W'(int'(dut.u_issue.strip_base_q) + acc_rows_free);

  always_comb begin
    block = block_queue.size() > 0 ? block_queue[0] : '0;
    plane = plane_queue.size() > 0 ? plane_queue[0] : '0;
    brick = brick_queue.size() > 0 ? brick_queue[0] : '0;
  end

  // Count slots lost to an empty plane queue between the job's groups
  // A slot is charged to the feed while the plane stage waits for a command or a plane, or
  // closes a block without bricks, to the fill while the block at the plane stage is not
  // yet staged, and to the plane stage otherwise.
  always @(posedge clk) begin
    if (rst_n && !abort && coupled && !job_ended) begin
      if (dut.u_issue.issue_group) begin
        if (grouped) begin
          starved_feed += starved_feed_pending;
          starved_fill += starved_fill_pending;
          starved_plane += starved_plane_pending;
        end
        starved_feed_pending = 0;
        starved_fill_pending = 0;
        starved_plane_pending = 0;
        grouped = 1'b1;
      end else if (grouped && !dut.u_issue.scrub_due && !dut.desc_valid) begin
        if (!dut.cmd_valid || !dut.u_plane.in_valid_q || dut.cmd_head.cmd.empty ||
            dut.cmd_head.cmd.flush)
          starved_feed_pending++;
        else if (!dut.u_fill.staged_q[dut.cmd_head.half]) starved_fill_pending++;
        else starved_plane_pending++;
      end
    end
  end

  // Check each strip descriptor against the strip's blocks
  always @(posedge clk) begin
    if (rst_n && !aborted && strip_valid && strip_ready) check_strip();
  end

  task automatic check_strip();
    strip_desc_t expected;
    int s;
    s = strips_told;
    expected = '0;
    expected.strip_seq = STRIP_SEQ_W'(strip_seq_first + s);
    expected.strip = STRIP_IDX_W'(s);
    expected.u_first = bp_coord_t'(s * W);
    expected.u_last = bp_coord_t'((s + 1) * W - 1 < bw - 1 ? (s + 1) * W - 1 : bw - 1);
    expected.v_first = bp_coord_t'(strip_v_first[s]);
    expected.v_last = bp_coord_t'(strip_v_last[s]);
    expected.acc_row_first = ACC_ROW_W'(told_base);
    expected.partial = partial_on;
    expected.live = !partial_on || strip_live_layer[s] >= 0;
    expected.subvol = '{
        org_x: dim_t'(sub_org[0]),
        org_y: dim_t'(sub_org[1]),
        org_z: dim_t'(sub_org[2]),
        size_x: dim_t'(sub_size[0]),
        size_y: dim_t'(sub_size[1]),
        size_z: dim_t'(sub_size[2])
    };
    // The output may still hold earlier strips' last slots, but never one of this strip
    if (strip_desc != expected || strips_ended > s) begin
      $error("strip descriptor %h after %0d strip ends, expected %h", strip_desc, strips_ended,
             expected);
      errors++;
    end
    told_base = (told_base + strip_v_last[s] - strip_v_first[s] + 1) % (2 * CFG.max_dim);
    strips_told++;
  endtask

  // Check the issue bundle against the model
  // The issue stage decides RAM_READ_LATENCY + 2 cycles before its bundle leaves, so the
  // free row count is compared with the largest of the last few.
  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int age = $size(rows_free_history) - 1; age > 0; age--) begin
      rows_free_history[age] = rows_free_history[age-1];
    end
    rows_free_history[0] = acc_rows_free < 0 ? 0 : acc_rows_free;
    rows_free_recent = 0;
    foreach (rows_free_history[age])
    if (rows_free_history[age] > rows_free_recent) rows_free_recent = rows_free_history[age];
    if (rst_n && issue_valid && !aborted) begin
      case (issue_meta.kind)
        TOK_GROUP: begin
          check_group();
          stop_strip();
        end
        TOK_SCRUB: begin
          groups_since_scrub = 0;
          check_event(current_strip, 1'b0, 0, 0, issue_meta.block_poison);
        end
        TOK_REPORT: begin
          // A report slot carries a poisoned brick, or it would not have been sent
          if (!issue_meta.block_poison.valid || issue_meta.block_poison.mask == '0) begin
            $error("strip %0d: report slot without a poisoned brick, %p", current_strip,
                   issue_meta.block_poison);
            errors++;
          end
          for (int lane = 0; lane < LANES; lane++) begin
            if (issue_lane[lane] != '0) begin
              $error("strip %0d: report slot with lane %0d set", current_strip, lane);
              errors++;
            end
          end
          report_slots++;
          if (stop_on && opaque_strip) stop_reports++;
          check_event(current_strip, 1'b0, 0, 0, issue_meta.block_poison);
        end
        TOK_STRIP_END: begin
          check_event(current_strip, 1'b0, 0, 0, issue_meta.block_poison);
          check_strip_events(current_strip);
          if (strips_told < current_strip + 1) begin
            $error("strip %0d ended before its descriptor", current_strip);
            errors++;
          end
          // A stopped strip issues none of the groups left when it stops
          if (stop_on && opaque_strip) begin
            samples_expected -= strip_expected[current_strip] - strip_samples[current_strip];
            strip_expected[current_strip] = strip_samples[current_strip];
            opaque_strip <= 1'b0;
          end
          if (strip_samples[current_strip] != strip_expected[current_strip]) begin
            $error("strip %0d ended after %0d of %0d samples", current_strip,
                   strip_samples[current_strip], strip_expected[current_strip]);
            errors++;
          end
          $display("[%0t] config %0d strip %0d done, %0d samples", $time, ID, current_strip,
                   strip_samples[current_strip]);
          ring_base = (ring_base + strip_v_last[current_strip] - strip_v_first[current_strip] + 1) %
              (2 * CFG.max_dim);
          strips_ended++;
          current_strip++;
        end
        default: begin
          check_event(current_strip, 1'b0, 0, 0, issue_meta.block_poison);
          job_ended = 1'b1;
        end
      endcase
      if (issue_meta.block_poison.valid && issue_meta.block_poison.mask != '0) begin
        poisoned_events++;
        event_cover[sy<0][ss_log2][partial_on]++;
      end
    end
    if (rst_n && strip_stopped) stopped_strips++;
    if (rst_n && (staging_ecc.uncorrected || slice_ecc.uncorrected || beam_ecc.uncorrected)) begin
      $error("uncorrectable ECC event");
      errors++;
    end
    if (rst_n && (staging_ecc.corrected || slice_ecc.corrected || beam_ecc.corrected)) begin
      corrected_events++;
      if (!flipping) begin
        $error("corrected ECC event without a flipped bit");
        errors++;
      end
    end
  end

  // Stop the strip once it has issued its chosen number of groups
  // The stop holds until the strip's end token leaves, and names the strip by its sequence
  // number, so the next strip is not stopped by it.
  task automatic stop_strip();
    strip_groups[current_strip]++;
    if (stop_on && stop_after.exists(current_strip) &&
        strip_groups[current_strip] == stop_after[current_strip]) begin
      opaque_strip <= 1'b1;
      opaque_seq   <= STRIP_SEQ_W'(strip_seq_first + current_strip);
      $display("[%0t] config %0d strip %0d stops after %0d groups", $time, ID, current_strip,
               strip_groups[current_strip]);
    end
  endtask

  task automatic check_group();
    int m, v, u0, v_centre;
    bit live;
    longint key;
    sample_weights_t weights;
    m  = int'(issue_meta.m);
    v  = int'($signed(issue_meta.v));
    u0 = int'(issue_meta.u0);
    checked_groups++;
    groups_since_scrub++;
    if (job_groups == 0) first_group_cycle = cycle;
    last_group_cycle = cycle;
    job_groups++;
    // Bubbles are at least four cycles apart, so an interval below 3 acts as 3
    if (scrub_ival != 0 && groups_since_scrub > (scrub_ival < 3 ? 3 : int'(scrub_ival)) + 1)
    begin
      $error("no scrub bubble after %0d groups", groups_since_scrub);
      errors++;
    end
    if (int'(issue_meta.strip) != current_strip ||
        u0 != current_strip * W + int'(issue_meta.group) * NPIPE) begin
      $error("group of strip %0d u0 %0d out of place", issue_meta.strip, u0);
      errors++;
    end
    // The slot carries the gradient of the ray one beam back against the drift
    // Free rows count from the strip's first accumulator row.
    // A group of a partial strip before its first fetched brick needs neither.
    v_centre = sy >= 0 ? v - 1 : v + 1;
    live = block_live(current_strip, v, m);
    if (strips_told < current_strip + 1 && live) begin
      $error("group of strip %0d before its descriptor", current_strip);
      errors++;
    end
    if (int'(issue_meta.acc_row) != (ring_base + v - strip_v_first[current_strip] +
        2 * CFG.max_dim) % (2 * CFG.max_dim) ||
        (v_centre >= strip_v_first[current_strip] && v_centre <= strip_v_last[current_strip] &&
         v_centre - strip_v_first[current_strip] >= rows_free_recent && live)) begin
      $error("beam %0d on accumulator row %0d", v, issue_meta.acc_row);
      errors++;
    end
    if (issue_meta.first_plane != (m == 0) || issue_meta.last_plane != (m == ss * pz - 1) ||
        issue_meta.fx_exact != pos_t'(shear_x(
            m
        )) || issue_meta.fy_exact != pos_t'(shear_y(
            m
        ))) begin
      $error("plane %0d metadata wrong", m);
      errors++;
    end
    weights.fx = weight_t'(shear_x(m) >>> 16);
    weights.fy = weight_t'(shear_y(m) >>> 16);
    weights.fz = weight_t'(step_weight(m));
    if (issue_weights != weights) begin
      $error("plane %0d weights %h, expected %h", m, issue_weights, weights);
      errors++;
    end

    // Check the row parity of passes as they start at the compositor
    check_arrival(m, v, v_centre, u0);

    // Spacing and order of passes
    key = longint'(u0) * 65536 + v;
    if (last_pass_cycle.exists(key)) begin
      if (cycle - last_pass_cycle[key] < 4 || m <= last_pass_plane[key]) begin
        $error("group u0 %0d v %0d: plane %0d after plane %0d, %0d cycles apart", u0, v, m,
               last_pass_plane[key], cycle - last_pass_cycle[key]);
        errors++;
      end
    end
    last_pass_cycle[key] = cycle;
    last_pass_plane[key] = m;

    // Every lane's lane_cell
    for (int lane = 0; lane < LANES; lane++) begin
      sample_cell_t expected;
      longint u;
      bit poison_ahead;
      u = u0 - 1 + lane;
      expected_cell(u, v, m, expected, poison_ahead);
      // Guard lanes feed gradients only, so their flags are not defined
      if (lane == 0 || lane == LANES - 1) begin
        expected.skipped  = issue_lane[lane].skipped;
        expected.poisoned = issue_lane[lane].poisoned;
      end else if (poison_ahead && expected.exists && !expected.poisoned) begin
        poison_ahead_lanes++;
      end
      if (issue_lane[lane].exists != expected.exists) begin
        $error("m %0d v %0d u %0d: exists %0b, expected %0b", m, v, u, issue_lane[lane].exists,
               expected.exists);
        errors++;
      end else if (expected.exists) begin
        checked_lanes++;
        if (!expected.owned) foreign_lanes++;
        if (issue_lane[lane] != expected) begin
          $error("m %0d v %0d u %0d lane %0d: lane_cell %h, expected %h", m, v, u, lane,
                 issue_lane[lane], expected);
          errors++;
        end
        if (lane >= 1 && lane <= NPIPE) begin
          longint sample_key;
          sample_key = (longint'(m) * 4096 + v) * 4096 + u;
          if (seen.exists(sample_key)) begin
            $error("sample m %0d v %0d u %0d issued twice", m, v, u);
            errors++;
          end
          seen[sample_key] = 1'b1;
          samples_seen++;
          strip_samples[current_strip]++;
        end
      end
    end

    check_ahead(m, v_centre, u0);
    check_event(current_strip, 1'b1, slot_walk(current_strip, v, m), slot_layer(v, m),
                issue_meta.block_poison);
    if (errors > 20) $fatal(1, "too many errors");
  endtask

  // Check the next-layer bricks named for the slot's gradient centre against its footprint
  task automatic check_ahead(int m, int v_centre, int u0);
    for (int lane = 0; lane < NPIPE; lane++) begin
      bit named[longint];
      bit found[longint];
      longint u;
      u = u0 + lane;
      if (!sample_exists(u, v_centre, m - 1)) continue;
      ahead_checked++;
      ahead_bricks(issue_meta.ahead, lane, named);
      if (issue_meta.owns_centre) foreach (named[key]) needed_bricks[key] = 1'b1;
      next_layer_bricks(floor_div(u * One + shear_x(m - 1), One),
                        floor_div(v_centre * One + shear_y(m - 1), One), step_floor(m - 1), found);
      if (named.size() != 0) begin
        ahead_lanes++;
        ahead_cover[sy<0][ss_log2][partial_on]++;
      end
      if (named != found) begin
        $error("m %0d v %0d u %0d: centre's next-layer bricks %p named as %p (%p)", m - 1,
               v_centre, u, found, named, issue_meta.ahead);
        errors++;
      end
    end
  endtask

  // A slot reaches the compositor when a ray of its group exists one beam back on the
  // previous plane, and a pass starts there at its first such slot. A tiled strip also
  // needs a cell of that beam's group inside the subvolume.
  task automatic check_arrival(int m, int v, int v_centre, int u0);
    bit carries;
    bit start;
    bit behind_dropped;
    bit owns;
    carries = 1'b0;
    owns = !partial_on;
    for (int lane = 0; lane < NPIPE; lane++) begin
      if (sample_exists(u0 + lane, v_centre, m - 1)) carries = 1'b1;
      if (cell_owned(floor_div((u0 + lane) * One + shear_x(m - 1), One),
                     floor_div(v_centre * One + shear_y(m - 1), One), step_floor(m - 1)))
        owns = 1'b1;
    end
    carries &= owns;

    // Expect no centre from a group of a partial strip before its first fetched brick
    if (!block_live(current_strip, v, m)) begin
      if (issue_meta.owns_centre) begin
        $error("m %0d v %0d u0 %0d: group of a strip without a fetched brick owns its centre", m,
               v, u0);
        errors++;
      end
      carries = 1'b0;
      dark_groups++;
    end
    behind_dropped = group_cycle == cycle - 1 && group_v == v && group_m == m;
    group_cycle = cycle;
    group_v = v;
    group_m = m;
    if (!carries) return;
    start = !(carry_cycle == cycle - 1 && carry_v == v && carry_m == m);
    if (start && behind_dropped) late_starts++;
    if (start && carry_start && carry_cycle == cycle - 1 && carry_parity == issue_meta.acc_row[0])
    begin
      $error("m %0d v %0d u0 %0d: pass starts at the compositor next to one of equal row parity",
             m, v, u0);
      errors++;
    end
    carry_cycle = cycle;
    carry_v = v;
    carry_m = m;
    carry_start = start;
    carry_parity = issue_meta.acc_row[0];
  endtask

  // Single-bit flips through the RAM backdoors
  localparam int unsigned Slots = (CFG.strip_w + 14) / 4;
  localparam int unsigned SliceDepth = (CFG.max_dim + 3) / 4 * Slots;

  // The slice buffer is banked by brick row parity and split into two row pairs
  task automatic flip_slice(int addr, int position);
    int brow, local_addr, part_position;
    brow = addr / Slots;
    local_addr = brow / 2 * Slots + addr % Slots;
    part_position = position % ($bits(sb_line_t) * 2);
    case ({
      brow % 2 != 0, position >= $bits(sb_line_t) * 2
    })
      2'b00:   dut.u_fill.g_slice_bank[0].g_part[0].u_slice.flip_bit(local_addr, part_position);
      2'b01:   dut.u_fill.g_slice_bank[0].g_part[1].u_slice.flip_bit(local_addr, part_position);
      2'b10:   dut.u_fill.g_slice_bank[1].g_part[0].u_slice.flip_bit(local_addr, part_position);
      default: dut.u_fill.g_slice_bank[1].g_part[1].u_slice.flip_bit(local_addr, part_position);
    endcase
  endtask

  // The staging bank of a slot holds its column of each half, the half on top
  localparam int unsigned StageBanks = 2 ** $clog2((LANES + 5) / 4 + 1);

  function automatic int half_words(int bank);
    return 2 ** $clog2((Slots - bank + StageBanks - 1) / StageBanks);
  endfunction

  task automatic flip_staging(int slot, int slice, int half, int position);
    int addr;
    addr = half * half_words(slot % StageBanks) + slot / StageBanks;
    case ({
      slot[1:0], slice[2:0]
    })
      {2'd0, 3'd0} : dut.g_bank[0].g_slice[0].u_bank.flip_bit(addr, position);
      {2'd0, 3'd1} : dut.g_bank[0].g_slice[1].u_bank.flip_bit(addr, position);
      {2'd0, 3'd2} : dut.g_bank[0].g_slice[2].u_bank.flip_bit(addr, position);
      {2'd0, 3'd3} : dut.g_bank[0].g_slice[3].u_bank.flip_bit(addr, position);
      {2'd0, 3'd4} : dut.g_bank[0].g_slice[4].u_bank.flip_bit(addr, position);
      {2'd1, 3'd0} : dut.g_bank[1].g_slice[0].u_bank.flip_bit(addr, position);
      {2'd1, 3'd1} : dut.g_bank[1].g_slice[1].u_bank.flip_bit(addr, position);
      {2'd1, 3'd2} : dut.g_bank[1].g_slice[2].u_bank.flip_bit(addr, position);
      {2'd1, 3'd3} : dut.g_bank[1].g_slice[3].u_bank.flip_bit(addr, position);
      {2'd1, 3'd4} : dut.g_bank[1].g_slice[4].u_bank.flip_bit(addr, position);
      {2'd2, 3'd0} : dut.g_bank[2].g_slice[0].u_bank.flip_bit(addr, position);
      {2'd2, 3'd1} : dut.g_bank[2].g_slice[1].u_bank.flip_bit(addr, position);
      {2'd2, 3'd2} : dut.g_bank[2].g_slice[2].u_bank.flip_bit(addr, position);
      {2'd2, 3'd3} : dut.g_bank[2].g_slice[3].u_bank.flip_bit(addr, position);
      default: dut.g_bank[2].g_slice[4].u_bank.flip_bit(addr, position);
    endcase
  endtask

  task automatic flip_bits();
    bit used[string];
    forever begin
      string key;
      int kind, addr, position;
      repeat ($urandom_range(60, 20)) @(posedge clk);
      kind = $urandom_range(4, 0) == 0 ? 1 : $urandom_range(2, 0) == 0 ? 2 : 0;
      case (kind)
        0: addr = $urandom_range(29, 0);
        1: addr = $urandom_range(SliceDepth - 1, 0);
        default: addr = $urandom_range(3, 0);
      endcase
      position = $urandom_range(263, 0);
      key = $sformatf("%0d/%0d", kind, addr);
      if (!used.exists(key)) begin
        used[key] = 1'b1;
        flips++;
        case (kind)
          0: flip_staging(addr / 10, (addr / 2) % 5, addr % 2, position);
          1: flip_slice(addr, position);
          default: dut.u_fill.u_beam.flip_bit(addr, position);
        endcase
      end
    end
  endtask

  // Check that each error event leaves a register
  // The counts at the ports must be those of the wrappers' flags one cycle before.
  int event_sums_q[6];

  always @(posedge clk) begin
    int sums[6];
    int port_sums[6];
    sums = '{default: 0};
    for (int bank = 0; bank < StageBanks; bank++) begin
      for (int slice = 0; slice < SB_SPAN; slice++) begin
        sums[0] += int'(dut.stage_corr[bank][slice]);
        sums[1] += int'(dut.stage_uncorr[bank][slice]);
      end
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int part = 0; part < 2; part++) begin
        sums[2] += int'(dut.u_fill.bank_corr[bank][part]);
        sums[3] += int'(dut.u_fill.bank_uncorr[bank][part]);
      end
    end
    sums[4] = int'(dut.u_fill.beam_corr);
    sums[5] = int'(dut.u_fill.beam_uncorr);
    port_sums = '{int'(staging_ecc.corrected), int'(staging_ecc.uncorrected),
                  int'(slice_ecc.corrected), int'(slice_ecc.uncorrected),
                  int'(beam_ecc.corrected), int'(beam_ecc.uncorrected)};
    if (rst_n && port_sums != event_sums_q) begin
      $error("error event counts %p at the ports, %p at the wrappers a cycle before", port_sums,
             event_sums_q);
      errors++;
    end
    event_sums_q <= rst_n ? sums : '{default: 0};
  end

  // Run the jobs
  initial begin
    errors = 0;
    flipping = 1'b0;
    flips = 0;
    corrected_events = 0;
    done = 1'b0;
    abort = 1'b0;
    aborted = 1'b0;
    cycle = 0;
    block_valid = 1'b0;
    plane_valid = 1'b0;
    brick_valid = 1'b0;
    scrub_extra = 1'b0;
    acc_rows_free = 2 * CFG.max_dim;
    ring_base = 0;
    strip_seq_next = 0;
    strip_ready = 1'b1;
    ready_seed = ID + 100;
    told_base = 0;
    group_cycle = -2;
    carry_cycle = -2;
    late_starts = 0;
    dark_groups = 0;
    ahead_lanes = 0;
    ahead_checked = 0;
    poisoned_events = 0;
    opaque_strip = 1'b0;
    opaque_seq = '0;
    stopped_strips = 0;
    stop_reports = 0;
    report_slots = 0;
    ahead_cover = '{default: 0};
    event_cover = '{default: 0};
    job_cfg = '0;
    rst_n = 1'b0;
    job_count = Jobs;
    void'($value$plusargs("jobs=%d", job_count));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    for (int job = 0; job < job_count; job++) begin
      make_job(job);
      scrub_ival = $urandom_range(1, 0) || job == 1 ? 0 : $urandom_range(40, 1);
      job_groups = 0;
      starved_feed = 0;
      starved_fill = 0;
      poison_ahead_lanes = 0;
      events_seen = 0;
      events_late = 0;
      events_next_layer = 0;
      events_after_layer = 0;
      empty_events_lost = 0;
      unneeded_events_lost = 0;
      starved_plane = 0;
      starved_feed_pending = 0;
      starved_fill_pending = 0;
      starved_plane_pending = 0;
      grouped = 1'b0;
      seen.delete();
      last_pass_cycle.delete();
      last_pass_plane.delete();
      samples_seen = 0;
      strips_ended = 0;
      strips_told = 0;
      strip_seq_first = strip_seq_next;
      current_strip = 0;
      job_ended = 1'b0;
      groups_since_scrub = 0;
      make_streams();
      make_feed();
      strip_groups.delete();
      stop_after.delete();
      stop_on = job == StopJob;
      if (stop_on) begin
        // Stop the first strip within its first layer, the second one later
        foreach (strip_expected[strip]) begin
          int groups;
          groups = strip_expected[strip] / int'(NPIPE);
          stop_after[strip] = strip == 0 ? $urandom_range(groups / 8 + 1, 1) :
              $urandom_range(groups / 3 + 1, groups / 8 + 1);
        end
      end
      $display(
          "[%0t] config %0d job %0d: %0dx%0dx%0d major %0d dir_neg %0d SS %0d sx %0d sy %0d, %0d blocks, %0d bricks",
          $time, ID, job, px, py, pz, major, dir_neg, ss, sx, sy, block_queue.size(),
          brick_queue.size());
      $display("[%0t] config %0d job %0d: subvolume at %0d,%0d,%0d of size %0d,%0d,%0d%s", $time,
               ID, job, sub_org[0], sub_org[1], sub_org[2], sub_size[0], sub_size[1], sub_size[2],
               partial_on ? ", partial strips" : "");
      if (job == 3) begin
        // Flip single bits in the buffers while the job runs; each word at most once
        flipping = 1'b1;
        fork
          begin
            wait (job_ended);
          end
          flip_bits();
        join_any
        disable fork;
      end
      if (job == 5) begin
        // Abort this job partway and expect the next one to be exact
        fork
          begin
            wait (job_ended);
          end
          begin
            repeat ($urandom_range(400, 20)) @(posedge clk);
            aborted <= 1'b1;
            abort   <= 1'b1;
            repeat ($urandom_range(8, 4)) @(posedge clk);
            abort <= 1'b0;
            @(posedge clk);
            job_ended = 1'b1;
          end
        join_any
        disable fork;
        wait (!abort);
        @(posedge clk);
        if (aborted) begin
          $display("[%0t] config %0d job %0d aborted after %0d samples", $time, ID, job,
                   samples_seen);
          aborted <= 1'b0;
          current_strip = 0;
          strips_told = 0;
          ring_base = 0;
          told_base = 0;
          continue;
        end
      end
      wait (job_ended);
      @(posedge clk);
      if (samples_seen != samples_expected) begin
        $error("job %0d: %0d samples issued, expected %0d", job, samples_seen, samples_expected);
        errors++;
      end
      if (block_queue.size() != 0 || plane_queue.size() != 0 || brick_queue.size() != 0) begin
        $error("job %0d ended with input left", job);
        errors++;
      end
      if (coupled) begin
        $display(
            "[%0t] config %0d job %0d: %0d groups, starved of planes %0d cycles by the feed, %0d behind the fill, %0d by the plane stage",
            $time, ID, job, job_groups, starved_feed, starved_fill, starved_plane);
        // Allow one lost slot in 200 groups, for a group plane held while the block's
        // trailing planes without groups are walked.
        if (starved_plane * 200 > job_groups) begin
          $error("plane stage starved the issue for %0d cycles in %0d groups", starved_plane,
                 job_groups);
          errors++;
        end
        // Allow the feed one lost slot in 50 groups, for the few cycles that each empty
        // layer of the edge strips takes.
        if (starved_feed * 50 > job_groups) begin
          $error("feed starved the issue for %0d cycles in %0d groups", starved_feed, job_groups);
          errors++;
        end
      end
      if (job == 1) begin
        $display("[%0t] config %0d steady state: %0d groups in %0d cycles", $time, ID, job_groups,
                 last_group_cycle - first_group_cycle + 1);
        if (last_group_cycle - first_group_cycle + 1 > job_groups) begin
          $error("issue left bubbles in steady state");
          errors++;
        end
      end
      $display("[%0t] config %0d job %0d done: %0d samples, %0d groups, %0d lanes checked", $time,
               ID, job, samples_seen, checked_groups, checked_lanes);
      $display("[%0t] config %0d job %0d: %0d lanes with a poisoned brick ahead of their cell",
               $time, ID, job, poison_ahead_lanes);
      $display(
          "[%0t] config %0d job %0d: %0d block events, %0d on a later block's slot, %0d on the first slot of a later layer, %0d after such a slot, %0d without a poisoned brick and %0d that no centre needs left out",
          $time, ID, job, events_seen, events_late, events_next_layer, events_after_layer,
          empty_events_lost, unneeded_events_lost);
    end
    $display("[%0t] config %0d: %0d bits flipped, %0d corrected reads", $time, ID, flips,
             corrected_events);
    $display("[%0t] config %0d: %0d passes start at the compositor behind a group without a sample",
             $time, ID, late_starts);
    $display("[%0t] config %0d: %0d groups of strips before their first fetched brick", $time,
             ID, dark_groups);
    $display(
        "[%0t] config %0d: %0d centre lanes checked for their next-layer bricks, %0d naming some, %0d events with a poisoned brick",
        $time, ID, ahead_checked, ahead_lanes, poisoned_events);
    if (ahead_lanes == 0 || poisoned_events == 0) begin
      $error("no centre reaching the next layer or no block with a poisoned brick was checked");
      errors++;
    end
    if (dark_groups == 0) begin
      $error("no group of a strip without a fetched brick was checked");
      errors++;
    end
    if (corrected_events == 0) begin
      $error("no flipped bit was read back");
      errors++;
    end
    $display("[%0t] config %0d: %0d existing lanes outside their subvolume", $time, ID,
             foreign_lanes);
    if (foreign_lanes == 0) begin
      $error("no lane outside its subvolume was checked");
      errors++;
    end
    $display("[%0t] configuration %0d (NPIPE %0d, W %0d) finished with %0d errors", $time, ID,
             NPIPE, W, errors);
    done = 1'b1;
  end

endmodule
