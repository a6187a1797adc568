// LUT set tags and DMA

module mvr_fe_lutdma #(
    parameter type axi_req_t = mvr_pkg::axi_req_t,
    parameter type axi_rsp_t = mvr_pkg::axi_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic               req_valid_i,
    output logic               req_ready_o,
    input  mvr_pkg::axi_addr_t req_base_i,
    input  mvr_pkg::lut_set_t  req_set_i,
    input  logic               req_reload_i,
    input  logic               active_bank_i,
    input  logic               abort_i,
    input  logic               uncorr_i,
    input  logic               uncorr_bank_i,

    output logic        done_valid_o,
    output logic        done_bank_o,
    output logic        done_loaded_o,
    output logic        done_error_o,
    output logic [31:0] done_errors_o,
    output logic        error_o,

    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    output logic                      lut_we_o,
    output mvr_pkg::lut_kind_e        lut_kind_o,
    output logic                      lut_bank_o,
    output logic               [11:0] lut_index_o,
    output logic               [63:0] lut_data_o,

    output logic              [1:0] set_valid_o,
    output mvr_pkg::lut_set_t [1:0] set_tag_o,
    output logic                    busy_o
);

  import mvr_pkg::*;

  localparam int unsigned BeatBytes = AXI_DATA_W / 8;
  localparam int unsigned ColorBeats = COLOR_LUT_ENTRIES * 8 / BeatBytes;
  localparam int unsigned GmBeats = GM_LUT_ENTRIES * 8 / BeatBytes;
  localparam int unsigned ReflBeats = (REFL_LUT_ENTRIES * 4 + BeatBytes - 1) / BeatBytes;
  localparam int unsigned GmFirst = ColorBeats;
  localparam int unsigned ReflFirst = ColorBeats + GmBeats;
  localparam int unsigned LutBeats = ReflFirst + ReflBeats;
  localparam int unsigned ReflLastPieces = REFL_LUT_ENTRIES - 4 * (ReflBeats - 1);
  localparam int unsigned ReadBeats = LUT_IMAGE_BYTES / BeatBytes;
  localparam int unsigned BeatIdxW = $clog2(ReadBeats + 1);
  localparam int unsigned MaxBurst = 16;
  localparam int unsigned MaxOutstanding = 2;

  typedef logic [BeatIdxW-1:0] beat_idx_t;

  typedef enum logic [1:0] {
    DMA_IDLE,
    DMA_HIT,
    DMA_LOAD,
    DMA_DRAIN
  } dma_state_e;

  dma_state_e state_q;
  logic [1:0] valid_q;
  lut_set_t [1:0] tag_q;
  logic target_q;
  logic spoiled_q;
  logic error_q;
  logic [31:0] errors_q;
  axi_addr_t ar_addr_q;
  beat_idx_t ar_beat_q;
  beat_idx_t r_beat_q;
  logic [1:0] outstanding_q;
  logic ar_hold_q;
  logic hold_valid_q;
  axi_data_t hold_data_q;
  beat_idx_t hold_beat_q;
  logic [1:0] piece_q;
  logic done_valid_q;
  logic done_loaded_q;
  logic lut_we_q;
  lut_kind_e lut_kind_q;
  logic [11:0] lut_index_q;
  logic [63:0] lut_data_q;

  logic hit_active;
  logic hit_inactive;
  logic accept;
  beat_idx_t beats_left;
  logic [8:0] to_boundary;
  logic [4:0] burst_beats;
  logic ar_fire;
  logic r_fire;
  logic last_piece;
  logic [1:0] piece_last;
  logic load_end;
  lut_kind_e kind;
  logic [11:0] index;
  logic [63:0] data;
  beat_idx_t gm_beat;
  beat_idx_t refl_beat;

  // Use, swap or load
  assign hit_active = valid_q[active_bank_i] && tag_q[active_bank_i] == req_set_i && !req_reload_i;
  assign hit_inactive = valid_q[!active_bank_i] && tag_q[!active_bank_i] == req_set_i &&
      !req_reload_i;
  assign accept = req_valid_i && req_ready_o;

  // Burst size: up to sixteen beats, never across a 4 KiB boundary
  // The padding after the reflectance table is read and dropped
  assign beats_left = beat_idx_t'(ReadBeats) - ar_beat_q;
  assign to_boundary = 9'd256 - 9'(ar_addr_q[11:4]);
  always_comb begin
    burst_beats = 5'(MaxBurst);
    if (32'(beats_left) < 32'(burst_beats)) burst_beats = 5'(beats_left);
    if (32'(to_boundary) < 32'(burst_beats)) burst_beats = 5'(to_boundary);
  end

  assign ar_fire = axi_req_o.ar_valid && axi_rsp_i.ar_ready;
  assign r_fire = axi_req_o.r_ready && axi_rsp_i.r_valid;

  // Unpack the held beat, two 8-byte entries or four 4-byte entries
  assign gm_beat = hold_beat_q - beat_idx_t'(GmFirst);
  assign refl_beat = hold_beat_q - beat_idx_t'(ReflFirst);
  always_comb begin
    if (32'(hold_beat_q) < GmFirst) begin
      kind = LUT_COLOR;
      piece_last = 2'd1;
      index = {hold_beat_q[10:0], piece_q[0]};
      data = piece_q[0] ? hold_data_q[127:64] : hold_data_q[63:0];
    end else if (32'(hold_beat_q) < ReflFirst) begin
      kind = LUT_GM;
      piece_last = 2'd1;
      index = 12'({gm_beat[6:0], piece_q[0]});
      data = piece_q[0] ? hold_data_q[127:64] : hold_data_q[63:0];
    end else begin
      kind = LUT_REFL;
      piece_last = 32'(hold_beat_q) == LutBeats - 1 ? 2'(ReflLastPieces - 1) : 2'd3;
      index = 12'({refl_beat[8:0], piece_q});
      data = {32'h0, hold_data_q[32*piece_q+:32]};
    end
  end
  assign last_piece = piece_q == piece_last;
  assign load_end   = state_q == DMA_LOAD && 32'(r_beat_q) == ReadBeats && !hold_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= DMA_IDLE;
      valid_q       <= '0;
      tag_q         <= '0;
      target_q      <= 1'b0;
      spoiled_q     <= 1'b0;
      error_q       <= 1'b0;
      errors_q      <= '0;
      ar_addr_q     <= '0;
      ar_beat_q     <= '0;
      r_beat_q      <= '0;
      outstanding_q <= '0;
      ar_hold_q     <= 1'b0;
      hold_valid_q  <= 1'b0;
      hold_beat_q   <= '0;
      piece_q       <= '0;
      done_valid_q  <= 1'b0;
      done_loaded_q <= 1'b0;
      lut_we_q      <= 1'b0;
    end else begin
      done_valid_q <= 1'b0;
      lut_we_q     <= 1'b0;

      unique case (state_q)
        DMA_IDLE: begin
          if (accept) begin
            error_q  <= 1'b0;
            errors_q <= '0;
            if (hit_active || hit_inactive) begin
              state_q  <= DMA_HIT;
              target_q <= hit_active ? active_bank_i : !active_bank_i;
            end else begin
              // A reload drops every copy of the set, including the one still rendering
              for (int unsigned bank = 0; bank < 2; bank++) begin
                if (req_reload_i && tag_q[bank] == req_set_i) valid_q[bank] <= 1'b0;
              end
              state_q                 <= DMA_LOAD;
              target_q                <= !active_bank_i;
              valid_q[!active_bank_i] <= 1'b0;
              tag_q[!active_bank_i]   <= req_set_i;
              spoiled_q               <= 1'b0;
              ar_addr_q               <= req_base_i;
              ar_beat_q               <= '0;
              r_beat_q                <= '0;
            end
          end
        end
        DMA_HIT: begin
          state_q       <= DMA_IDLE;
          done_valid_q  <= 1'b1;
          done_loaded_q <= 1'b0;
        end
        DMA_LOAD: begin
          if (abort_i) begin
            state_q <= DMA_DRAIN;
          end else if (load_end) begin
            state_q <= DMA_IDLE;
            done_valid_q <= 1'b1;
            done_loaded_q <= 1'b1;
            valid_q[target_q] <= !error_q && !spoiled_q && !(uncorr_i && uncorr_bank_i == target_q);
          end
        end
        DMA_DRAIN: begin
          if (outstanding_q == '0 && !ar_hold_q) state_q <= DMA_IDLE;
        end
        default: state_q <= DMA_IDLE;
      endcase

      // Issue bursts; a request already shown stays up through an abort
      ar_hold_q <= axi_req_o.ar_valid && !axi_rsp_i.ar_ready;
      if (ar_fire) begin
        ar_addr_q <= ar_addr_q + {31'h0, burst_beats, 4'h0};
        ar_beat_q <= ar_beat_q + beat_idx_t'(burst_beats);
      end
      outstanding_q <= outstanding_q + 2'(ar_fire) - 2'(r_fire && axi_rsp_i.r.last);

      // Take beats, dropped while draining
      if (r_fire) begin
        r_beat_q <= r_beat_q + 1'b1;
        if (axi_rsp_i.r.resp[1] && state_q == DMA_LOAD) begin
          error_q  <= 1'b1;
          errors_q <= errors_q + 1'b1;
        end
      end

      // Write one entry a cycle to the lanes
      if (state_q == DMA_LOAD && hold_valid_q && !abort_i) begin
        lut_we_q    <= 1'b1;
        lut_kind_q  <= kind;
        lut_index_q <= index;
        lut_data_q  <= data;
        piece_q     <= piece_q + 1'b1;
      end
      if (state_q == DMA_LOAD && r_fire && !abort_i && 32'(r_beat_q) < LutBeats) begin
        hold_valid_q <= 1'b1;
        hold_beat_q  <= r_beat_q;
        piece_q      <= '0;
      end else if (state_q != DMA_LOAD || abort_i || (hold_valid_q && last_piece)) begin
        hold_valid_q <= 1'b0;
      end

      // Errors in a copy drop its set
      if (uncorr_i) begin
        valid_q[uncorr_bank_i] <= 1'b0;
        if (state_q == DMA_LOAD && uncorr_bank_i == target_q) spoiled_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    // Entries of an erroring beat are stored as zero
    if (state_q == DMA_LOAD && r_fire) hold_data_q <= axi_rsp_i.r.resp[1] ? '0 : axi_rsp_i.r.data;
  end

  // Read requests
  always_comb begin
    axi_req_o = '0;
    axi_req_o.ar.id = AXI_ID_W'(1);
    axi_req_o.ar.addr = ar_addr_q;
    axi_req_o.ar.len = AXI_LEN_W'(burst_beats - 5'd1);
    axi_req_o.ar.size = 3'd4;
    axi_req_o.ar.burst = AXI_BURST_INCR;
    axi_req_o.ar_valid = (state_q == DMA_LOAD && !abort_i && 32'(ar_beat_q) < ReadBeats &&
                          32'(outstanding_q) < MaxOutstanding) ||
        ar_hold_q;
    axi_req_o.r_ready  = state_q == DMA_DRAIN ||
        (state_q == DMA_LOAD && (!hold_valid_q || last_piece));
    axi_req_o.b_ready = 1'b1;
  end

  // Write channels and read ID are not used on this port
  logic unused_rsp;
  assign unused_rsp = ^{axi_rsp_i.aw_ready, axi_rsp_i.w_ready, axi_rsp_i.b, axi_rsp_i.b_valid,
                        axi_rsp_i.r.id, axi_rsp_i.r.resp[0], gm_beat, refl_beat};

  assign req_ready_o = state_q == DMA_IDLE;
  assign done_valid_o = done_valid_q;
  assign done_bank_o = target_q;
  assign done_loaded_o = done_loaded_q;
  assign done_error_o = error_q;
  assign done_errors_o = errors_q;
  assign error_o = r_fire && axi_rsp_i.r.resp[1] && (state_q == DMA_LOAD || state_q == DMA_DRAIN);

  assign lut_we_o = lut_we_q;
  assign lut_kind_o = lut_kind_q;
  assign lut_bank_o = target_q;
  assign lut_index_o = lut_index_q;
  assign lut_data_o = lut_data_q;

  assign set_valid_o = valid_q;
  assign set_tag_o = tag_q;
  assign busy_o = state_q != DMA_IDLE;

`ifndef SYNTHESIS
  // Request held until accepted, payload stable
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=> axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ))
  else $error("LUT read request dropped or changed");

  // New reads only while a load is running
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid && !ar_hold_q |-> state_q == DMA_LOAD)
  else $error("LUT read outside a load");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_o.ar_valid |-> axi_req_o.ar.addr[11:4] + 9'(axi_req_o.ar.len) <= 9'd255)
  else $error("LUT burst crosses a 4 KiB boundary");

  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire |-> outstanding_q != '0)
  else $error("LUT beat without a burst");

  // Writes never go to the set in use for rendering
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == DMA_LOAD |-> target_q != active_bank_i)
  else $error("LUT load into the active set");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lut_we_o |-> (lut_kind_o != LUT_REFL || 32'(lut_index_o) < REFL_LUT_ENTRIES))
  else $error("reflectance index out of range");

  assert property (@(posedge clk_i) disable iff (!rst_ni) !axi_req_o.aw_valid && !axi_req_o.w_valid)
  else $error("write on the LUT port");
`endif

endmodule
