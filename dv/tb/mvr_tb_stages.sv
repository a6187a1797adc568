// Render and warp stage waits

module mvr_tb_stages (
    input logic clk_i,
    input logic rst_ni,
    input logic render_running,
    input logic warp_running,
    input logic render_held,
    input logic next_loaded,
    input logic render_blocked
);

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

endmodule

bind mvr_frontend mvr_tb_stages u_tb_stages (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .render_running(render_valid_q && render_state_q == RENDER_RUN),
    .warp_running  (warp_valid_q),
    .render_held   (render_valid_q && render_state_q == RENDER_DONE && !warp_enter && !render_event),
    .next_loaded   (load_valid_q && load_state_q == LOAD_READY),
    .render_blocked(load_valid_q && load_state_q == LOAD_READY && !render_valid_q && warp_overlap)
);
