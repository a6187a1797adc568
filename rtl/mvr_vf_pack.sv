// Brick assembly and voxel normalisation

module mvr_vf_pack #(
    parameter int unsigned DATA_W = mvr_pkg::AXI_DATA_W
) (
    input  logic                                                             clk_i,
    input  logic                                                             rst_ni,
    input  logic                                                             flush_i,
    input  mvr_pkg::vox_fmt_e                                                format_i,
    // Beats of one port in request order
    input  logic                                                             beat_valid_i,
    output logic                                                             beat_ready_o,
    input  logic              [            DATA_W-1:0]                       beat_data_i,
    input  logic                                                             beat_last_i,
    input  logic                                                             beat_poison_i,
    // Whole bricks
    output logic                                                             brick_valid_o,
    input  logic                                                             brick_ready_i,
    output logic              [mvr_pkg::BRICK_VOX-1:0][mvr_pkg::VOXEL_W-1:0] brick_voxels_o,
    output logic                                                             brick_poison_o
);

  localparam int unsigned Voxels = mvr_pkg::BRICK_VOX;
  localparam int unsigned VoxelW = mvr_pkg::VOXEL_W;
  localparam int unsigned Wide = DATA_W / 16;  // 12- and 16-bit voxels per beat
  localparam int unsigned Narrow = DATA_W / 8;  // 8-bit voxels per beat
  localparam int unsigned BeatW = $clog2(Voxels / Wide);

  typedef logic [Voxels-1:0][VoxelW-1:0] voxels_t;

  voxels_t             build_q;
  logic                build_poison_q;
  logic                build_done_q;
  logic    [BeatW-1:0] beat_q;
  voxels_t             out_q;
  logic                out_poison_q;
  logic                out_valid_q;
  logic                beat_fire;
  logic                move;

  assign move = build_done_q && (!out_valid_q || brick_ready_i);
  assign beat_ready_o = !flush_i && (!build_done_q || move);
  assign beat_fire = beat_valid_i && beat_ready_o;

  // Count beats and mark a complete brick
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q         <= '0;
      build_done_q   <= 1'b0;
      build_poison_q <= 1'b0;
    end else if (flush_i) begin
      beat_q         <= '0;
      build_done_q   <= 1'b0;
      build_poison_q <= 1'b0;
    end else begin
      if (move) build_done_q <= 1'b0;
      if (beat_fire) begin
        beat_q <= beat_last_i ? '0 : beat_q + 1'b1;
        build_poison_q <= (beat_q == '0 ? 1'b0 : build_poison_q) || beat_poison_i;
        if (beat_last_i) build_done_q <= 1'b1;
      end
    end
  end

  // Normalise the beat into its voxel slots
  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      for (int unsigned voxel = 0; voxel < Voxels; voxel++) begin
        case (format_i)
          mvr_pkg::FMT_U8: begin
            if (voxel / Narrow == int'(beat_q)) begin
              build_q[voxel] <= {beat_data_i[(voxel%Narrow)*8+:8], 8'h00};
            end
          end
          mvr_pkg::FMT_U12: begin
            if (voxel / Wide == int'(beat_q)) begin
              build_q[voxel] <= {beat_data_i[(voxel%Wide)*16+:12], 4'h0};
            end
          end
          default: begin
            if (voxel / Wide == int'(beat_q)) begin
              build_q[voxel] <= beat_data_i[(voxel%Wide)*16+:16];
            end
          end
        endcase
      end
    end
  end

  // Hand the brick on, zeroed when poisoned
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (flush_i) begin
      out_valid_q <= 1'b0;
    end else if (move) begin
      out_valid_q <= 1'b1;
    end else if (brick_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (move) begin
      out_q        <= build_poison_q ? '0 : build_q;
      out_poison_q <= build_poison_q;
    end
  end

  assign brick_valid_o  = out_valid_q;
  assign brick_voxels_o = out_q;
  assign brick_poison_o = out_poison_q;

`ifndef SYNTHESIS
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
      brick_valid_o && !brick_ready_i |=> brick_valid_o && $stable(
      brick_voxels_o
  ))
  else $error("brick changed before acceptance");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire && beat_last_i |-> beat_q == BeatW'(format_i == mvr_pkg::FMT_U8 ? 3 : 7))
  else $error("brick with the wrong number of beats");
`endif

endmodule
