// Render and warp stage waits

module mvr_tb_stages (
    input logic clk_i,
    input logic rst_ni,
    input logic render_running,
    input logic warp_running,
    input logic render_held,
    input logic next_loaded,
    input logic render_blocked,
    input logic render_leave_next,
    input logic render_leave,
    input logic render_stray
);

  longint unsigned cycle = 0;

  // Count the cycles in which the render stage waits on the warp stage
  // A finished render that the warp stage cannot take keeps the render stage from the next
  // job, and so does a loaded job whose buffers the warp still reads.
  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      if (render_running) mvr_tb_pkg::mvr_tb_stage_count::render_busy++;
      if (warp_running) mvr_tb_pkg::mvr_tb_stage_count::warp_busy++;
      if (render_held) mvr_tb_pkg::mvr_tb_stage_count::render_held++;
      if (render_held && next_loaded) mvr_tb_pkg::mvr_tb_stage_count::render_held_next++;
      if (render_blocked) mvr_tb_pkg::mvr_tb_stage_count::render_blocked++;
    end
  end

  // Send an armed stray beat in the cycle before the render stage's exit, so the fetch
  // reports it in the exit cycle
  // The decision is taken between edges, where the exit condition of the next edge is settled.
  always @(negedge clk_i) begin
    if (rst_ni === 1'b1 && mvr_tb_pkg::mvr_tb_stage_count::exit_armed && render_leave_next) begin
      if (mvr_tb_pkg::mvr_tb_stage_count::exit_port.send_stray_now()) begin
        mvr_tb_pkg::mvr_tb_stage_count::exit_armed = 0;
        mvr_tb_pkg::mvr_tb_stage_count::exit_sent++;
        $display("[stages] stray beat sent at cycle %0d, the render stage expected to leave next",
                 cycle);
      end
    end
  end

  // Count exits that carry a stray beat
  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni === 1'b1 && render_leave && render_stray) begin
      mvr_tb_pkg::mvr_tb_stage_count::exit_hits++;
      mvr_tb_pkg::mvr_tb_stage_count::exit_cycle = cycle;
      $display("[stages] the render stage left at cycle %0d with a stray beat", cycle);
    end
  end

endmodule

bind mvr_frontend mvr_tb_stages u_tb_stages (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .render_running(render_valid_q && render_state_q == RENDER_RUN),
    .warp_running  (warp_valid_q),
    .render_held   (render_valid_q && render_state_q == RENDER_DONE && !warp_enter && !render_event),
    .next_loaded   (load_valid_q && load_state_q == LOAD_READY),
    .render_blocked(load_valid_q && load_state_q == LOAD_READY && !render_valid_q && warp_overlap),
    .render_leave_next(render_valid_q && !render_event && (
        (render_state_q == RENDER_RUN && render_done_i && !warp_valid_q && warp_ready_i) ||
        (render_state_q == RENDER_DONE && warp_valid_q && crc_valid_i))),
    .render_leave(render_abort_end || warp_enter),
    .render_stray(render_stray_i != '0)
);
