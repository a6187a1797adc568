// Warp raster walk

module mvr_wp_walk #(
    parameter int unsigned WRITE_BEATS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic              start_i,
    input  logic              stop_i,
    input  mvr_pkg::job_cfg_t job_i,
    output logic              idle_o,

    // Tile fills, one part ahead of the pixels; an empty box is passed on too
    output logic             box_valid_o,
    input  logic             box_ready_i,
    output mvr_pkg::wp_box_t box_o,
    output logic             box_empty_o,
    output logic             box_buffer_o,
    input  logic             fill_done_i,

    // Pixels to the cache, valid only
    output logic               pix_valid_o,
    output mvr_pkg::wp_pixel_t pix_o,
    output logic               pix_buffer_o,

    // Image write bursts and free write beats
    output logic                  aw_valid_o,
    input  logic                  aw_ready_i,
    output mvr_pkg::wp_aw_t       aw_o,
    input  logic            [1:0] beat_free_i
);

  import mvr_pkg::*;

  localparam int unsigned SumW = 34;
  localparam int unsigned CreditW = $clog2(WRITE_BEATS + 1);
  // A tile whose corners span s pixels needs at most s + 3 columns and rows, and beat
  // alignment adds two columns, so a span of 27 keeps every fill inside the 32-pixel cache.
  localparam logic [SumW-1:0] FitLimit = SumW'(27) << 16;

  typedef logic signed [WP_POS_W-1:0] image_pos_t;
  typedef logic signed [WP_TAP_W-1:0] tap_t;

  typedef enum logic [2:0] {
    WALK_IDLE,
    WALK_SUM,
    WALK_FIT,
    WALK_SPAN,
    WALK_OFFSET,
    WALK_PART,
    WALK_PIXELS
  } walk_state_e;

  typedef enum logic [1:0] {
    AHEAD_IDLE,
    AHEAD_BOX,
    AHEAD_CLIP,
    AHEAD_OFFER
  } ahead_state_e;

  walk_state_e state_q;
  ahead_state_e ahead_state_q;

  // Job constants
  image_pos_t i00;
  image_pos_t i01;
  image_pos_t i10;
  image_pos_t i11;
  logic [SumW-1:0] sum_u_q;
  logic [SumW-1:0] sum_v_q;
  logic pixel_mode_q;
  logic [2:0] tile_w_log2_q;
  logic [2:0] tile_h_log2_q;
  image_pos_t col_span_u_q;
  image_pos_t col_span_v_q;
  image_pos_t row_span_u_q;
  image_pos_t row_span_v_q;
  image_pos_t low_u_q;
  image_pos_t low_v_q;
  image_pos_t high_u_q;
  image_pos_t high_v_q;
  image_pos_t tile_step_u_q;
  image_pos_t tile_step_v_q;
  image_pos_t band_step_u_q;
  image_pos_t band_step_v_q;
  logic [16:0] col_end_q;
  axi_addr_t band_pitch_q;

  // Tile, part and pixel position
  logic [16:0] tile_i_q;
  logic [16:0] tile_j_q;
  image_pos_t band_u_q;
  image_pos_t band_v_q;
  image_pos_t tile_u_q;
  image_pos_t tile_v_q;
  image_pos_t part_u_q;
  image_pos_t part_v_q;
  image_pos_t row_u_q;
  image_pos_t row_v_q;
  image_pos_t pix_u_q;
  image_pos_t pix_v_q;
  axi_addr_t band_addr_q;
  axi_addr_t row_addr_q;
  logic [1:0] part_q;
  logic [4:0] cols_q;
  logic [4:0] rows_q;
  logic [4:0] col_q;
  logic [4:0] row_q;
  logic aw_pending_q;
  logic [CreditW-1:0] credit_q;

  // Part cursor of the fills
  logic [1:0] ahead_part_q;
  logic [16:0] ahead_tile_i_q;
  logic [16:0] ahead_tile_j_q;
  image_pos_t ahead_band_u_q;
  image_pos_t ahead_band_v_q;
  image_pos_t ahead_tile_u_q;
  image_pos_t ahead_tile_v_q;
  image_pos_t ahead_part_u_q;
  image_pos_t ahead_part_v_q;

  // Parts offered to the fill and not yet resampled, and fills done and not yet started
  logic [1:0] offered_q;
  logic [1:0] filled_q;
  logic offer_buffer_q;
  logic pix_buffer_q;

  // Box
  image_pos_t box_low_u_q;
  image_pos_t box_low_v_q;
  image_pos_t box_high_u_q;
  image_pos_t box_high_v_q;
  wp_box_t box_q;
  logic box_empty_q;

  logic [16:0] pix_i;
  logic new_beat;
  logic pix_fire;
  logic part_last;
  logic row_last;
  logic tile_row_last;
  logic [16:0] next_tile_i;
  logic [16:0] next_tile_j;
  logic box_fire;
  logic part_done;
  logic ahead_tile_row_last;
  logic [16:0] ahead_next_tile_i;
  logic [16:0] ahead_next_tile_j;
  tap_t low_iu;
  tap_t low_iv;
  tap_t high_iu;
  tap_t high_iv;
  tap_t width_last;
  tap_t height_last;

  assign i00 = image_pos_t'(job_i.setup.warp_a00);
  assign i01 = image_pos_t'(job_i.setup.warp_a01);
  assign i10 = image_pos_t'(job_i.setup.warp_a10);
  assign i11 = image_pos_t'(job_i.setup.warp_a11);

  function automatic logic [SumW-1:0] magnitude(input logic signed [31:0] value);
    return value < 0 ? SumW'(-longint'(value)) : SumW'(value);
  endfunction

  // Footprint of (2^k - 1) pixel steps fits the cache
  function automatic logic fits(input logic [SumW-1:0] sum, input int unsigned k);
    logic [SumW+4:0] span;
    span = ((SumW + 5)'(sum) << k) - (SumW + 5)'(sum);
    return span <= (SumW + 5)'(FitLimit);
  endfunction

  function automatic image_pos_t scaled(input image_pos_t value, input logic [2:0] shift);
    return (value <<< shift) - value;
  endfunction

  function automatic image_pos_t min0(input image_pos_t value);
    return value < 0 ? value : '0;
  endfunction

  function automatic image_pos_t max0(input image_pos_t value);
    return value > 0 ? value : '0;
  endfunction

  assign pix_i = pixel_mode_q ? tile_i_q + 17'(part_q) : tile_i_q + 17'(col_q);
  assign new_beat = pix_i[1:0] == 2'd0;
  assign pix_fire = state_q == WALK_PIXELS && !stop_i && !aw_pending_q &&
      (!new_beat || credit_q != '0);
  assign row_last = col_q == cols_q - 1'b1;
  assign part_last = row_last && row_q == rows_q - 1'b1;
  assign next_tile_i = tile_i_q + (17'd1 << tile_w_log2_q);
  assign next_tile_j = tile_j_q + (17'd1 << tile_h_log2_q);
  assign tile_row_last = next_tile_i >= col_end_q;
  assign part_done = pix_fire && part_last;

  assign box_fire = ahead_state_q == AHEAD_OFFER && box_ready_i && !stop_i;
  assign ahead_next_tile_i = ahead_tile_i_q + (17'd1 << tile_w_log2_q);
  assign ahead_next_tile_j = ahead_tile_j_q + (17'd1 << tile_h_log2_q);
  assign ahead_tile_row_last = ahead_next_tile_i >= col_end_q;

  // Box in whole base-plane pixels, clipped to the base plane
  assign low_iu = tap_t'(box_low_u_q >>> 16);
  assign low_iv = tap_t'(box_low_v_q >>> 16);
  assign high_iu = tap_t'(box_high_u_q >>> 16) + 1'b1;
  assign high_iv = tap_t'(box_high_v_q >>> 16) + 1'b1;
  assign width_last = tap_t'(job_i.setup.bp_width) - 1'b1;
  assign height_last = tap_t'(job_i.setup.bp_height) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= WALK_IDLE;
      ahead_state_q  <= AHEAD_IDLE;
      offered_q      <= '0;
      filled_q       <= '0;
      offer_buffer_q <= 1'b0;
      pix_buffer_q   <= 1'b0;
      credit_q       <= CreditW'(WRITE_BEATS);
      aw_pending_q   <= 1'b0;
      part_q         <= '0;
      col_q          <= '0;
      row_q          <= '0;
      tile_i_q       <= '0;
      tile_j_q       <= '0;
      ahead_part_q   <= '0;
      ahead_tile_i_q <= '0;
      ahead_tile_j_q <= '0;
    end else begin
      credit_q <= credit_q + CreditW'(beat_free_i) - CreditW'(pix_fire && new_beat);

      unique case (state_q)
        WALK_IDLE: begin
          if (start_i && job_i.desc.img_width != '0 && job_i.desc.img_height != '0) begin
            state_q <= WALK_SUM;
          end
        end
        WALK_SUM:  state_q <= WALK_FIT;
        WALK_FIT:  state_q <= WALK_SPAN;
        WALK_SPAN: state_q <= WALK_OFFSET;
        WALK_OFFSET: begin
          state_q  <= WALK_PART;
          tile_i_q <= '0;
          tile_j_q <= '0;
          part_q   <= '0;
        end
        WALK_PART: begin
          if (filled_q != '0) state_q <= WALK_PIXELS;
          col_q        <= '0;
          row_q        <= '0;
          aw_pending_q <= !pixel_mode_q || part_q == '0;
        end
        WALK_PIXELS: begin
          if (aw_valid_o && aw_ready_i) aw_pending_q <= 1'b0;
          if (pix_fire) begin
            if (!part_last) begin
              if (row_last) begin
                col_q        <= '0;
                row_q        <= row_q + 1'b1;
                aw_pending_q <= 1'b1;
              end else begin
                col_q <= col_q + 1'b1;
              end
            end else if (pixel_mode_q && part_q != 2'd3) begin
              part_q  <= part_q + 1'b1;
              state_q <= WALK_PART;
            end else begin
              part_q  <= '0;
              state_q <= WALK_PART;
              if (!tile_row_last) begin
                tile_i_q <= next_tile_i;
              end else begin
                tile_i_q <= '0;
                tile_j_q <= next_tile_j;
                if (next_tile_j >= 17'(job_i.desc.img_height)) state_q <= WALK_IDLE;
              end
            end
          end
        end
        default:   state_q <= WALK_IDLE;
      endcase

      // Offer the boxes of the parts in order, at most two parts ahead of the pixels, so that
      // a fill never writes the half of the cache that the pixels still read
      unique case (ahead_state_q)
        AHEAD_IDLE: begin
          if (state_q == WALK_OFFSET) begin
            ahead_state_q  <= AHEAD_BOX;
            ahead_part_q   <= '0;
            ahead_tile_i_q <= '0;
            ahead_tile_j_q <= '0;
          end
        end
        AHEAD_BOX: if (offered_q != 2'd2) ahead_state_q <= AHEAD_CLIP;
        AHEAD_CLIP: ahead_state_q <= AHEAD_OFFER;
        AHEAD_OFFER: begin
          if (box_fire) begin
            ahead_state_q <= AHEAD_BOX;
            if (pixel_mode_q && ahead_part_q != 2'd3) begin
              ahead_part_q <= ahead_part_q + 1'b1;
            end else begin
              ahead_part_q <= '0;
              if (!ahead_tile_row_last) begin
                ahead_tile_i_q <= ahead_next_tile_i;
              end else begin
                ahead_tile_i_q <= '0;
                ahead_tile_j_q <= ahead_next_tile_j;
                if (ahead_next_tile_j >= 17'(job_i.desc.img_height)) ahead_state_q <= AHEAD_IDLE;
              end
            end
          end
        end
        default: ahead_state_q <= AHEAD_IDLE;
      endcase

      // Count parts between the fill and the pixels, and flip each side's cache half per part
      offered_q <= offered_q + 2'(box_fire) - 2'(part_done);
      filled_q  <= filled_q + 2'(fill_done_i) - 2'(state_q == WALK_PART && filled_q != '0);
      if (box_fire) offer_buffer_q <= !offer_buffer_q;
      if (part_done) pix_buffer_q <= !pix_buffer_q;

      if (stop_i || state_q == WALK_OFFSET) begin
        offered_q      <= '0;
        filled_q       <= '0;
        offer_buffer_q <= 1'b0;
        pix_buffer_q   <= 1'b0;
      end
      if (stop_i) begin
        state_q       <= WALK_IDLE;
        ahead_state_q <= AHEAD_IDLE;
      end
    end
  end

  // Tile size, mode and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_end_q     <= '0;
      pixel_mode_q  <= 1'b0;
      tile_w_log2_q <= '0;
      tile_h_log2_q <= '0;
      box_empty_q   <= 1'b0;
      cols_q        <= '0;
      rows_q        <= '0;
    end else begin
      if (state_q == WALK_SUM) col_end_q <= (17'(job_i.desc.img_width) + 17'd3) & ~17'd3;
      if (state_q == WALK_FIT) begin
        pixel_mode_q <= 1'b0;
        if (fits(sum_u_q, 4) && fits(sum_v_q, 4)) begin
          tile_w_log2_q <= 3'd4;
          tile_h_log2_q <= 3'd4;
        end else if (fits(sum_u_q, 3) && fits(sum_v_q, 3)) begin
          tile_w_log2_q <= 3'd3;
          tile_h_log2_q <= 3'd3;
        end else if (fits(sum_u_q, 2) && fits(sum_v_q, 2)) begin
          tile_w_log2_q <= 3'd2;
          tile_h_log2_q <= 3'd2;
        end else begin
          // Each pixel fills its own box, four pixels a tile
          pixel_mode_q  <= 1'b1;
          tile_w_log2_q <= 3'd2;
          tile_h_log2_q <= 3'd0;
        end
      end
      if (ahead_state_q == AHEAD_CLIP) begin
        box_empty_q <= low_iu > width_last || high_iu < 0 || low_iv > height_last || high_iv < 0;
      end
      if (state_q == WALK_PART) begin
        if (pixel_mode_q) begin
          cols_q <= 5'd1;
          rows_q <= 5'd1;
        end else begin
          cols_q <= col_end_q - tile_i_q < (17'd1 << tile_w_log2_q) ? 5'(col_end_q - tile_i_q) :
              5'(17'd1 << tile_w_log2_q);
          rows_q <= 17'(job_i.desc.img_height) - tile_j_q < (17'd1 << tile_h_log2_q) ?
              5'(17'(job_i.desc.img_height) - tile_j_q) : 5'(17'd1 << tile_h_log2_q);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    // Take the scale sums and the first band
    if (state_q == WALK_SUM) begin
      sum_u_q <= magnitude(job_i.setup.warp_a00) + magnitude(job_i.setup.warp_a01);
      sum_v_q <= magnitude(job_i.setup.warp_a10) + magnitude(job_i.setup.warp_a11);
      band_u_q <= image_pos_t'(job_i.setup.warp_tx);
      band_v_q <= image_pos_t'(job_i.setup.warp_ty);
      band_addr_q <= job_i.desc.img_base;
    end
    if (state_q == WALK_SPAN) begin
      col_span_u_q  <= pixel_mode_q ? '0 : scaled(i00, tile_w_log2_q);
      col_span_v_q  <= pixel_mode_q ? '0 : scaled(i10, tile_w_log2_q);
      row_span_u_q  <= pixel_mode_q ? '0 : scaled(i01, tile_h_log2_q);
      row_span_v_q  <= pixel_mode_q ? '0 : scaled(i11, tile_h_log2_q);
      tile_step_u_q <= i00 <<< tile_w_log2_q;
      tile_step_v_q <= i10 <<< tile_w_log2_q;
      band_step_u_q <= i01 <<< tile_h_log2_q;
      band_step_v_q <= i11 <<< tile_h_log2_q;
      band_pitch_q  <= AXI_ADDR_W'(job_i.desc.img_pitch) << tile_h_log2_q;
    end
    if (state_q == WALK_OFFSET) begin
      low_u_q <= min0(col_span_u_q) + min0(row_span_u_q);
      low_v_q <= min0(col_span_v_q) + min0(row_span_v_q);
      high_u_q <= max0(col_span_u_q) + max0(row_span_u_q);
      high_v_q <= max0(col_span_v_q) + max0(row_span_v_q);
      tile_u_q <= band_u_q;
      tile_v_q <= band_v_q;
      part_u_q <= band_u_q;
      part_v_q <= band_v_q;
      ahead_band_u_q <= band_u_q;
      ahead_band_v_q <= band_v_q;
      ahead_tile_u_q <= band_u_q;
      ahead_tile_v_q <= band_v_q;
      ahead_part_u_q <= band_u_q;
      ahead_part_v_q <= band_v_q;
    end

    // Box of the part ahead
    if (ahead_state_q == AHEAD_BOX) begin
      box_low_u_q  <= ahead_part_u_q + low_u_q;
      box_low_v_q  <= ahead_part_v_q + low_v_q;
      box_high_u_q <= ahead_part_u_q + high_u_q;
      box_high_v_q <= ahead_part_v_q + high_v_q;
    end
    if (ahead_state_q == AHEAD_CLIP) begin
      box_q.u_first <= bp_coord_t'(low_iu < 0 ? '0 : low_iu);
      box_q.u_last  <= bp_coord_t'(high_iu > width_last ? width_last : high_iu);
      box_q.v_first <= bp_coord_t'(low_iv < 0 ? '0 : low_iv);
      box_q.v_last  <= bp_coord_t'(high_iv > height_last ? height_last : high_iv);
    end

    // Step the part cursor of the fills
    if (box_fire) begin
      if (pixel_mode_q && ahead_part_q != 2'd3) begin
        ahead_part_u_q <= ahead_part_u_q + i00;
        ahead_part_v_q <= ahead_part_v_q + i10;
      end else if (!ahead_tile_row_last) begin
        ahead_tile_u_q <= ahead_tile_u_q + tile_step_u_q;
        ahead_tile_v_q <= ahead_tile_v_q + tile_step_v_q;
        ahead_part_u_q <= ahead_tile_u_q + tile_step_u_q;
        ahead_part_v_q <= ahead_tile_v_q + tile_step_v_q;
      end else begin
        ahead_band_u_q <= ahead_band_u_q + band_step_u_q;
        ahead_band_v_q <= ahead_band_v_q + band_step_v_q;
        ahead_tile_u_q <= ahead_band_u_q + band_step_u_q;
        ahead_tile_v_q <= ahead_band_v_q + band_step_v_q;
        ahead_part_u_q <= ahead_band_u_q + band_step_u_q;
        ahead_part_v_q <= ahead_band_v_q + band_step_v_q;
      end
    end

    // Start of the part to resample
    if (state_q == WALK_PART) begin
      row_u_q <= part_u_q;
      row_v_q <= part_v_q;
      pix_u_q <= part_u_q;
      pix_v_q <= part_v_q;
      row_addr_q <= band_addr_q;
    end

    // Step pixels, parts and tiles
    if (pix_fire) begin
      if (!part_last) begin
        if (row_last) begin
          row_u_q    <= row_u_q + i01;
          row_v_q    <= row_v_q + i11;
          pix_u_q    <= row_u_q + i01;
          pix_v_q    <= row_v_q + i11;
          row_addr_q <= row_addr_q + AXI_ADDR_W'(job_i.desc.img_pitch);
        end else begin
          pix_u_q <= pix_u_q + i00;
          pix_v_q <= pix_v_q + i10;
        end
      end else if (pixel_mode_q && part_q != 2'd3) begin
        part_u_q <= part_u_q + i00;
        part_v_q <= part_v_q + i10;
      end else if (!tile_row_last) begin
        tile_u_q <= tile_u_q + tile_step_u_q;
        tile_v_q <= tile_v_q + tile_step_v_q;
        part_u_q <= tile_u_q + tile_step_u_q;
        part_v_q <= tile_v_q + tile_step_v_q;
      end else begin
        band_u_q    <= band_u_q + band_step_u_q;
        band_v_q    <= band_v_q + band_step_v_q;
        tile_u_q    <= band_u_q + band_step_u_q;
        tile_v_q    <= band_v_q + band_step_v_q;
        part_u_q    <= band_u_q + band_step_u_q;
        part_v_q    <= band_v_q + band_step_v_q;
        band_addr_q <= band_addr_q + band_pitch_q;
      end
    end
  end

  assign idle_o = state_q == WALK_IDLE && ahead_state_q == AHEAD_IDLE;
  assign box_valid_o = ahead_state_q == AHEAD_OFFER && !stop_i;
  assign box_o = box_q;
  assign box_empty_o = box_empty_q;
  assign box_buffer_o = offer_buffer_q;

  assign pix_valid_o = pix_fire;
  assign pix_o.dummy = pix_i >= 17'(job_i.desc.img_width);
  assign pix_o.u = pix_u_q;
  assign pix_o.v = pix_v_q;
  assign pix_buffer_o = pix_buffer_q;

  assign aw_valid_o = state_q == WALK_PIXELS && aw_pending_q && !stop_i;
  assign aw_o.addr = row_addr_q + AXI_ADDR_W'({tile_i_q, 2'b00});
  assign aw_o.beats = pixel_mode_q ? 3'd1 : 3'(cols_q >> 2);

  logic unused;
  assign unused = ^job_i;

`ifndef SYNTHESIS
  // A stop withdraws a waiting box, because the fill stops with it
  assert property (@(posedge clk_i) disable iff (!rst_ni) box_valid_o && !box_ready_i && !stop_i
                   |=> stop_i || box_valid_o && $stable(
      box_o
  ) && $stable(
      box_empty_o
  ) && $stable(
      box_buffer_o
  ))
  else $error("box request dropped or changed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_valid_o && !aw_ready_i && !stop_i
                   |=> aw_valid_o && $stable(
      aw_o
  ))
  else $error("image burst request dropped or changed");

  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditW'(WRITE_BEATS))
  else $error("write beat credits overflow");

  // The fills run at most one part ahead of the pixels, and each part has its fill
  assert property (@(posedge clk_i) disable iff (!rst_ni) offered_q <= 2'd2 && filled_q <= offered_q)
  else $error("fills too far ahead of the pixels");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pix_valid_o |-> offered_q != '0)
  else $error("pixels of a part without its fill");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pix_valid_o |-> 17'(tile_j_q) + 17'(row_q) < 17'(job_i.desc.img_height))
  else $error("pixel beyond the image rows");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pix_valid_o |-> pix_i < col_end_q)
  else $error("pixel beyond the last beat of the row");
`endif

endmodule
