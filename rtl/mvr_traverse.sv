// Traversal sequencer

module mvr_traverse
  import mvr_pkg::*;
#(
    parameter cfg_t CFG = CFG_DEFAULT,
    parameter int unsigned SB_FIFO_DEPTH = 8,
    parameter int unsigned RING_ROWS = 2 * CFG.max_dim
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    // View setup, from the check stage
    input  logic                setup_valid_i,
    output logic                setup_ready_o,
    input  job_desc_t           setup_desc_i,
    input  view_matrix_t        setup_matrix_i,
    input  logic         [31:0] setup_bp_w_max_i,
    input  logic         [31:0] setup_bp_h_max_i,
    output logic                setup_done_o,
    output job_setup_t          setup_o,
    output status_e             setup_status_o,
    // Render stage
    input  job_cfg_t            job_cfg_i,
    input  logic                render_start_i,
    input  logic                abort_i,
    output logic                abort_done_o,
    output logic                busy_o,
    // Block commands to the voxel fetch
    output logic                vf_blk_valid_o,
    input  logic                vf_blk_ready_i,
    output block_cmd_t          vf_blk_o,
    // Block commands and plane constants to the slice buffer
    output logic                sb_blk_valid_o,
    input  logic                sb_blk_ready_i,
    output block_cmd_t          sb_blk_o,
    output logic                pc_valid_o,
    input  logic                pc_ready_i,
    output plane_const_t        pc_o
);

  localparam int unsigned FIFO_COUNT_W = $clog2(SB_FIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    G_IDLE,
    G_SEEK,
    G_BLOCK,
    G_PLANE
  } gen_state_e;

  logic seq_busy;
  logic seq_valid;
  logic seq_ready;
  block_cmd_t seq_blk;
  logic fifo_push_ready;
  logic fifo_valid;
  logic fifo_pop;
  block_cmd_t fifo_blk;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic aborting_q;

  gen_state_e gen_state_q;
  block_cmd_t blk_q;
  pos_t plane0_fx_q;
  pos_t plane0_fy_q;
  pos_t plane0_wz_q;
  pos_t step_fx_q;
  pos_t step_fy_q;
  pos_t step_wz_q;
  plane_idx_t leap_m_q;
  plane_idx_t leap2_m_q;
  pos_t leap_fx_q;
  pos_t leap_fy_q;
  pos_t leap_wz_q;
  plane_idx_t check_m_q;
  pos_t check_fx_q;
  pos_t check_fy_q;
  pos_t check_wz_q;
  plane_idx_t cur_m_q;
  pos_t cur_fx_q;
  pos_t cur_fy_q;
  pos_t cur_wz_q;
  logic mark_valid_q;
  plane_idx_t mark_m_q;
  pos_t mark_fx_q;
  pos_t mark_fy_q;
  pos_t mark_wz_q;
  logic use_mark;
  logic step;
  logic leap;
  logic leap_q;
  plane_idx_t start_m;
  logic has_planes;

  mvr_tr_setup #(
      .CFG      (CFG),
      .RING_ROWS(RING_ROWS)
  ) u_setup (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .setup_valid_i   (setup_valid_i),
      .setup_ready_o   (setup_ready_o),
      .setup_desc_i    (setup_desc_i),
      .setup_matrix_i  (setup_matrix_i),
      .setup_bp_w_max_i(setup_bp_w_max_i),
      .setup_bp_h_max_i(setup_bp_h_max_i),
      .setup_done_o    (setup_done_o),
      .setup_o         (setup_o),
      .setup_status_o  (setup_status_o)
  );

  mvr_tr_seq #(
      .CFG      (CFG),
      .RING_ROWS(RING_ROWS)
  ) u_seq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .cfg_i      (job_cfg_i),
      .start_i    (render_start_i),
      .abort_i    (abort_i),
      .busy_o     (seq_busy),
      .blk_valid_o(seq_valid),
      .blk_ready_i(seq_ready),
      .blk_o      (seq_blk)
  );

  // Fork each block to the fetch and the slice-side queue
  // The fetch sees a block only while the queue has room, and the queue fills only on
  // a fetch handshake, so the fetch's valid never drops before its ready.
  assign vf_blk_valid_o = seq_valid && fifo_push_ready;
  assign vf_blk_o = seq_blk;
  assign seq_ready = vf_blk_ready_i && fifo_push_ready;

  mvr_fifo #(
      .T    (block_cmd_t),
      .DEPTH(SB_FIFO_DEPTH)
  ) u_sb_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(vf_blk_valid_o && vf_blk_ready_i),
      .push_ready_o(fifo_push_ready),
      .push_data_i (seq_blk),
      .pop_valid_o (fifo_valid),
      .pop_ready_i (fifo_pop),
      .pop_data_o  (fifo_blk),
      .count_o     (fifo_count)
  );

  assign fifo_pop = aborting_q || (gen_state_q == G_IDLE && fifo_valid);

  // Drop queued blocks after an abort
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborting_q <= 1'b0;
    end else if (abort_i) begin
      aborting_q <= 1'b1;
    end else if (fifo_count == '0) begin
      aborting_q <= 1'b0;
    end
  end

  assign abort_done_o = aborting_q && !abort_i && fifo_count == '0;
  assign busy_o = seq_busy || fifo_valid || gen_state_q != G_IDLE || aborting_q;

  // Capture the plane-0 constants of the job
  // Step positions start at (1 - SS) / (2 SS) and advance by 1/SS.
  always_ff @(posedge clk_i) begin
    if (render_start_i) begin
      plane0_fx_q <= job_cfg_i.setup.x0 + job_cfg_i.setup.ax0;
      plane0_fy_q <= job_cfg_i.setup.y0 + job_cfg_i.setup.ay0;
      step_fx_q   <= job_cfg_i.setup.dax;
      step_fy_q   <= job_cfg_i.setup.day;
      step_wz_q   <= (POS_W'(1) <<< POS_FRAC) >>> job_cfg_i.desc.ss_log2;
      unique case (job_cfg_i.desc.ss_log2)
        2'd0: plane0_wz_q <= '0;
        2'd1: plane0_wz_q <= -(POS_W'(1) <<< (POS_FRAC - 2));
        default: plane0_wz_q <= -(POS_W'(3) <<< (POS_FRAC - 3));
      endcase
      leap_fx_q <= job_cfg_i.setup.dax <<< (2 + job_cfg_i.desc.ss_log2);
      leap_fy_q <= job_cfg_i.setup.day <<< (2 + job_cfg_i.desc.ss_log2);
      leap_wz_q <= POS_W'(4) <<< POS_FRAC;
    end
  end

  // Plane counts of a leap, one and two layers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leap_m_q  <= '0;
      leap2_m_q <= '0;
    end else if (render_start_i) begin
      leap_m_q  <= plane_idx_t'(4) << job_cfg_i.desc.ss_log2;
      leap2_m_q <= plane_idx_t'(8) << job_cfg_i.desc.ss_log2;
    end
  end

  // Generate the plane constants of each block
  // A seek moves a layer's worth of planes at once while it is that far behind, which
  // keeps runs of empty layers, whose blocks carry no planes, to a cycle of seek each.
  // The sums are exact, so a leap lands where the single steps would. The leap is
  // decided a cycle ahead to keep the compare off the adders' path.
  assign step = (gen_state_q == G_SEEK && cur_m_q != blk_q.pm_first) ||
      (gen_state_q == G_PLANE && pc_ready_i && cur_m_q != blk_q.pm_last);
  assign leap = gen_state_q == G_SEEK && leap_q;
  assign has_planes = !blk_q.empty && !blk_q.flush;
  assign use_mark = fifo_blk.first_layer && mark_valid_q && mark_m_q <= fifo_blk.pm_first;
  assign start_m = !fifo_blk.first_layer ? check_m_q : use_mark ? mark_m_q : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gen_state_q <= G_IDLE;
    end else if (abort_i || aborting_q) begin
      gen_state_q <= G_IDLE;
    end else begin
      unique case (gen_state_q)
        G_IDLE:  if (fifo_valid) gen_state_q <= G_SEEK;
        G_SEEK:  if (cur_m_q == blk_q.pm_first) gen_state_q <= G_BLOCK;
        G_BLOCK: if (sb_blk_ready_i) gen_state_q <= has_planes ? G_PLANE : G_IDLE;
        default: if (pc_ready_i && cur_m_q == blk_q.pm_last) gen_state_q <= G_IDLE;
      endcase
    end
  end

  // Keep the first plane of the last strip's first layer
  // A subvolume strip can start deep in the volume, and its strips all start at the same
  // plane, so a new strip seeks from there rather than from plane 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_valid_q <= 1'b0;
      mark_m_q <= '0;
    end else begin
      if (render_start_i || abort_i) begin
        mark_valid_q <= 1'b0;
      end else if (gen_state_q == G_SEEK && cur_m_q == blk_q.pm_first && blk_q.first_layer) begin
        mark_valid_q <= 1'b1;
      end
      if (gen_state_q == G_SEEK && cur_m_q == blk_q.pm_first && blk_q.first_layer) begin
        mark_m_q <= cur_m_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_state_q == G_SEEK && cur_m_q == blk_q.pm_first && blk_q.first_layer) begin
      mark_fx_q <= cur_fx_q;
      mark_fy_q <= cur_fy_q;
      mark_wz_q <= cur_wz_q;
    end
  end

  // Restart each block at its layer's checkpoint, or for a new strip at the mark or plane 0
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leap_q <= 1'b0;
      cur_m_q <= '0;
      check_m_q <= '0;
    end else begin
      if (gen_state_q == G_IDLE && fifo_valid && !aborting_q) begin
        leap_q <= fifo_blk.pm_first - start_m >= leap_m_q;
        if (fifo_blk.first_layer && use_mark) cur_m_q <= mark_m_q;
        else if (fifo_blk.first_layer) cur_m_q <= '0;
        else cur_m_q <= check_m_q;
      end else if (leap) begin
        leap_q  <= blk_q.pm_first - cur_m_q >= leap2_m_q;
        cur_m_q <= cur_m_q + leap_m_q;
      end else if (step) begin
        cur_m_q <= cur_m_q + 1'b1;
      end
      if (gen_state_q == G_SEEK && cur_m_q == blk_q.pm_first) begin
        check_m_q <= cur_m_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (gen_state_q == G_IDLE && fifo_valid && !aborting_q) begin
      blk_q <= fifo_blk;
      if (fifo_blk.first_layer && use_mark) begin
        cur_fx_q <= mark_fx_q;
        cur_fy_q <= mark_fy_q;
        cur_wz_q <= mark_wz_q;
      end else if (fifo_blk.first_layer) begin
        cur_fx_q <= plane0_fx_q;
        cur_fy_q <= plane0_fy_q;
        cur_wz_q <= plane0_wz_q;
      end else begin
        cur_fx_q <= check_fx_q;
        cur_fy_q <= check_fy_q;
        cur_wz_q <= check_wz_q;
      end
    end else if (leap) begin
      cur_fx_q <= cur_fx_q + leap_fx_q;
      cur_fy_q <= cur_fy_q + leap_fy_q;
      cur_wz_q <= cur_wz_q + leap_wz_q;
    end else if (step) begin
      cur_fx_q <= cur_fx_q + step_fx_q;
      cur_fy_q <= cur_fy_q + step_fy_q;
      cur_wz_q <= cur_wz_q + step_wz_q;
    end
    if (gen_state_q == G_SEEK && cur_m_q == blk_q.pm_first) begin
      check_fx_q <= cur_fx_q;
      check_fy_q <= cur_fy_q;
      check_wz_q <= cur_wz_q;
    end
  end

  assign sb_blk_valid_o = (gen_state_q == G_BLOCK);
  assign sb_blk_o = blk_q;
  assign pc_valid_o = (gen_state_q == G_PLANE);

  always_comb begin
    pc_o = '0;
    pc_o.m = cur_m_q;
    pc_o.ix0 = COORD_W'(blk_q.u_first) + COORD_W'(cur_fx_q >>> POS_FRAC);
    pc_o.iy0 = COORD_W'(cur_fy_q >>> POS_FRAC);
    pc_o.iz0 = COORD_W'(cur_wz_q >>> POS_FRAC);
    pc_o.fx = cur_fx_q[POS_FRAC-1-:WEIGHT_W];
    pc_o.fy = cur_fy_q[POS_FRAC-1-:WEIGHT_W];
    pc_o.fz = cur_wz_q[POS_FRAC-1-:WEIGHT_W];
    pc_o.fx_exact = cur_fx_q;
    pc_o.fy_exact = cur_fy_q;
  end

`ifndef SYNTHESIS
  slice_block_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || aborting_q)
    sb_blk_valid_o && !sb_blk_ready_i |=> sb_blk_valid_o && $stable(
      sb_blk_o
  ));

  plane_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i || aborting_q)
    pc_valid_o && !pc_ready_i |=> pc_valid_o && $stable(
      pc_o
  ));

  fetch_block_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || abort_i)
    vf_blk_valid_o && !vf_blk_ready_i |=> vf_blk_valid_o && $stable(
      vf_blk_o
  ));

  seek_moves_forward :
  assert property (@(posedge clk_i) disable iff (!rst_ni || aborting_q)
    gen_state_q == G_SEEK |-> cur_m_q <= blk_q.pm_first);

  leap_stays_behind :
  assert property (@(posedge clk_i) disable iff (!rst_ni || aborting_q)
    leap |-> blk_q.pm_first - cur_m_q >= leap_m_q);

  planes_in_block_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pc_valid_o |-> has_planes && cur_m_q >= blk_q.pm_first && cur_m_q <= blk_q.pm_last);

  render_start_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) render_start_i |-> !busy_o);
`endif

endmodule
