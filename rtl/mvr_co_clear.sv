// Supervolume base-plane clear

module mvr_co_clear #(
    parameter mvr_pkg::cfg_t CFG = mvr_pkg::CFG_DEFAULT
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               flush_i,
    input  logic               job_start_i,
    input  logic               supervolume_i,
    // Base-plane size, held for the job
    input  mvr_pkg::bp_coord_t width_i,
    input  mvr_pkg::bp_coord_t height_i,
    // Zero rows for the base-plane writer
    input  logic               take_i,
    input  logic               writes_idle_i,
    output logic               valid_o,
    output logic               first_o,
    output mvr_pkg::bp_coord_t u0_o,
    output logic               done_o
);

  import mvr_pkg::*;

  localparam int unsigned StripW = CFG.strip_w;

  logic start_q;
  logic active_q;
  logic wait_q;
  logic done_q;
  bp_coord_t v_q;
  bp_coord_t u0_q;
  logic [BP_COORD_W:0] next_u0;

  assign next_u0 = {1'b0, u0_q} + (BP_COORD_W + 1)'(StripW);

  // Walk strips, then rows, with zero rows through the writer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q  <= 1'b0;
      active_q <= 1'b0;
      wait_q   <= 1'b0;
      done_q   <= 1'b0;
      v_q      <= '0;
      u0_q     <= '0;
    end else if (flush_i) begin
      start_q  <= 1'b0;
      active_q <= 1'b0;
      wait_q   <= 1'b0;
      done_q   <= 1'b0;
    end else if (job_start_i) begin
      start_q  <= supervolume_i;
      active_q <= 1'b0;
      wait_q   <= 1'b0;
      done_q   <= !supervolume_i;
      v_q      <= '0;
      u0_q     <= '0;
    end else begin
      // Start a cycle late so that the writer holds the job's base before the first row
      start_q <= 1'b0;
      if (start_q) active_q <= 1'b1;

      if (take_i) begin
        if (v_q == height_i - 1'b1) begin
          v_q  <= '0;
          u0_q <= BP_COORD_W'(next_u0);
          if (next_u0 >= (BP_COORD_W + 1)'(width_i)) begin
            active_q <= 1'b0;
            wait_q   <= 1'b1;
          end
        end else begin
          v_q <= v_q + 1'b1;
        end
      end
      if (wait_q && writes_idle_i) begin
        wait_q <= 1'b0;
        done_q <= 1'b1;
      end
    end
  end

  assign valid_o = active_q && !flush_i;
  assign first_o = v_q == '0;
  assign u0_o    = u0_q;
  assign done_o  = done_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> active_q)
  else $error("clear row taken while the clear is not running");

  assert property (@(posedge clk_i) disable iff (!rst_ni) active_q |-> !done_q && !wait_q)
  else $error("clear running after it finished");
`endif

endmodule
